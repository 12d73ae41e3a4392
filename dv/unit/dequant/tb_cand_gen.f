+incdir+rtl/common
rtl/dtq_pkg.sv
rtl/lane/dtq_cand_gen.sv
dv/unit/dequant/tb_cand_gen.sv
