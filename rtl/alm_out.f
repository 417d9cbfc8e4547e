out/alm_crc_check.sv
out/alm_deseg_order.sv
out/alm_deseg_unpack.sv
out/alm_deseg_pack.sv
out/alm_crc_deseg.sv
out/alm_out_record.sv
out/alm_out_dma.sv
out/alm_uci_out.sv
