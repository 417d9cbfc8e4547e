ldpc/alm_ldpc_tables.sv
ldpc/alm_ldpc_fetch.sv
ldpc/alm_ldpc_shift.sv
ldpc/alm_ldpc_check_lane.sv
ldpc/alm_ldpc_dp.sv
ldpc/alm_ldpc_seq.sv
ldpc/alm_ldpc.sv
ldpc/alm_dec_dispatch.sv
