-F alm_common.f
-F alm_tp.f
-F alm_job.f
-F alm_fe.f
-F alm_rr.f
-F alm_ldpc.f
-F alm_out.f
alm_top.sv
