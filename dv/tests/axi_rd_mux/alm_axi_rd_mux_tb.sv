// =============================================================================
// alm_axi_rd_mux_tb.sv : flat-port test wrapper for the AXI read sharing
// =============================================================================

// Two requester ports (desc_*, harq_*), the alm_axi_rd_if channels flat,
// and the AXI4 master read channels. Every port is sampled on the rising
// edge of clk.
//
// Ports:
//
//   Port             Dir  Width  Meaning
//   ---------------  ---  -----  ----------------------------------------------
//   clk              in   1      clock
//   rst_n            in   1      synchronous reset, active low
//   desc_ar_valid    in   1      descriptor read request (ID 0)
//   desc_ar_ready    out  1      request accepted
//   desc_ar_addr     in   40     burst address, 32-byte aligned
//   desc_ar_len      in   8      beats minus one
//   desc_r_valid     out  1      read data of ID 0
//   desc_r_ready     in   1      read data taken
//   desc_r_data      out  256    read data
//   desc_r_resp      out  2      response code
//   desc_r_last      out  1      last beat of the burst
//   harq_*           ...         the same for the HARQ prefetch (ID 1)
//   m_axi_ar*        out  40     AXI4 read address (arid, araddr, arlen,
//                                arsize, arburst, arcache, arprot, arvalid,
//                                arready in)
//   m_axi_r*         in   256    AXI4 read data (rid, rdata, rresp, rlast,
//                                rvalid, rready out)
module alm_axi_rd_mux_tb
  import alm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // descriptor fetch requester
    input  logic                  desc_ar_valid,
    output logic                  desc_ar_ready,
    input  logic [AXI_ADDR_W-1:0] desc_ar_addr,
    input  logic [ AXI_LEN_W-1:0] desc_ar_len,
    output logic                  desc_r_valid,
    input  logic                  desc_r_ready,
    output logic [AXI_DATA_W-1:0] desc_r_data,
    output logic [           1:0] desc_r_resp,
    output logic                  desc_r_last,
    // HARQ prefetch requester
    input  logic                  harq_ar_valid,
    output logic                  harq_ar_ready,
    input  logic [AXI_ADDR_W-1:0] harq_ar_addr,
    input  logic [ AXI_LEN_W-1:0] harq_ar_len,
    output logic                  harq_r_valid,
    input  logic                  harq_r_ready,
    output logic [AXI_DATA_W-1:0] harq_r_data,
    output logic [           1:0] harq_r_resp,
    output logic                  harq_r_last,
    // AXI4 master read channels
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  alm_axi_rd_if desc ();
  alm_axi_rd_if harq ();

  alm_tb_axi_rd_requester u_desc (
      .ar_valid(desc_ar_valid),
      .ar_ready(desc_ar_ready),
      .ar_addr (desc_ar_addr),
      .ar_len  (desc_ar_len),
      .r_valid (desc_r_valid),
      .r_ready (desc_r_ready),
      .r_data  (desc_r_data),
      .r_resp  (desc_r_resp),
      .r_last  (desc_r_last),
      .port    (desc)
  );

  alm_tb_axi_rd_requester u_harq (
      .ar_valid(harq_ar_valid),
      .ar_ready(harq_ar_ready),
      .ar_addr (harq_ar_addr),
      .ar_len  (harq_ar_len),
      .r_valid (harq_r_valid),
      .r_ready (harq_r_ready),
      .r_data  (harq_r_data),
      .r_resp  (harq_r_resp),
      .r_last  (harq_r_last),
      .port    (harq)
  );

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
