+incdir+../../../rtl/common
alm_dec_dispatch_tb.sv
