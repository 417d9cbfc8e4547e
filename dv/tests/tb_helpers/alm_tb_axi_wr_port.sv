// =============================================================================
// alm_tb_axi_wr_port.sv : one write requester on flat AXI4 ports
// =============================================================================

// Stands in for the write mux when a unit is tested alone. The burst fields
// are the ones the mux drives, every burst carries the fixed ID, and a B with
// another ID fails the run.
module alm_tb_axi_wr_port
  import alm_pkg::*;
#(
    parameter logic [AXI_ID_W-1:0] ID = '0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    alm_axi_wr_if.slave                  requester,
    output logic        [  AXI_ID_W-1:0] m_axi_awid,
    output logic        [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic        [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic        [           2:0] m_axi_awsize,
    output logic        [           1:0] m_axi_awburst,
    output logic        [           3:0] m_axi_awcache,
    output logic        [           2:0] m_axi_awprot,
    output logic                         m_axi_awvalid,
    input  logic                         m_axi_awready,
    output logic        [AXI_DATA_W-1:0] m_axi_wdata,
    output logic        [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                         m_axi_wlast,
    output logic                         m_axi_wvalid,
    input  logic                         m_axi_wready,
    input  logic        [  AXI_ID_W-1:0] m_axi_bid,
    input  logic        [           1:0] m_axi_bresp,
    input  logic                         m_axi_bvalid,
    output logic                         m_axi_bready
);

  // Write address
  assign m_axi_awid         = ID;
  assign m_axi_awaddr       = requester.aw_addr;
  assign m_axi_awlen        = requester.aw_len;
  assign m_axi_awsize       = 3'd5;
  assign m_axi_awburst      = 2'b01;
  assign m_axi_awcache      = 4'b0011;
  assign m_axi_awprot       = 3'b000;
  assign m_axi_awvalid      = requester.aw_valid;
  assign requester.aw_ready = m_axi_awready;

  // Write data
  assign m_axi_wdata        = requester.w_data;
  assign m_axi_wstrb        = requester.w_strb;
  assign m_axi_wlast        = requester.w_last;
  assign m_axi_wvalid       = requester.w_valid;
  assign requester.w_ready  = m_axi_wready;

  // Write response
  assign requester.b_valid  = m_axi_bvalid;
  assign requester.b_resp   = m_axi_bresp;
  assign m_axi_bready       = requester.b_ready;

  // Response ID
  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  a_bid : assert property (m_axi_bvalid |-> m_axi_bid == ID);

endmodule
