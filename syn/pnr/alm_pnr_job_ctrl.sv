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
    `ALM_PNR_FLAG_SINK_PORTS(fe_flag),
    `ALM_PNR_FLAG_SINK_PORTS(harq_flag),
    `ALM_PNR_HARQ_CONTEXTS_PORTS(harq),
    `ALM_PNR_RETIRE_SINK_PORTS(retire),
    output logic                   irq
);

  `ALM_PNR_AXI_RD_MASTER_WIRES(desc_rd)
  `ALM_PNR_SLOTS_OWNER_WIRES(slots)
  `ALM_PNR_FLAG_SINK_WIRES(fe_flag)
  `ALM_PNR_FLAG_SINK_WIRES(harq_flag)
  `ALM_PNR_HARQ_CONTEXTS_WIRES(harq)
  `ALM_PNR_RETIRE_SINK_WIRES(retire)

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
      .fe_flag       (fe_flag),
      .harq_flag     (harq_flag),
      .harq          (harq),
      .retire        (retire),
      .irq           (irq)
  );

endmodule
