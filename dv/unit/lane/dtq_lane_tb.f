+incdir+rtl/common
+incdir+dv/unit/lane
rtl/dtq_pkg.sv
rtl/lane/dtq_group_pkg.sv
rtl/lane/dtq_tpl_pkg.sv
rtl/lane/dtq_cand_pkg.sv
rtl/common/dtq_fifo.sv
rtl/common/dtq_pipe_reg.sv
rtl/common/dtq_copy_reg.sv
rtl/common/dtq_ram_1r1w.sv
rtl/lane/dtq_cand_setup.sv
rtl/lane/dtq_cand_gen.sv
rtl/lane/dtq_rate_est.sv
rtl/lane/dtq_trellis_rec.sv
rtl/lane/dtq_trellis_front.sv
rtl/lane/dtq_trellis_edge.sv
rtl/lane/dtq_trellis_acs.sv
rtl/lane/dtq_trellis_ts.sv
rtl/lane/dtq_trellis.sv
rtl/lane/dtq_survivor_mem.sv
rtl/lane/dtq_traceback_out.sv
rtl/lane/dtq_traceback.sv
rtl/lane/dtq_group_cost.sv
rtl/lane/dtq_group_tree.sv
rtl/lane/dtq_group_dec.sv
rtl/lane/dtq_dequant.sv
rtl/lane/dtq_lane_slot.sv
rtl/lane/dtq_lane.sv
dv/unit/lane/dtq_lane_tb.sv
