// =============================================================================
// alm_uci_out_sva.sv : checks for the UCI writer
// =============================================================================

module alm_uci_out_sva
  import alm_pkg::*;
#(
    parameter int SEGMENT_BEATS = BURST_BEATS
) (
    input logic                                        clk,
    input logic                                        rst_n,
    // write channels
    input logic                                        aw_valid,
    input logic                                        aw_ready,
    input logic      [AXI_ADDR_W-1:0]                  aw_addr,
    input logic      [ AXI_LEN_W-1:0]                  aw_len,
    input logic                                        w_valid,
    input logic                                        w_ready,
    input logic      [AXI_DATA_W-1:0]                  w_data,
    input logic      [AXI_STRB_W-1:0]                  w_strb,
    input logic                                        w_last,
    input logic                                        b_valid,
    // input port and intake
    input logic                                        in_valid,
    input logic                                        in_ready,
    input logic                                        beat_take,
    input uci_beat_t                                   beat,
    input logic                                        held_valid,
    input logic                                        held_write,
    input logic                                        write,
    input logic      [           2:0]                  write_onehot,
    input logic                                        write_queue,
    input logic      [           1:0]                  write_seg,
    input logic      [           4:0]                  write_index,
    input logic                                        reading,
    input logic      [           1:0]                  read_seg,
    input logic      [           3:0]                  read_beat,
    input job_tag_t                                    job_tag,
    input logic                                        job_run,
    input logic                                        job_place,
    input logic                                        job_live,
    input logic      [           2:0]                  active,
    input logic      [           2:0][UCI_BYTES_W-1:0] job_bytes,
    // buffer and issue state
    input logic      [           3:0]                  seg_used,
    input logic                                        aw_waiting,
    input logic                                        read_waiting,
    input logic                                        aw_open,
    input logic                                        aw_issue,
    input logic                                        aw_commit,
    input logic                                        pend_room,
    // reports
    input logic                                        done_valid,
    input logic                                        done_ready,
    input uci_done_t                                   done,
    input logic      [ JOB_SLOTS-1:0]                  slot_ready,
    input logic      [ JOB_SLOTS-1:0]                  slot_lap
);

  localparam int PageBytes = 4096;
  localparam int LineBytes = AXI_DATA_W / 8;
  localparam int LenDepth = 8;

  // Input cycles that the unit may spend blocked on its own account: every
  // line of the four segments leaving on W, a few cycles per segment to
  // commit and read, and the start of the next job
  localparam int OwnWaitBound = 4 * (SEGMENT_BEATS + 3) + 8;

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  logic aw_fire;
  logic w_fire;
  logic done_fire;

  assign aw_fire   = aw_valid && aw_ready;
  assign w_fire    = w_valid && w_ready;
  assign done_fire = done_valid && done_ready;

  // ===========================================================================
  // Burst lengths in issue order, for the W beat count
  // ===========================================================================

  logic [AXI_LEN_W-1:0] issued_len [LenDepth];
  logic [          2:0] len_head;
  logic [          2:0] len_tail;
  logic [          3:0] len_count;
  logic [AXI_LEN_W-1:0] beat_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_head   <= '0;
      len_tail   <= '0;
      len_count  <= '0;
      beat_index <= '0;
    end else begin
      if (aw_issue) begin
        len_tail <= len_tail + 1'b1;
      end
      if (w_fire && w_last) begin
        len_head <= len_head + 1'b1;
      end
      len_count <= len_count + 4'(aw_issue) - 4'(w_fire && w_last);
      if (w_fire) begin
        beat_index <= w_last ? '0 : beat_index + 1'b1;
      end
    end
  end

  // The burst fields follow the issue by one cycle
  logic aw_issued;

  always_ff @(posedge clk) begin
    aw_issued <= aw_issue;
    if (aw_issued) begin
      issued_len[len_tail-1'b1] <= aw_len;
    end
  end

  // ===========================================================================
  // Class byte counts of the intake's job
  // ===========================================================================

  // A punctured beat gives its LLRs to HARQ-ACK and as many zeros to CSI part 2
  logic [UCI_BYTES_W-1:0] taken      [3];
  logic [            1:0] beat_class;
  logic                   beat_known;
  logic                   zero_known;

  assign beat_class = beat.punct ? 2'd0 : 2'(beat.cls) - 2'd1;
  assign beat_known = beat.cls != UCI_CLASS_SCH;
  assign zero_known = beat.punct && (beat.cls == UCI_CLASS_CSI2);

  always_ff @(posedge clk) begin
    for (int c = 0; c < 3; c++) begin
      if (job_place) begin
        taken[c] <= '0;
      end else if (beat_take && ((beat_known && (beat_class == 2'(c))) || (zero_known && (c == 2))))
      begin
        taken[c] <= taken[c] + UCI_BYTES_W'(beat.count);
      end
    end
  end

  // ===========================================================================
  // Reports
  // ===========================================================================

  job_tag_t report_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_expected <= '0;
    end else if (done_fire) begin
      report_expected <= tag_next(report_expected);
    end
  end

  // verilog_format: off

  // ===========================================================================
  // AXI write channels
  // ===========================================================================

  a_aw_hold        : assert property (aw_valid && !aw_ready
                                      |=> aw_valid && $stable(aw_addr) && $stable(aw_len));
  a_w_hold         : assert property (w_valid && !w_ready
                                      |=> w_valid && $stable(w_data) && $stable(w_strb)
                                          && $stable(w_last));
  a_burst_length   : assert property (aw_valid |-> aw_len < AXI_LEN_W'(BURST_BEATS)
                                                   && aw_len < AXI_LEN_W'(SEGMENT_BEATS));
  a_beat_aligned   : assert property (aw_valid |-> aw_addr[$clog2(LineBytes)-1:0] == '0);
  a_no_4k_crossing : assert property (aw_valid |-> 32'(aw_addr[11:0])
                                                   + (32'(aw_len) + 1) * LineBytes <= PageBytes);
  a_issue_order    : assert property (len_count <= 4'(LenDepth));
  a_w_issued       : assert property (w_valid |-> len_count != '0);
  a_w_beats        : assert property (w_fire |-> w_last == (beat_index == issued_len[len_head]));
  a_w_strobes      : assert property (w_valid && !w_last |-> &w_strb);
  a_w_not_empty    : assert property (w_valid |-> w_strb != '0);

  // ===========================================================================
  // Intake and class byte counts
  // ===========================================================================

  a_beat_job       : assert property (beat_take |-> beat.job == job_tag);
  a_beat_class     : assert property (beat_take |-> beat_known && active[beat_class]);
  a_beat_punct     : assert property (beat_take && beat.punct |-> zero_known && active[2]);
  a_beat_count     : assert property (beat_take |-> beat.count <= FE_CNT_W'(FE_LLRS));
  a_class_bytes    : assert property (beat_take && beat_known
                                      |-> 23'(taken[beat_class]) + 23'(beat.count)
                                          <= 23'(job_bytes[beat_class]));
  a_zero_bytes     : assert property (beat_take && zero_known
                                      |-> 23'(taken[2]) + 23'(beat.count) <= 23'(job_bytes[2]));
  a_job_bytes      : assert property (job_run && (active == '0)
                                      |-> taken[0] == job_bytes[0] && taken[1] == job_bytes[1]
                                          && taken[2] == job_bytes[2]);

  // ===========================================================================
  // Line writes
  // ===========================================================================

  // CSI part 2 lines are written in order, so a held line goes first
  a_zero_line_first : assert property (write && write_onehot[2] && !held_write |-> !held_valid);
  a_one_class       : assert property (write |-> $onehot(write_onehot));

  // A class that fills a segment still being read writes only lines the read
  // has passed, and does not queue the segment
  a_behind_read     : assert property (write && reading && (write_seg == read_seg)
                                       |-> (write_index < 5'(read_beat)) && !write_queue);

  // ===========================================================================
  // Reports in job order
  // ===========================================================================

  a_done_hold      : assert property (done_valid && !done_ready
                                      |=> done_valid && $stable(done));
  a_done_order     : assert property (done_fire |-> done.job == report_expected);
  a_done_live      : assert property (done_valid |-> tag_live(done.job, slot_ready, slot_lap));

  // verilog_format: on

  // ===========================================================================
  // Progress (the bound under a responsive memory is proven formally)
  // ===========================================================================

  // At most three segments fill at once, so a full buffer always holds a
  // segment on its way to W
  a_full_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                      (&seg_used) |-> aw_waiting || read_waiting || w_valid);

  // A full buffer with a segment queued raises its AW, or drops it, in the
  // same cycle unless the address channel or the response queue holds it
  a_full_raises_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                      (&seg_used) && aw_waiting && aw_open && pend_room
                                      |-> aw_commit);

  // Blocked input cycles in which the memory side holds nothing up: no AW or
  // W waits for its ready and the response queue has room
  logic                              axi_wait;
  logic [$clog2(OwnWaitBound+2)-1:0] own_wait;

  assign axi_wait = (aw_valid && !aw_ready) || (w_valid && !w_ready) || (!pend_room && !b_valid)
                    || !job_live;

  always_ff @(posedge clk) begin
    if (!rst_n || !in_valid || in_ready) begin
      own_wait <= '0;
    end else if (!axi_wait && (own_wait <= OwnWaitBound)) begin
      own_wait <= own_wait + 1'b1;
    end
  end

  a_own_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !clock_low) own_wait <= OwnWaitBound);

endmodule
