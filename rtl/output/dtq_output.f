+incdir+rtl/common
rtl/dtq_pkg.sv
rtl/common/dtq_pipe_reg.sv
rtl/common/dtq_copy_reg.sv
rtl/common/dtq_ram_1r1w.sv
rtl/output/dtq_out_done.sv
rtl/output/dtq_out_ring.sv
rtl/output/dtq_out_tile_stream.sv
rtl/output/dtq_out_metric.sv
rtl/output/dtq_acct_tile.sv
rtl/output/dtq_acct_cg.sv
rtl/output/dtq_acct_settle.sv
rtl/output/dtq_rate_acct.sv
rtl/output/dtq_output.sv
