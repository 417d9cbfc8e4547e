// =============================================================================
// alm_crc_deseg_sva.sv : checks for CRC and desegmentation
// =============================================================================

module alm_crc_deseg_sva
  import alm_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    // readout
    input logic                         col_valid,
    input logic                         col_ready,
    input dec_column_t                  col,
    input logic                         crc_valid,
    input logic                         done_valid,
    input logic                         done_ready,
    input dec_done_t                    done,
    // outputs
    input logic                         payload_valid,
    input logic                         payload_ready,
    input payload_beat_t                payload,
    input logic                         status_valid,
    input logic                         status_ready,
    input cb_status_t                   status,
    // CB count of the decision's job
    input logic          [CB_CNT_W-1:0] done_job_cbs,
    // payload bytes of the beat's job
    input logic          [   TBS_W-4:0] payload_job_bytes,
    // bit buffer
    input logic          [         1:0] halves_busy
);

  localparam int CrcLatency = 3;
  localparam int ByteCntW = TBS_W - 3;

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  logic col_fire;
  logic done_fire;
  logic payload_fire;
  logic status_fire;

  assign col_fire     = col_valid && col_ready;
  assign done_fire    = done_valid && done_ready;
  assign payload_fire = payload_valid && payload_ready;
  assign status_fire  = status_valid && status_ready;

  // ===========================================================================
  // Shadow counters
  // ===========================================================================

  logic [         4:0] next_column;
  logic                crc_owed;
  logic [ByteCntW-1:0] job_bytes;
  logic [    CB_W-1:0] next_cb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_column <= '0;
      crc_owed    <= 1'b0;
      job_bytes   <= '0;
      next_cb     <= '0;
    end else begin
      if (col_fire) begin
        next_column <= col.last ? '0 : next_column + 1'b1;
      end
      if (col_fire && col.last) begin
        crc_owed <= 1'b1;
      end else if (done_fire) begin
        crc_owed <= 1'b0;
      end
      if (payload_fire) begin
        job_bytes <= payload.last ? '0 : job_bytes + ByteCntW'(payload.bytes);
      end
      if (status_fire) begin
        next_cb <= status.last_cb ? '0 : next_cb + 1'b1;
      end
    end
  end

  // verilog_format: off

  // ===========================================================================
  // Readout side
  // ===========================================================================

  a_col_hold       : assert property (col_valid && !col_ready |=> col_valid && $stable(col));
  a_done_hold      : assert property (done_valid && !done_ready |=> done_valid && $stable(done));
  a_col_order      : assert property (col_fire |-> col.column == next_column);
  a_crc_latency    : assert property (col_fire && col.last |-> ##CrcLatency crc_valid);
  a_crc_caused     : assert property (crc_valid |-> $past(col_fire && col.last, CrcLatency));
  a_done_after_crc : assert property (done_fire && !done.skip |-> crc_owed);
  a_skip_alone     : assert property (done_fire && done.skip |-> !crc_owed && (next_column == '0));
  a_last_cb        : assert property (done_valid |-> done.last_cb
                                                   == (CB_CNT_W'(done.cb) + 1'b1 == done_job_cbs));
  a_halves         : assert property (halves_busy <= 2'd2);

  // ===========================================================================
  // Payload and status streams
  // ===========================================================================

  a_payload_hold   : assert property (payload_valid && !payload_ready
                                      |=> payload_valid && $stable(payload));
  a_status_hold    : assert property (status_valid && !status_ready
                                      |=> status_valid && $stable(status));
  a_beat_bytes     : assert property (payload_valid |-> (payload.bytes != '0)
                                                        && (payload.bytes <= 4'd8));
  a_full_beats     : assert property (payload_valid && !payload.last |-> payload.bytes == 4'd8);
  a_job_bytes      : assert property (payload_fire && payload.last
                                      |-> job_bytes + ByteCntW'(payload.bytes)
                                          == payload_job_bytes);
  a_status_order   : assert property (status_fire |-> status.cb == next_cb);
  a_tb_crc_on_last : assert property (status_valid && status.tb_crc_ok |-> status.last_cb);
  a_skip_no_crc    : assert property (status_valid && status.skipped
                                      |-> !status.crc_ok && !status.tb_crc_ok);

  // verilog_format: on

endmodule
