// =============================================================================
// alm_axi_wr_mux_tb.sv : flat-port test wrapper for the AXI write sharing
// =============================================================================

// Three requester ports (harq_*, out_*, uci_*), the alm_axi_wr_if channels flat,
// and the AXI4 master write channels. Every port is sampled on the rising
// edge of clk.
//
// Ports:
//
//   Port             Dir  Width  Meaning
//   ---------------  ---  -----  ----------------------------------------------
//   clk              in   1      clock
//   rst_n            in   1      synchronous reset, active low
//   harq_aw_valid    in   1      HARQ write-back burst request (ID 2)
//   harq_aw_ready    out  1      request accepted
//   harq_aw_addr     in   40     burst address, 32-byte aligned
//   harq_aw_len      in   8      beats minus one, at most 15
//   harq_w_valid     in   1      write data valid
//   harq_w_ready     out  1      write data taken
//   harq_w_data      in   256    write data
//   harq_w_strb      in   32     byte strobes
//   harq_w_last      in   1      last beat of the burst
//   harq_b_valid     out  1      write response of ID 2
//   harq_b_ready     in   1      response taken
//   harq_b_resp      out  2      response code
//   out_*            ...         the same for the output DMA (ID 3)
//   uci_*            ...         the same for the UCI writer (ID 4)
//   m_axi_aw*        out  40     AXI4 write address (awid, awaddr, awlen,
//                                awsize, awburst, awcache, awprot, awvalid,
//                                awready in)
//   m_axi_w*         out  256    AXI4 write data (wdata, wstrb, wlast, wvalid,
//                                wready in)
//   m_axi_b*         in   2      AXI4 write response (bid, bresp, bvalid,
//                                bready out)
module alm_axi_wr_mux_tb
  import alm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // HARQ write-back requester
    input  logic                  harq_aw_valid,
    output logic                  harq_aw_ready,
    input  logic [AXI_ADDR_W-1:0] harq_aw_addr,
    input  logic [ AXI_LEN_W-1:0] harq_aw_len,
    input  logic                  harq_w_valid,
    output logic                  harq_w_ready,
    input  logic [AXI_DATA_W-1:0] harq_w_data,
    input  logic [AXI_STRB_W-1:0] harq_w_strb,
    input  logic                  harq_w_last,
    output logic                  harq_b_valid,
    input  logic                  harq_b_ready,
    output logic [           1:0] harq_b_resp,
    // output DMA requester
    input  logic                  out_aw_valid,
    output logic                  out_aw_ready,
    input  logic [AXI_ADDR_W-1:0] out_aw_addr,
    input  logic [ AXI_LEN_W-1:0] out_aw_len,
    input  logic                  out_w_valid,
    output logic                  out_w_ready,
    input  logic [AXI_DATA_W-1:0] out_w_data,
    input  logic [AXI_STRB_W-1:0] out_w_strb,
    input  logic                  out_w_last,
    output logic                  out_b_valid,
    input  logic                  out_b_ready,
    output logic [           1:0] out_b_resp,
    // UCI writer requester
    input  logic                  uci_aw_valid,
    output logic                  uci_aw_ready,
    input  logic [AXI_ADDR_W-1:0] uci_aw_addr,
    input  logic [ AXI_LEN_W-1:0] uci_aw_len,
    input  logic                  uci_w_valid,
    output logic                  uci_w_ready,
    input  logic [AXI_DATA_W-1:0] uci_w_data,
    input  logic [AXI_STRB_W-1:0] uci_w_strb,
    input  logic                  uci_w_last,
    output logic                  uci_b_valid,
    input  logic                  uci_b_ready,
    output logic [           1:0] uci_b_resp,
    // AXI4 master write channels
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready
);

  alm_axi_wr_if harq ();
  alm_axi_wr_if out ();
  alm_axi_wr_if uci ();

  alm_tb_axi_wr_requester u_harq (
      .aw_valid(harq_aw_valid),
      .aw_ready(harq_aw_ready),
      .aw_addr (harq_aw_addr),
      .aw_len  (harq_aw_len),
      .w_valid (harq_w_valid),
      .w_ready (harq_w_ready),
      .w_data  (harq_w_data),
      .w_strb  (harq_w_strb),
      .w_last  (harq_w_last),
      .b_valid (harq_b_valid),
      .b_ready (harq_b_ready),
      .b_resp  (harq_b_resp),
      .port    (harq)
  );

  alm_tb_axi_wr_requester u_out (
      .aw_valid(out_aw_valid),
      .aw_ready(out_aw_ready),
      .aw_addr (out_aw_addr),
      .aw_len  (out_aw_len),
      .w_valid (out_w_valid),
      .w_ready (out_w_ready),
      .w_data  (out_w_data),
      .w_strb  (out_w_strb),
      .w_last  (out_w_last),
      .b_valid (out_b_valid),
      .b_ready (out_b_ready),
      .b_resp  (out_b_resp),
      .port    (out)
  );

  alm_tb_axi_wr_requester u_uci (
      .aw_valid(uci_aw_valid),
      .aw_ready(uci_aw_ready),
      .aw_addr (uci_aw_addr),
      .aw_len  (uci_aw_len),
      .w_valid (uci_w_valid),
      .w_ready (uci_w_ready),
      .w_data  (uci_w_data),
      .w_strb  (uci_w_strb),
      .w_last  (uci_w_last),
      .b_valid (uci_b_valid),
      .b_ready (uci_b_ready),
      .b_resp  (uci_b_resp),
      .port    (uci)
  );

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
