rtl/job/eu_job_regs.sv
rtl/job/eu_job.sv
