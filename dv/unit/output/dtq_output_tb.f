+incdir+rtl/common
+incdir+dv/model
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
dv/unit/output/dtq_output_tb.sv
dv/model/dtq_model.c
dv/model/dtq_model_dpi.c
dv/model/dtq_model_image.c
dv/model/dtq_model_quant.c
dv/model/dtq_model_rate.c
dv/model/dtq_model_trellis.c
-CFLAGS -I../../../dv/model
