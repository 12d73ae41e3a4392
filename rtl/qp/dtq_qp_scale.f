+incdir+rtl/common
rtl/dtq_pkg.sv
rtl/common/dtq_pipe_reg.sv
rtl/qp/dtq_qp_pkg.sv
rtl/qp/dtq_qp_step.sv
rtl/qp/dtq_qp_lambda.sv
rtl/qp/dtq_qp_scale.sv
