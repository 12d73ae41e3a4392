+incdir+rtl/common
rtl/dtq_pkg.sv
rtl/lane/dtq_group_pkg.sv
rtl/lane/dtq_cand_pkg.sv
rtl/lane/dtq_cand_setup.sv
rtl/lane/dtq_cand_gen.sv
dv/unit/dequant/tb_cand_gen.sv
