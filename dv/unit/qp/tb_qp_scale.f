+incdir+rtl/common
rtl/dtq_pkg.sv
rtl/qp/dtq_qp_scale.sv
dv/unit/qp/tb_qp_scale.sv
