+incdir+rtl/common
+incdir+dv/unit/lane
rtl/dtq_pkg.sv
rtl/lane/dtq_tpl_pkg.sv
rtl/common/dtq_pipe_reg.sv
rtl/common/dtq_copy_reg.sv
rtl/common/dtq_ram_1r1w.sv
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
dv/unit/lane/dtq_trellis_tb.sv
