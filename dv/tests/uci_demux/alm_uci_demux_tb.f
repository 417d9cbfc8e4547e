+incdir+../../../rtl/common
alm_uci_demux_tb.sv
