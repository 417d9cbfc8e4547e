+incdir+../../../rtl/common
alm_tb_slot_table.sv
alm_tb_axi_rd_port.sv
alm_tb_axi_wr_port.sv
alm_tb_axi_rd_requester.sv
alm_tb_axi_wr_requester.sv
