// =============================================================================
// alm_tb_axi_rd_port.sv : one read requester on flat AXI4 ports
// =============================================================================

// Stands in for the read mux when a unit is tested alone. The burst fields are
// the ones the mux drives, every burst carries the fixed ID, and an R beat with
// another ID fails the run.
module alm_tb_axi_rd_port
  import alm_pkg::*;
#(
    parameter logic [AXI_ID_W-1:0] ID = '0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    alm_axi_rd_if.slave                  requester,
    output logic        [  AXI_ID_W-1:0] m_axi_arid,
    output logic        [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic        [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic        [           2:0] m_axi_arsize,
    output logic        [           1:0] m_axi_arburst,
    output logic        [           3:0] m_axi_arcache,
    output logic        [           2:0] m_axi_arprot,
    output logic                         m_axi_arvalid,
    input  logic                         m_axi_arready,
    input  logic        [  AXI_ID_W-1:0] m_axi_rid,
    input  logic        [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic        [           1:0] m_axi_rresp,
    input  logic                         m_axi_rlast,
    input  logic                         m_axi_rvalid,
    output logic                         m_axi_rready
);

  // Read address
  assign m_axi_arid         = ID;
  assign m_axi_araddr       = requester.ar_addr;
  assign m_axi_arlen        = requester.ar_len;
  assign m_axi_arsize       = 3'd5;
  assign m_axi_arburst      = 2'b01;
  assign m_axi_arcache      = 4'b0011;
  assign m_axi_arprot       = 3'b000;
  assign m_axi_arvalid      = requester.ar_valid;
  assign requester.ar_ready = m_axi_arready;

  // Read data
  assign requester.r_valid  = m_axi_rvalid;
  assign requester.r_data   = m_axi_rdata;
  assign requester.r_resp   = m_axi_rresp;
  assign requester.r_last   = m_axi_rlast;
  assign m_axi_rready       = requester.r_ready;

  // Response ID
  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  a_rid : assert property (m_axi_rvalid |-> m_axi_rid == ID);

endmodule
