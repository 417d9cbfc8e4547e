// =============================================================================
// alm_harq_prefetch_sva.sv : AXI read and fill checks for HARQ prefetch
// =============================================================================

module alm_harq_prefetch_sva
  import alm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ar_valid,
    input logic                       ar_ready,
    input logic      [AXI_ADDR_W-1:0] ar_addr,
    input logic      [ AXI_LEN_W-1:0] ar_len,
    input logic                       r_valid,
    input logic                       r_ready,
    input logic                       fill_req,
    input job_tag_t                   fill_job,
    input logic                       fill_ack,
    input logic                       flag_push,
    input logic                       flag_ready
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;

  default clocking cb @(posedge clk);
  endclocking
  `include "alm_checker_guard.svh"

  int reads_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= 0;
    end else begin
      reads_out <= reads_out + int'(ar_valid && ar_ready);
    end
  end

  // verilog_format: off

  // Address channel holds until taken, and bursts stay inside 4 KB
  a_ar_hold    : assert property (ar_valid && !ar_ready |=> ar_valid && $stable(ar_addr)
                                                           && $stable(ar_len));
  a_ar_4k      : assert property (ar_valid |-> int'(ar_addr % PAGE_BYTES)
                                               + (int'(ar_len) + 1) * BEAT_BYTES <= PAGE_BYTES);
  a_ar_len     : assert property (ar_valid |-> ar_len < AXI_LEN_W'(BURST_BEATS));
  a_ar_aligned : assert property (ar_valid |-> ar_addr[4:0] == '0);
  a_r_expected : assert property (r_valid && r_ready |-> reads_out > 0);

  // Context table handshake
  a_fill_hold  : assert property (fill_req && !fill_ack |=> fill_req && $stable(fill_job));

  // The flag queue never overflows
  a_flag_room  : assert property (flag_push |-> flag_ready);

  // verilog_format: on

endmodule
