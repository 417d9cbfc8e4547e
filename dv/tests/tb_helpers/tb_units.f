alm_tb_slot_table.sv
