# =============================================================================
# dtq_jobq.sby : job queue order and exactly-once proof
# =============================================================================
# Unbounded (abc pdr) at 2 jobs, 2 lanes (4 slots) and 8 coefficient pages, so the
# abandon copies of two lanes are checked.
# Assumptions are the neighbour rules in dtq_jobq_fv.sv. JobqDispOrder and
# JobqDispProgress do not converge here and are left to dtq_jobq_order.sby.

[options]
mode prove
timeout 480

[engines]
abc pdr

[script]
read_slang --single-unit --no-synthesis-define -DFORMAL -DDTQ_NUM_JOBS=2 -DDTQ_NUM_LANES=2 -DDTQ_NUM_PAGES=8 -I. dtq_formal_defs.svh dtq_pkg.sv dtq_pipe_reg.sv dtq_copy_reg.sv dtq_ram_1r1w.sv dtq_desc_check.sv dtq_cancel_match.sv dtq_job_dispatch.sv dtq_job_queue.sv dtq_jobq_check.sv dtq_jobq_fv.sv --top dtq_jobq_fv
prep -top dtq_jobq_fv
chformal -remove dtq_jobq_fv/u_check.JobqDispOrder dtq_jobq_fv/u_check.JobqDispProgress

[files]
dv/formal/dtq_formal_defs.svh
rtl/common/dtq_assert.svh
rtl/dtq_pkg.sv
rtl/common/dtq_pipe_reg.sv
rtl/common/dtq_copy_reg.sv
rtl/common/dtq_ram_1r1w.sv
rtl/jobq/dtq_desc_check.sv
rtl/jobq/dtq_cancel_match.sv
rtl/jobq/dtq_job_dispatch.sv
rtl/jobq/dtq_job_queue.sv
rtl/check/dtq_jobq_check.sv
dv/formal/dtq_jobq_fv.sv
