+incdir+rtl/common
rtl/dtq_pkg.sv
rtl/common/dtq_fifo.sv
rtl/lane/dtq_dequant.sv
dv/unit/dequant/tb_dequant.sv
