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
           alm_axi_wr_if.slave                  uci,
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
  // queue holds the requester of each burst.
  localparam int QueueDepth = 4;
  localparam int QueuePtrW = $clog2(QueueDepth);
  localparam int QueueCntW = $clog2(QueueDepth + 1);

  typedef enum logic [1:0] {
    FROM_HARQ = 2'd0,
    FROM_OUT  = 2'd1,
    FROM_UCI  = 2'd2
  } requester_e;

  // ---------------------------------------------------------------------------
  // Address arbitration
  // ---------------------------------------------------------------------------

  logic                       slot_open;
  logic                       queue_room;
  logic                       grant_harq;
  logic                       grant_out;
  logic                       grant_uci;
  logic                       aw_fire;
  requester_e                 last_grant;
  requester_e                 grant_from;
  requester_e                 order      [QueueDepth];
  logic       [QueuePtrW-1:0] push_ptr;
  logic       [QueuePtrW-1:0] pop_ptr;
  logic       [QueueCntW-1:0] queued;
  logic       [QueueCntW-1:0] addressed;
  logic                       w_open;
  requester_e                 w_from;
  logic                       w_done;
  logic                       aw_sent;

  assign slot_open  = !m_axi_awvalid || m_axi_awready;
  assign queue_room = (queued != QueueCntW'(QueueDepth));

  // Round robin: the requester after the last one granted goes first
  always_comb begin
    grant_harq = 1'b0;
    grant_out  = 1'b0;
    grant_uci  = 1'b0;
    if (slot_open && queue_room) begin
      case (last_grant)
        FROM_HARQ: begin
          grant_out  = out.aw_valid;
          grant_uci  = !out.aw_valid && uci.aw_valid;
          grant_harq = !out.aw_valid && !uci.aw_valid && harq.aw_valid;
        end
        FROM_OUT: begin
          grant_uci  = uci.aw_valid;
          grant_harq = !uci.aw_valid && harq.aw_valid;
          grant_out  = !uci.aw_valid && !harq.aw_valid && out.aw_valid;
        end
        default: begin
          grant_harq = harq.aw_valid;
          grant_out  = !harq.aw_valid && out.aw_valid;
          grant_uci  = !harq.aw_valid && !out.aw_valid && uci.aw_valid;
        end
      endcase
    end
  end

  assign aw_fire = grant_harq || grant_out || grant_uci;
  assign aw_sent = m_axi_awvalid && m_axi_awready;
  assign grant_from = grant_uci ? FROM_UCI : (grant_out ? FROM_OUT : FROM_HARQ);

  assign harq.aw_ready = grant_harq;
  assign out.aw_ready = grant_out;
  assign uci.aw_ready = grant_uci;

  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      last_grant    <= FROM_UCI;
      push_ptr      <= '0;
      pop_ptr       <= '0;
      queued        <= '0;
      addressed     <= '0;
    end else begin
      if (aw_fire) begin
        m_axi_awvalid <= 1'b1;
        last_grant    <= grant_from;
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
      order[push_ptr] <= grant_from;
      case (grant_from)
        FROM_UCI: begin
          m_axi_awid   <= ID_UCI;
          m_axi_awaddr <= uci.aw_addr;
          m_axi_awlen  <= uci.aw_len;
        end
        FROM_OUT: begin
          m_axi_awid   <= ID_OUT;
          m_axi_awaddr <= out.aw_addr;
          m_axi_awlen  <= out.aw_len;
        end
        default: begin
          m_axi_awid   <= ID_HARQ_WR;
          m_axi_awaddr <= harq.aw_addr;
          m_axi_awlen  <= harq.aw_len;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------

  // W belongs to the oldest burst whose AW has been accepted, until WLAST
  assign w_open = (addressed != '0);
  assign w_from = order[pop_ptr];

  always_comb begin
    case (w_from)
      FROM_UCI: begin
        m_axi_wvalid = w_open && uci.w_valid;
        m_axi_wdata  = uci.w_data;
        m_axi_wstrb  = uci.w_strb;
        m_axi_wlast  = uci.w_last;
      end
      FROM_OUT: begin
        m_axi_wvalid = w_open && out.w_valid;
        m_axi_wdata  = out.w_data;
        m_axi_wstrb  = out.w_strb;
        m_axi_wlast  = out.w_last;
      end
      default: begin
        m_axi_wvalid = w_open && harq.w_valid;
        m_axi_wdata  = harq.w_data;
        m_axi_wstrb  = harq.w_strb;
        m_axi_wlast  = harq.w_last;
      end
    endcase
  end

  assign harq.w_ready = w_open && (w_from == FROM_HARQ) && m_axi_wready;
  assign out.w_ready  = w_open && (w_from == FROM_OUT) && m_axi_wready;
  assign uci.w_ready  = w_open && (w_from == FROM_UCI) && m_axi_wready;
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
  logic    to_uci;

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
  assign to_uci       = (b_held.id == ID_UCI);
  assign harq.b_valid = b_held_valid && to_harq;
  assign out.b_valid  = b_held_valid && to_out;
  assign uci.b_valid  = b_held_valid && to_uci;
  assign harq.b_resp  = b_held.resp;
  assign out.b_resp   = b_held.resp;
  assign uci.b_resp   = b_held.resp;

  // A response of an unknown ID is taken and dropped
  always_comb begin
    if (to_harq) begin
      b_held_ready = harq.b_ready;
    end else if (to_out) begin
      b_held_ready = out.b_ready;
    end else if (to_uci) begin
      b_held_ready = uci.b_ready;
    end else begin
      b_held_ready = 1'b1;
    end
  end

endmodule
