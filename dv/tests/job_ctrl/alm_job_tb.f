-F ../tb_helpers/tb_units.f
alm_job_tb.sv
