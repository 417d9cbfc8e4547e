// =============================================================================
// alm_pnr_axi_wr_mux.sv : AXI write arbiter with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_axi_wr_mux
  import alm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    `ALM_PNR_AXI_WR_SLAVE_PORTS(harq),
    `ALM_PNR_AXI_WR_SLAVE_PORTS(out),
    `ALM_PNR_AXI_WR_SLAVE_PORTS(uci),
    output logic [AXI_ID_W-1:0]   m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [AXI_LEN_W-1:0]  m_axi_awlen,
    output logic [2:0]            m_axi_awsize,
    output logic [1:0]            m_axi_awburst,
    output logic [3:0]            m_axi_awcache,
    output logic [2:0]            m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [AXI_ID_W-1:0]   m_axi_bid,
    input  logic [1:0]            m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready
);

  `ALM_PNR_AXI_WR_SLAVE_WIRES(harq)
  `ALM_PNR_AXI_WR_SLAVE_WIRES(out)
  `ALM_PNR_AXI_WR_SLAVE_WIRES(uci)

  alm_axi_wr_mux u_axi_wr_mux (
      .clk          (clk),
      .rst_n        (rst_n),
      .harq         (harq),
      .out          (out),
      .uci          (uci),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

endmodule
