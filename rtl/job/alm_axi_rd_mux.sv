// =============================================================================
// alm_axi_rd_mux.sv : AXI4 read channel sharing between requesters
// =============================================================================

module alm_axi_rd_mux
  import alm_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           alm_axi_rd_if.slave                  desc,
           alm_axi_rd_if.slave                  harq,
    // AXI4 master read channels
    output logic               [  AXI_ID_W-1:0] m_axi_arid,
    output logic               [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic               [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic               [           2:0] m_axi_arsize,
    output logic               [           1:0] m_axi_arburst,
    output logic               [           3:0] m_axi_arcache,
    output logic               [           2:0] m_axi_arprot,
    output logic                                m_axi_arvalid,
    input  logic                                m_axi_arready,
    input  logic               [  AXI_ID_W-1:0] m_axi_rid,
    input  logic               [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic               [           1:0] m_axi_rresp,
    input  logic                                m_axi_rlast,
    input  logic                                m_axi_rvalid,
    output logic                                m_axi_rready
);

  localparam int CountWidth = $clog2(MAX_READS + 1);

  // ---------------------------------------------------------------------------
  // Address arbitration
  // ---------------------------------------------------------------------------

  logic                  slot_open;
  logic                  credit;
  logic                  grant_desc;
  logic                  grant_harq;
  logic                  last_was_desc;
  logic [CountWidth-1:0] outstanding;
  logic                  ar_fire;
  logic                  r_done;

  // Every read holds a credit from its AR handshake to its RLAST, counted
  // from the moment it enters the output register.
  assign slot_open     = !m_axi_arvalid || m_axi_arready;
  assign credit        = (outstanding != CountWidth'(MAX_READS));
  assign grant_desc    = slot_open && credit && desc.ar_valid && (!harq.ar_valid || !last_was_desc);
  assign grant_harq    = slot_open && credit && harq.ar_valid && !grant_desc;
  assign ar_fire       = grant_desc || grant_harq;

  assign desc.ar_ready = grant_desc;
  assign harq.ar_ready = grant_harq;

  assign m_axi_arsize  = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      last_was_desc <= 1'b0;
      outstanding   <= '0;
    end else begin
      if (ar_fire) begin
        m_axi_arvalid <= 1'b1;
        last_was_desc <= grant_desc;
      end else if (m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
      end
      if (ar_fire && !r_done) begin
        outstanding <= outstanding + 1'b1;
      end else if (r_done && !ar_fire) begin
        outstanding <= outstanding - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      m_axi_arid   <= grant_desc ? ID_DESC : ID_HARQ_RD;
      m_axi_araddr <= grant_desc ? desc.ar_addr : harq.ar_addr;
      m_axi_arlen  <= grant_desc ? desc.ar_len : harq.ar_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data routing
  // ---------------------------------------------------------------------------

  // R is routed by the ID of the beat held in the slice, so the requesters'
  // ready never reaches RREADY in the same cycle
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } r_beat_t;

  r_beat_t r_in;
  r_beat_t r_held;
  logic    r_held_valid;
  logic    r_held_ready;
  logic    to_desc;
  logic    to_harq;

  assign r_in = '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast};

  alm_axi_resp_slice #(
      .WIDTH($bits(r_beat_t))
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  (r_in),
      .out_valid(r_held_valid),
      .out_ready(r_held_ready),
      .out_data (r_held)
  );

  assign to_desc = (r_held.id == ID_DESC);
  assign to_harq = (r_held.id == ID_HARQ_RD);

  assign desc.r_valid = r_held_valid && to_desc;
  assign harq.r_valid = r_held_valid && to_harq;
  assign desc.r_data = r_held.data;
  assign harq.r_data = r_held.data;
  assign desc.r_resp = r_held.resp;
  assign harq.r_resp = r_held.resp;
  assign desc.r_last = r_held.last;
  assign harq.r_last = r_held.last;

  // A beat of an unknown ID is taken and dropped
  assign r_held_ready = to_desc ? desc.r_ready : (to_harq ? harq.r_ready : 1'b1);

  // The credit returns when RLAST enters the slice
  assign r_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;

endmodule
