// =============================================================================
// alm_axi_wr_mux.sv : AXI4 write channel sharing between requesters
// =============================================================================

module alm_axi_wr_mux
  import alm_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           alm_axi_wr_if.slave                  harq,
           alm_axi_wr_if.slave                  out,
    // AXI4 master write channels
    output logic               [  AXI_ID_W-1:0] m_axi_awid,
    output logic               [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic               [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic               [           2:0] m_axi_awsize,
    output logic               [           1:0] m_axi_awburst,
    output logic               [           3:0] m_axi_awcache,
    output logic               [           2:0] m_axi_awprot,
    output logic                                m_axi_awvalid,
    input  logic                                m_axi_awready,
    output logic               [AXI_DATA_W-1:0] m_axi_wdata,
    output logic               [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                m_axi_wlast,
    output logic                                m_axi_wvalid,
    input  logic                                m_axi_wready,
    input  logic               [  AXI_ID_W-1:0] m_axi_bid,
    input  logic               [           1:0] m_axi_bresp,
    input  logic                                m_axi_bvalid,
    output logic                                m_axi_bready
);

  // Bursts whose AW has been granted but whose W has not finished. The order
  // queue holds one bit per burst: 1 for the output DMA, 0 for HARQ.
  localparam int QueueDepth = 4;
  localparam int QueuePtrW = $clog2(QueueDepth);
  localparam int QueueCntW = $clog2(QueueDepth + 1);

  // ---------------------------------------------------------------------------
  // Address arbitration
  // ---------------------------------------------------------------------------

  logic                  slot_open;
  logic                  queue_room;
  logic                  grant_harq;
  logic                  grant_out;
  logic                  aw_fire;
  logic                  last_was_out;
  logic [QueueDepth-1:0] order;
  logic [ QueuePtrW-1:0] push_ptr;
  logic [ QueuePtrW-1:0] pop_ptr;
  logic [ QueueCntW-1:0] queued;
  logic [ QueueCntW-1:0] addressed;
  logic                  w_open;
  logic                  w_from_out;
  logic                  w_done;
  logic                  aw_sent;

  assign slot_open = !m_axi_awvalid || m_axi_awready;
  assign queue_room = (queued != QueueCntW'(QueueDepth));
  assign grant_out = slot_open && queue_room && out.aw_valid && (!harq.aw_valid || !last_was_out);
  assign grant_harq = slot_open && queue_room && harq.aw_valid && !grant_out;
  assign aw_fire = grant_harq || grant_out;
  assign aw_sent = m_axi_awvalid && m_axi_awready;

  assign harq.aw_ready = grant_harq;
  assign out.aw_ready = grant_out;

  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      last_was_out  <= 1'b0;
      push_ptr      <= '0;
      pop_ptr       <= '0;
      queued        <= '0;
      addressed     <= '0;
    end else begin
      if (aw_fire) begin
        m_axi_awvalid <= 1'b1;
        last_was_out  <= grant_out;
        push_ptr      <= push_ptr + 1'b1;
      end else if (m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
      end
      if (w_done) begin
        pop_ptr <= pop_ptr + 1'b1;
      end
      if (aw_fire && !w_done) begin
        queued <= queued + 1'b1;
      end else if (w_done && !aw_fire) begin
        queued <= queued - 1'b1;
      end
      if (aw_sent && !w_done) begin
        addressed <= addressed + 1'b1;
      end else if (w_done && !aw_sent) begin
        addressed <= addressed - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      order[push_ptr] <= grant_out;
      m_axi_awid      <= grant_out ? ID_OUT : ID_HARQ_WR;
      m_axi_awaddr    <= grant_out ? out.aw_addr : harq.aw_addr;
      m_axi_awlen     <= grant_out ? out.aw_len : harq.aw_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------

  // W belongs to the oldest burst whose AW has been accepted, until WLAST
  assign w_open       = (addressed != '0);
  assign w_from_out   = order[pop_ptr];

  assign m_axi_wvalid = w_open && (w_from_out ? out.w_valid : harq.w_valid);
  assign m_axi_wdata  = w_from_out ? out.w_data : harq.w_data;
  assign m_axi_wstrb  = w_from_out ? out.w_strb : harq.w_strb;
  assign m_axi_wlast  = w_from_out ? out.w_last : harq.w_last;

  assign out.w_ready  = w_open && w_from_out && m_axi_wready;
  assign harq.w_ready = w_open && !w_from_out && m_axi_wready;
  assign w_done       = m_axi_wvalid && m_axi_wready && m_axi_wlast;

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  // B is routed by the ID of the response held in the slice, so the
  // requesters' ready never reaches BREADY in the same cycle
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_resp_t;

  b_resp_t b_in;
  b_resp_t b_held;
  logic    b_held_valid;
  logic    b_held_ready;
  logic    to_harq;
  logic    to_out;

  assign b_in = '{id: m_axi_bid, resp: m_axi_bresp};

  alm_axi_resp_slice #(
      .WIDTH($bits(b_resp_t))
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_bvalid),
      .in_ready (m_axi_bready),
      .in_data  (b_in),
      .out_valid(b_held_valid),
      .out_ready(b_held_ready),
      .out_data (b_held)
  );

  assign to_harq      = (b_held.id == ID_HARQ_WR);
  assign to_out       = (b_held.id == ID_OUT);
  assign harq.b_valid = b_held_valid && to_harq;
  assign out.b_valid  = b_held_valid && to_out;
  assign harq.b_resp  = b_held.resp;
  assign out.b_resp   = b_held.resp;

  // A response of an unknown ID is taken and dropped
  assign b_held_ready = to_harq ? harq.b_ready : (to_out ? out.b_ready : 1'b1);

endmodule
