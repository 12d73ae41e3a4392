-f rtl/jobq/dtq_job_queue.f
dv/unit/jobq/dtq_jobq_tb.sv
