// =============================================================================
// alm_tb_wires.sv : bus pass-through for the testbench helper test
// =============================================================================

module alm_tb_wires #(
    parameter int ID_W   = 4,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 256
) (
    input  logic                clk,
    input  logic                rst_n,
    // AXI4 from the test's master to the memory model
    input  logic [    ID_W-1:0] tm_axi_awid,
    input  logic [  ADDR_W-1:0] tm_axi_awaddr,
    input  logic [         7:0] tm_axi_awlen,
    input  logic [         2:0] tm_axi_awsize,
    input  logic [         1:0] tm_axi_awburst,
    input  logic                tm_axi_awvalid,
    output logic                tm_axi_awready,
    input  logic [  DATA_W-1:0] tm_axi_wdata,
    input  logic [DATA_W/8-1:0] tm_axi_wstrb,
    input  logic                tm_axi_wlast,
    input  logic                tm_axi_wvalid,
    output logic                tm_axi_wready,
    output logic [    ID_W-1:0] tm_axi_bid,
    output logic [         1:0] tm_axi_bresp,
    output logic                tm_axi_bvalid,
    input  logic                tm_axi_bready,
    input  logic [    ID_W-1:0] tm_axi_arid,
    input  logic [  ADDR_W-1:0] tm_axi_araddr,
    input  logic [         7:0] tm_axi_arlen,
    input  logic [         2:0] tm_axi_arsize,
    input  logic [         1:0] tm_axi_arburst,
    input  logic                tm_axi_arvalid,
    output logic                tm_axi_arready,
    output logic [    ID_W-1:0] tm_axi_rid,
    output logic [  DATA_W-1:0] tm_axi_rdata,
    output logic [         1:0] tm_axi_rresp,
    output logic                tm_axi_rlast,
    output logic                tm_axi_rvalid,
    input  logic                tm_axi_rready,
    output logic [    ID_W-1:0] m_axi_awid,
    output logic [  ADDR_W-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  DATA_W-1:0] m_axi_wdata,
    output logic [DATA_W/8-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [    ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [    ID_W-1:0] m_axi_arid,
    output logic [  ADDR_W-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [    ID_W-1:0] m_axi_rid,
    input  logic [  DATA_W-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    // AXI4-Stream from the stream source to the test's sink
    input  logic [        63:0] s_axis_tdata,
    input  logic [        15:0] s_axis_tuser,
    input  logic                s_axis_tlast,
    input  logic                s_axis_tvalid,
    output logic                s_axis_tready,
    output logic [        63:0] ts_axis_tdata,
    output logic [        15:0] ts_axis_tuser,
    output logic                ts_axis_tlast,
    output logic                ts_axis_tvalid,
    input  logic                ts_axis_tready
);

  // Write address and data
  assign m_axi_awid     = tm_axi_awid;
  assign m_axi_awaddr   = tm_axi_awaddr;
  assign m_axi_awlen    = tm_axi_awlen;
  assign m_axi_awsize   = tm_axi_awsize;
  assign m_axi_awburst  = tm_axi_awburst;
  assign m_axi_awvalid  = tm_axi_awvalid;
  assign tm_axi_awready = m_axi_awready;
  assign m_axi_wdata    = tm_axi_wdata;
  assign m_axi_wstrb    = tm_axi_wstrb;
  assign m_axi_wlast    = tm_axi_wlast;
  assign m_axi_wvalid   = tm_axi_wvalid;
  assign tm_axi_wready  = m_axi_wready;

  // Write response
  assign tm_axi_bid     = m_axi_bid;
  assign tm_axi_bresp   = m_axi_bresp;
  assign tm_axi_bvalid  = m_axi_bvalid;
  assign m_axi_bready   = tm_axi_bready;

  // Read address and data
  assign m_axi_arid     = tm_axi_arid;
  assign m_axi_araddr   = tm_axi_araddr;
  assign m_axi_arlen    = tm_axi_arlen;
  assign m_axi_arsize   = tm_axi_arsize;
  assign m_axi_arburst  = tm_axi_arburst;
  assign m_axi_arvalid  = tm_axi_arvalid;
  assign tm_axi_arready = m_axi_arready;
  assign tm_axi_rid     = m_axi_rid;
  assign tm_axi_rdata   = m_axi_rdata;
  assign tm_axi_rresp   = m_axi_rresp;
  assign tm_axi_rlast   = m_axi_rlast;
  assign tm_axi_rvalid  = m_axi_rvalid;
  assign m_axi_rready   = tm_axi_rready;

  // Stream
  assign ts_axis_tdata  = s_axis_tdata;
  assign ts_axis_tuser  = s_axis_tuser;
  assign ts_axis_tlast  = s_axis_tlast;
  assign ts_axis_tvalid = s_axis_tvalid;
  assign s_axis_tready  = ts_axis_tready;

endmodule
