// =============================================================================
// alm_soft_demap_sva.sv : handshake, order and range checks for the demapper
// =============================================================================

module alm_soft_demap_sva
  import alm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          alm_slot_view_if.monitor slot_view,
    input logic                    in_valid,
    input logic                    in_ready,
    input sym_beat_t               in_data,
    input logic                    out_valid,
    input logic                    out_ready,
    input llr_beat_t               out_data
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // Beats inside the unit: nine pipeline stages and a two-entry FIFO
  localparam int InFlight = 11;
  localparam int QueueDepth = 16;
  localparam int QueueW = $clog2(QueueDepth);

  // ---------------------------------------------------------------------------
  // Shadow queue of accepted beats
  // ---------------------------------------------------------------------------

  typedef struct packed {
    job_tag_t              job;
    logic [1:0]            count;
    logic                  last;
    logic                  bpsk;
    logic [1:0][LLR_W-1:0] bpsk_llr;
  } entry_t;

  entry_t                           queue          [QueueDepth];
  logic   [  QueueW-1:0]            write_ptr;
  logic   [  QueueW-1:0]            read_ptr;
  logic   [    QueueW:0]            level;
  logic                             in_take;
  logic                             out_take;
  logic   [  SLOT_W-1:0]            out_slot;
  logic   [FE_CNT_W-1:0]            expected_count;
  logic                             lanes_ok;
  logic                             bpsk_ok;
  logic                             packet_odd;
  logic   [  SLOT_W-1:0]            in_slot;
  logic                             in_bpsk;
  logic   [         1:0][LLR_W-1:0] in_bpsk_llr;

  assign in_take  = in_valid && in_ready;
  assign out_take = out_valid && out_ready;
  assign out_slot = tag_slot(out_data.job);
  assign in_slot  = tag_slot(in_data.job);
  assign in_bpsk  = slot_view.param[in_slot].qm == 4'd1;

  // ---------------------------------------------------------------------------
  // pi/2-BPSK reference
  // ---------------------------------------------------------------------------

  // Symbol j of a packet is codeword symbol SCR_OFFSET + j
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_odd <= 1'b0;
    end else if (in_take) begin
      packet_odd <= !in_data.last && (packet_odd ^ in_data.count[0]);
    end
  end

  function automatic logic [LLR_W-1:0] bpsk_llr(int sample_i, int sample_q, bit odd, int scale,
                                                int clip);
    int distance;
    int product;
    int magnitude;
    distance  = odd ? (sample_q - sample_i) : (sample_i + sample_q);
    product   = distance * scale;
    magnitude = ((product < 0 ? -product : product) + 2048) / 4096;
    magnitude = (magnitude > clip) ? clip : magnitude;
    return LLR_W'((product < 0) ? -magnitude : magnitude);
  endfunction

  always_comb begin
    int sample_i;
    int sample_q;
    int scale;
    int clip;
    bit odd;
    clip = int'(slot_view.param[in_slot].llr_clip);
    for (int s = 0; s < 2; s++) begin
      sample_i       = int'($signed(in_data.sample_i[s]));
      sample_q       = int'($signed(in_data.sample_q[s]));
      scale          = int'(in_data.scale[s]);
      odd            = slot_view.param[in_slot].scr_offset[0] ^ packet_odd ^ (s == 1);
      in_bpsk_llr[s] = bpsk_llr(sample_i, sample_q, odd, scale, clip);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      level     <= '0;
    end else begin
      if (in_take) begin
        queue[write_ptr] <= '{
            job: in_data.job,
            count: in_data.count,
            last: in_data.last,
            bpsk: in_bpsk,
            bpsk_llr: in_bpsk_llr
        };
        write_ptr <= write_ptr + 1'b1;
      end
      if (out_take) begin
        read_ptr <= read_ptr + 1'b1;
      end
      level <= level + (QueueW + 1)'(in_take) - (QueueW + 1)'(out_take);
    end
  end

  // LLR count and clip of the output beat
  always_comb begin
    logic signed [LLR_W-1:0] value;
    logic signed [LLR_W-1:0] clip;
    expected_count = FE_CNT_W'(slot_view.param[out_slot].qm);
    if (queue[read_ptr].count == 2'd2) begin
      expected_count = expected_count << 1;
    end
    clip    = LLR_W'(slot_view.param[out_slot].llr_clip);
    bpsk_ok = 1'b1;
    for (int s = 0; s < 2; s++) begin
      if (s < int'(queue[read_ptr].count)) begin
        bpsk_ok = bpsk_ok && (out_data.llr[s] == queue[read_ptr].bpsk_llr[s]);
      end
    end
    lanes_ok = 1'b1;
    for (int n = 0; n < FE_LLRS; n++) begin
      value = out_data.llr[n];
      if (FE_CNT_W'(n) < out_data.count) begin
        lanes_ok = lanes_ok && (value <= clip) && (value >= -clip);
      end else begin
        lanes_ok = lanes_ok && (value == '0);
      end
    end
  end

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_in_stable   : assert property (in_valid && !in_ready |=> in_valid && $stable(in_data));
  a_out_stable  : assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_reset_quiet : assert property (disable iff (1'b0) reset_settled |-> !in_ready);

  // ---------------------------------------------------------------------------
  // One LLR beat per symbol beat, in order
  // ---------------------------------------------------------------------------

  a_in_flight   : assert property (level <= (QueueW + 1)'(InFlight));
  a_out_matched : assert property (out_valid |-> level != '0);
  a_out_job     : assert property (out_valid |-> out_data.job == queue[read_ptr].job
                                                 && out_data.last == queue[read_ptr].last);
  a_out_count   : assert property (out_valid |-> out_data.count == expected_count);
  a_out_symbols : assert property (out_valid |-> out_data.symbols == queue[read_ptr].count);
  a_in_symbols  : assert property (in_valid |-> (in_data.count == 2'd1) || (in_data.count == 2'd2));
  a_out_lanes   : assert property (out_valid |-> lanes_ok);
  a_out_bpsk    : assert property (out_valid && queue[read_ptr].bpsk |-> bpsk_ok);

  c_two_symbols : cover property (out_take && (queue[read_ptr].count == 2'd2));
  c_stall       : cover property (in_valid && !in_ready);
  c_bpsk        : cover property (out_take && queue[read_ptr].bpsk);
  c_bpsk_odd    : cover property (in_take && in_bpsk && packet_odd);

  // verilog_format: on

endmodule
