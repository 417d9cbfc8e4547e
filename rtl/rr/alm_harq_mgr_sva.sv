// =============================================================================
// alm_harq_mgr_sva.sv : AXI, token and write-back checks for HARQ
// =============================================================================

module alm_harq_mgr_sva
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
    input logic                       aw_valid,
    input logic                       aw_ready,
    input logic      [AXI_ADDR_W-1:0] aw_addr,
    input logic      [ AXI_LEN_W-1:0] aw_len,
    input logic                       w_valid,
    input logic                       w_ready,
    input logic                       w_last,
    input logic                       b_valid,
    input logic                       b_ready,
    input logic                       fill_req,
    input job_tag_t                   fill_job,
    input logic                       fill_ack,
    input logic                       wb_valid,
    input job_tag_t                   wb_job,
    input logic                       enter,
    input logic                       dec_push_ready,
    input logic                       wb_push_ready,
    input logic                       data_push,
    input logic                       data_ready,
    input logic                       dec_valid,
    input logic                       dec_ready,
    input cb_token_t                  dec_data,
    input logic                       flag_valid,
    input logic                       fill_flag_push,
    input logic                       fill_flag_ready,
    input logic                       wr_flag_push,
    input logic                       wr_flag_ready,
    input logic                       wb_token_skip,
    input logic                       wb_reading
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;

  default clocking cb @(posedge clk);
  endclocking

  // Random start: the simulator may show a rising edge at time zero, before
  // any register was reset, so the checks take only the edges that follow a
  // low clock.
  bit clock_low = 1'b0;
  always @(negedge clk) clock_low <= 1'b1;
  default disable iff (rst_n !== 1'b1 || !clock_low);

  logic [AXI_LEN_W:0] w_count;
  logic [AXI_LEN_W:0] w_expected;
  logic               w_open;
  int                 writes_out;
  int                 reads_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_count    <= '0;
      w_open     <= 1'b0;
      writes_out <= 0;
      reads_out  <= 0;
    end else begin
      if (aw_valid && aw_ready) begin
        w_expected <= (AXI_LEN_W + 1)'(aw_len) + 1'b1;
        w_open     <= 1'b1;
      end
      if (w_valid && w_ready) begin
        w_count <= w_last ? '0 : w_count + 1'b1;
        if (w_last) begin
          w_open <= 1'b0;
        end
      end
      writes_out <= writes_out + int'(aw_valid && aw_ready) - int'(b_valid && b_ready);
      reads_out  <= reads_out + int'(ar_valid && ar_ready);
    end
  end

  // verilog_format: off

  // Address channels hold until taken, and bursts stay inside 4 KB
  a_ar_hold      : assert property (ar_valid && !ar_ready |=> ar_valid && $stable(ar_addr)
                                                             && $stable(ar_len));
  a_aw_hold      : assert property (aw_valid && !aw_ready |=> aw_valid && $stable(aw_addr)
                                                             && $stable(aw_len));
  a_ar_4k        : assert property (ar_valid |-> int'(ar_addr % PAGE_BYTES)
                                                 + (int'(ar_len) + 1) * BEAT_BYTES <= PAGE_BYTES);
  a_aw_4k        : assert property (aw_valid |-> int'(aw_addr % PAGE_BYTES)
                                                 + (int'(aw_len) + 1) * BEAT_BYTES <= PAGE_BYTES);
  a_ar_len       : assert property (ar_valid |-> ar_len < AXI_LEN_W'(BURST_BEATS));
  a_aw_len       : assert property (aw_valid |-> aw_len < AXI_LEN_W'(BURST_BEATS));
  a_ar_aligned   : assert property (ar_valid |-> ar_addr[4:0] == '0);
  a_aw_aligned   : assert property (aw_valid |-> aw_addr[4:0] == '0);

  // Write data follows its address at once, with WLAST on the last beat
  a_w_hold       : assert property (w_valid && !w_ready |=> w_valid);
  a_w_after_aw   : assert property (aw_valid && aw_ready |=> w_valid);
  a_w_in_burst   : assert property (w_valid |-> w_open || (aw_valid && aw_ready));
  a_w_last       : assert property (w_valid && w_ready |-> w_last == (w_count + 1'b1 == w_expected));
  a_b_expected   : assert property (b_valid && b_ready |-> writes_out > 0);
  a_writes_cap   : assert property (writes_out <= 16);
  a_r_expected   : assert property (r_valid && r_ready |-> reads_out > 0);

  // Context table handshake
  a_fill_hold    : assert property (fill_req && !fill_ack |=> fill_req && $stable(fill_job));
  a_wb_pulse     : assert property (wb_valid |=> !wb_valid || wb_job != $past(wb_job));

  // Token queues and buffers never overflow
  a_enter_room   : assert property (enter |-> dec_push_ready && wb_push_ready);
  a_data_room    : assert property (data_push |-> data_ready);
  a_flag_room    : assert property ((fill_flag_push |-> fill_flag_ready)
                                    and (wr_flag_push |-> wr_flag_ready));
  a_dec_hold     : assert property (dec_valid && !dec_ready |=> dec_valid && $stable(dec_data));
  a_skip_no_read : assert property (wb_reading |-> !wb_token_skip);
  c_flag         : cover property (flag_valid);

  // verilog_format: on

endmodule
