// =============================================================================
// alm_crc_deseg_sva.sv : checks for CRC and desegmentation
// =============================================================================

module alm_crc_deseg_sva
  import alm_pkg::*;
  import alm_out_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    // readouts, one per core
    input logic          [ DEC_CORES-1:0]                 col_valid,
    input logic          [ DEC_CORES-1:0]                 col_ready,
    input dec_column_t   [ DEC_CORES-1:0]                 col,
    input logic          [ DEC_CORES-1:0]                 crc_valid,
    input logic          [ DEC_CORES-1:0]                 done_valid,
    input logic          [ DEC_CORES-1:0]                 done_ready,
    input dec_done_t     [ DEC_CORES-1:0]                 done,
    // outputs
    input logic                                           payload_valid,
    input logic                                           payload_ready,
    input payload_beat_t                                  payload,
    input logic                                           status_valid,
    input logic                                           status_ready,
    input cb_status_t                                     status,
    // slot table, for the CB count and payload bytes of a job
    input job_param_t                                     slot_param    [JOB_SLOTS],
    // bit buffers
    input logic          [ DEC_CORES-1:0][           1:0] halves_busy,
    input logic          [ DEC_CORES-1:0]                 buffer_we,
    input logic          [ DEC_CORES-1:0][BIT_BUF_AW-1:0] buffer_waddr,
    input logic          [ DEC_CORES-1:0]                 buffer_re,
    input logic          [BIT_BUF_AW-1:0]                 buffer_raddr,
    input logic          [ DEC_CORES-1:0]                 buffer_release
);

  localparam int CrcLatency = 3;
  localparam int ByteCntW = TBS_W - 3;

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  function automatic logic half_of(logic [BIT_BUF_AW-1:0] address);
    return address >= BIT_BUF_AW'(CB_COLS_MAX);
  endfunction

  // ===========================================================================
  // Readout side, per core
  // ===========================================================================

  for (genvar core = 0; core < DEC_CORES; core++) begin : g_core

    logic col_fire;
    logic done_fire;
    logic commit;

    assign col_fire  = col_valid[core] && col_ready[core];
    assign done_fire = done_valid[core] && done_ready[core];
    assign commit    = done_fire && !done[core].skip && done[core].commit;

    // Shadow counters
    logic [4:0] next_column;
    logic       crc_owed;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_column <= '0;
        crc_owed    <= 1'b0;
      end else begin
        if (col_fire) begin
          next_column <= col[core].last ? '0 : next_column + 1'b1;
        end
        if (col_fire && col[core].last) begin
          crc_owed <= 1'b1;
        end else if (done_fire) begin
          crc_owed <= 1'b0;
        end
      end
    end

    // Halves holding a committed CB not yet unpacked. The readout writes the
    // half of its last column, and halves are handed back in commit order.
    logic [1:0] held;
    logic       written_half;
    logic       release_next;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held         <= '0;
        written_half <= 1'b0;
        release_next <= 1'b0;
      end else begin
        if (buffer_we[core]) begin
          written_half <= half_of(buffer_waddr[core]);
        end
        if (commit) begin
          held[written_half] <= 1'b1;
        end
        if (buffer_release[core]) begin
          held[release_next] <= 1'b0;
          release_next       <= !release_next;
        end
      end
    end

    logic [CB_CNT_W-1:0] done_job_cbs;

    assign done_job_cbs = slot_param[tag_slot(done[core].job)].c;

    // verilog_format: off

    a_col_hold       : assert property (col_valid[core] && !col_ready[core]
                                        |=> col_valid[core] && $stable(col[core]));
    a_done_hold      : assert property (done_valid[core] && !done_ready[core]
                                        |=> done_valid[core] && $stable(done[core]));
    a_col_order      : assert property (col_fire |-> col[core].column == next_column);
    a_crc_latency    : assert property (col_fire && col[core].last |-> ##CrcLatency crc_valid[core]);
    a_crc_caused     : assert property (history_clean(CrcLatency) && crc_valid[core]
                                        |-> $past(col_fire && col[core].last, CrcLatency));
    a_done_after_crc : assert property (done_fire && !done[core].skip |-> crc_owed);
    a_skip_alone     : assert property (done_fire && done[core].skip
                                        |-> !crc_owed && (next_column == '0));
    a_last_cb        : assert property (done_valid[core]
                                        |-> done[core].last_cb
                                            == (CB_CNT_W'(done[core].cb) + 1'b1 == done_job_cbs));
    a_halves         : assert property (halves_busy[core] <= 2'd2);
    a_reset_quiet    : assert property (disable iff (1'b0) reset_settled
                                        |-> !col_ready[core] && !done_ready[core]);

    // A readout never writes a half whose committed CB is not yet unpacked,
    // and the unpacker reads and hands back only such halves
    a_write_free     : assert property (buffer_we[core] |-> !held[half_of(buffer_waddr[core])]);
    a_commit_free    : assert property (commit |-> !held[written_half]);
    a_read_held      : assert property (buffer_re[core] |-> held[half_of(buffer_raddr)]);
    a_release_held   : assert property (buffer_release[core] |-> held[release_next]);
    a_halves_count   : assert property (halves_busy[core] == 2'(held[0]) + 2'(held[1]));

    // verilog_format: on

  end

  // ===========================================================================
  // Payload and status streams
  // ===========================================================================

  logic payload_fire;
  logic status_fire;

  assign payload_fire = payload_valid && payload_ready;
  assign status_fire  = status_valid && status_ready;

  logic [ByteCntW-1:0] job_bytes;
  logic [    CB_W-1:0] next_cb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_bytes <= '0;
      next_cb   <= '0;
    end else begin
      if (payload_fire) begin
        job_bytes <= payload.last ? '0 : job_bytes + ByteCntW'(payload.bytes);
      end
      if (status_fire) begin
        next_cb <= status.last_cb ? '0 : next_cb + 1'b1;
      end
    end
  end

  logic [ByteCntW-1:0] payload_job_bytes;

  assign payload_job_bytes = slot_param[tag_slot(payload.job)].tbs[TBS_W-1:3];

  // verilog_format: off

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
