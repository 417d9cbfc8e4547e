alm_tb_wires.sv
