alm_job_tb.sv
