// =============================================================================
// alm_pnr_axi_rd_mux.sv : AXI read arbiter with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_axi_rd_mux
  import alm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    `ALM_PNR_AXI_RD_SLAVE_PORTS(desc),
    `ALM_PNR_AXI_RD_SLAVE_PORTS(harq),
    output logic [AXI_ID_W-1:0]   m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [AXI_LEN_W-1:0]  m_axi_arlen,
    output logic [2:0]            m_axi_arsize,
    output logic [1:0]            m_axi_arburst,
    output logic [3:0]            m_axi_arcache,
    output logic [2:0]            m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [AXI_ID_W-1:0]   m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [1:0]            m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  `ALM_PNR_AXI_RD_SLAVE_WIRES(desc)
  `ALM_PNR_AXI_RD_SLAVE_WIRES(harq)

  alm_axi_rd_mux u_axi_rd_mux (
      .clk          (clk),
      .rst_n        (rst_n),
      .desc         (desc),
      .harq         (harq),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
