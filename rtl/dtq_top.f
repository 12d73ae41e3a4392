+incdir+rtl/common
rtl/dtq_pkg.sv
rtl/lane/dtq_group_pkg.sv
rtl/lane/dtq_tpl_pkg.sv
rtl/lane/dtq_cand_pkg.sv
rtl/qp/dtq_qp_pkg.sv
rtl/common/dtq_fifo.sv
rtl/common/dtq_pipe_reg.sv
rtl/common/dtq_copy_reg.sv
rtl/common/dtq_ram_1r1w.sv
rtl/common/dtq_ram_1rw.sv
rtl/common/dtq_rst_sync.sv
rtl/tables/dtq_regs.sv
rtl/tables/dtq_table_loader.sv
rtl/tables/dtq_table_store.sv
rtl/qp/dtq_qp_step.sv
rtl/qp/dtq_qp_lambda.sv
rtl/qp/dtq_qp_scale.sv
rtl/jobq/dtq_cancel_match.sv
rtl/jobq/dtq_desc_check.sv
rtl/jobq/dtq_job_dispatch.sv
rtl/jobq/dtq_job_queue.sv
rtl/coefbuf/dtq_coef_buf.sv
rtl/coefbuf/dtq_coef_pages.sv
rtl/coefbuf/dtq_coef_reader.sv
rtl/coefbuf/dtq_coef_walker.sv
rtl/coefbuf/dtq_coef_writer.sv
rtl/lane/dtq_cand_setup.sv
rtl/lane/dtq_cand_gen.sv
rtl/lane/dtq_dequant.sv
rtl/lane/dtq_group_cost.sv
rtl/lane/dtq_group_tree.sv
rtl/lane/dtq_group_dec.sv
rtl/lane/dtq_lane_slot.sv
rtl/lane/dtq_lane.sv
rtl/lane/dtq_rate_est.sv
rtl/lane/dtq_survivor_mem.sv
rtl/lane/dtq_traceback_out.sv
rtl/lane/dtq_traceback.sv
rtl/lane/dtq_trellis.sv
rtl/lane/dtq_trellis_acs.sv
rtl/lane/dtq_trellis_edge.sv
rtl/lane/dtq_trellis_front.sv
rtl/lane/dtq_trellis_rec.sv
rtl/lane/dtq_trellis_ts.sv
rtl/output/dtq_acct_tile.sv
rtl/output/dtq_acct_cg.sv
rtl/output/dtq_acct_settle.sv
rtl/output/dtq_out_done.sv
rtl/output/dtq_out_metric.sv
rtl/output/dtq_out_ring.sv
rtl/output/dtq_out_tile_stream.sv
rtl/output/dtq_output.sv
rtl/output/dtq_rate_acct.sv
rtl/dtq_top.sv
rtl/check/dtq_jobq_check.sv
rtl/check/dtq_coef_pages_check.sv
rtl/check/dtq_surv_check.sv
rtl/check/dtq_check_bind.sv
