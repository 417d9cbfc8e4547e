// =============================================================================
// alm_uci_segments_sva.sv : checks for the UCI class lines and segments
// =============================================================================

module alm_uci_segments_sva
  import alm_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    // input beats
    input logic                             beat_take,
    input uci_beat_t                        beat,
    input logic                             job_run,
    input logic                             job_place,
    input logic      [2:0]                  active,
    input logic      [2:0][UCI_BYTES_W-1:0] job_bytes,
    // line writes
    input logic                             held_valid,
    input logic                             held_write,
    input logic                             write,
    input logic      [2:0]                  write_onehot,
    input logic                             write_queue,
    input logic      [1:0]                  write_seg,
    input logic      [4:0]                  write_index,
    input logic                             reading,
    input logic      [1:0]                  read_seg,
    input logic      [3:0]                  read_beat
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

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

  // verilog_format: off

  // ===========================================================================
  // Intake and class byte counts
  // ===========================================================================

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

  // verilog_format: on

endmodule
