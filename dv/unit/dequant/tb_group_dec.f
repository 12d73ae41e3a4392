+incdir+rtl/common
rtl/dtq_pkg.sv
rtl/lane/dtq_group_pkg.sv
rtl/common/dtq_fifo.sv
rtl/lane/dtq_group_cost.sv
rtl/lane/dtq_group_tree.sv
rtl/lane/dtq_group_dec.sv
dv/unit/dequant/tb_group_dec.sv
