job/alm_job_pkg.sv
job/alm_regs.sv
job/alm_desc_fetch.sv
job/alm_crc_power.sv
job/alm_uci_setup.sv
job/alm_job_setup.sv
job/alm_harq_table.sv
job/alm_job_slots.sv
job/alm_uci_store.sv
job/alm_job_ctrl.sv
job/alm_axi_rd_mux.sv
job/alm_axi_wr_mux.sv
