alm_tb_slot_table.sv
alm_tb_axi_wr_port.sv
