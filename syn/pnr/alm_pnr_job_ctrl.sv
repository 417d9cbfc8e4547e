// =============================================================================
// alm_pnr_job_ctrl.sv : job control with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_job_ctrl
  import alm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [2:0]             s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [3:0]             s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [1:0]             s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [2:0]             s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0]             s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    `ALM_PNR_AXI_RD_MASTER_PORTS(desc_rd),
    `ALM_PNR_SLOTS_OWNER_PORTS(slots),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(layer_demap_rd, layer_demap_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(soft_demap_rd, soft_demap_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(tp_rd, tp_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(descrambler_rd, descrambler_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(cb_split_rd, cb_split_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(rr_rd, rr_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(prefetch_rd, prefetch_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(writeback_rd, writeback_slot_t),
    input  logic       [DEC_CORES-1:0][SLOT_W-1:0] ldpc_rd_slot,
    output ldpc_slot_t [DEC_CORES-1:0]             ldpc_rd_fields,
    input  logic       [DEC_CORES-1:0][SLOT_W-1:0] crc_rd_slot,
    output crc_slot_t  [DEC_CORES-1:0]             crc_rd_fields,
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(unpack_rd, unpack_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(pack_rd, pack_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(front_rd, out_front_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(burst_rd, out_burst_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(record_rd, out_record_slot_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(status_rd, status_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(uci_map_rd, uci_param_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(uci_out_rd, uci_param_t),
    `ALM_PNR_FLAG_SINK_PORTS(fe_flag),
    `ALM_PNR_FLAG_SINK_PORTS(harq_flag),
    `ALM_PNR_FLAG_SINK_PORTS(tp_flag),
    `ALM_PNR_HARQ_CONTEXTS_PORTS(harq),
    `ALM_PNR_RETIRE_SINK_PORTS(retire),
    `ALM_PNR_PACKET_DONE_SINK_PORTS(packet_done),
    output logic                   irq
);

  `ALM_PNR_AXI_RD_MASTER_WIRES(desc_rd)
  `ALM_PNR_SLOTS_OWNER_WIRES(slots)
  `ALM_PNR_SLOT_VIEW_OWNER_WIRES(slot_view)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(layer_demap_rd, layer_demap_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(soft_demap_rd, soft_demap_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(tp_rd, tp_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(descrambler_rd, descrambler_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(cb_split_rd, cb_split_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(rr_rd, rr_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(prefetch_rd, prefetch_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(writeback_rd, writeback_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(unpack_rd, unpack_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(pack_rd, pack_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(front_rd, out_front_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(burst_rd, out_burst_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(record_rd, out_record_slot_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(status_rd, status_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(uci_map_rd, uci_param_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(uci_out_rd, uci_param_t)
  `ALM_PNR_FLAG_SINK_WIRES(fe_flag)
  `ALM_PNR_FLAG_SINK_WIRES(harq_flag)
  `ALM_PNR_FLAG_SINK_WIRES(tp_flag)
  `ALM_PNR_HARQ_CONTEXTS_WIRES(harq)
  `ALM_PNR_RETIRE_SINK_WIRES(retire)
  `ALM_PNR_PACKET_DONE_SINK_WIRES(packet_done)

  // Decoder and CB CRC read ports, one per core
  alm_slot_rd_if #(.T(ldpc_slot_t)) ldpc_rd[DEC_CORES] ();
  alm_slot_rd_if #(.T(crc_slot_t)) crc_rd[DEC_CORES] ();

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core_rd
    assign ldpc_rd[c].slot   = ldpc_rd_slot[c];
    assign ldpc_rd_fields[c] = ldpc_rd[c].fields;
    assign crc_rd[c].slot    = crc_rd_slot[c];
    assign crc_rd_fields[c]  = crc_rd[c].fields;
  end

  alm_job_ctrl u_job_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .desc_rd       (desc_rd),
      .slots         (slots),
      .slot_view     (slot_view),
      .layer_demap_rd(layer_demap_rd),
      .soft_demap_rd (soft_demap_rd),
      .tp_rd         (tp_rd),
      .descrambler_rd(descrambler_rd),
      .cb_split_rd   (cb_split_rd),
      .rr_rd         (rr_rd),
      .prefetch_rd   (prefetch_rd),
      .writeback_rd  (writeback_rd),
      .ldpc_rd       (ldpc_rd),
      .crc_rd        (crc_rd),
      .unpack_rd     (unpack_rd),
      .pack_rd       (pack_rd),
      .front_rd      (front_rd),
      .burst_rd      (burst_rd),
      .record_rd     (record_rd),
      .status_rd     (status_rd),
      .uci_map_rd    (uci_map_rd),
      .uci_out_rd    (uci_out_rd),
      .fe_flag       (fe_flag),
      .harq_flag     (harq_flag),
      .tp_flag       (tp_flag),
      .harq          (harq),
      .retire        (retire),
      .packet_done   (packet_done),
      .irq           (irq)
  );

endmodule
