-f rtl/qp/dtq_qp_scale.f
dv/unit/qp/tb_qp_scale.sv
