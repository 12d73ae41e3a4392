+incdir+rtl/common
rtl/dtq_pkg.sv
rtl/common/dtq_pipe_reg.sv
rtl/common/dtq_copy_reg.sv
rtl/common/dtq_ram_1r1w.sv
rtl/jobq/dtq_desc_check.sv
rtl/jobq/dtq_cancel_match.sv
rtl/jobq/dtq_job_dispatch.sv
rtl/jobq/dtq_job_queue.sv
