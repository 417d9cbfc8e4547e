// =============================================================================
// alm_rate_recover.sv : circular-buffer addressing and LLR combining
// =============================================================================

module alm_rate_recover
  import alm_pkg::*;
  import alm_rr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          alm_slot_if.reader      slots,
          alm_slot_rd_if.reader   slot_rd,
          alm_stream_if.sink      cb_in,
          alm_cbb_rmw_if.combiner rmw
);

  // input and sequencing
  logic                                   open;
  logic                                   close;
  // The skip bit is read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic                                   skip;
  // verilator lint_on UNUSEDSIGNAL
  logic   [      BUF_W-1:0]               buffer;
  walk_t                                  stream_walk;
  logic                                   advance;
  logic                                   two_symbols;
  logic   [   MAX_ROWS-1:0][   LLR_W-1:0] llr_first;
  logic   [   MAX_ROWS-1:0][   LLR_W-1:0] llr_second;
  logic   [      BUF_W-1:0]               drain_buffer;

  // configuration of the next CB
  logic                                   start;
  logic                                   setup;
  walk_t                                  walk;
  logic   [            3:0]               qm;
  logic   [      NCB_W-1:0]               ncb_free;
  logic   [      NCB_W-1:0]               fill_start;
  logic   [        K_W-1:0]               filler;
  logic   [       ZC_W-1:0]               zc;
  logic   [      NCB_W-1:0]               row_offset;

  // row starts
  logic                                   setup_done;
  logic                                   load_valid;
  logic   [ROW_INDEX_W-1:0]               load_row;
  pos_t                                   load_pos;

  // rows
  logic   [   MAX_ROWS-1:0]               row_active;
  logic   [   MAX_ROWS-1:0]               row_load;
  logic   [   MAX_ROWS-1:0]               row_ok;
  logic   [   MAX_ROWS-1:0]               row_busy;
  logic   [   MAX_ROWS-1:0]               head_valid;
  flush_t [   MAX_ROWS-1:0]               head;
  logic   [   MAX_ROWS-1:0]               pop;

  // Push counts are read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic   [            1:0]               row_pushes  [MAX_ROWS];
  // verilator lint_on UNUSEDSIGNAL

  // banks
  logic   [LANE_GROUPS-1:0][MAX_ROWS-1:0] grant;
  logic   [LANE_GROUPS-1:0]               bank_busy;

  // ---------------------------------------------------------------------------
  // Input queue, CB sequencing and lookahead
  // ---------------------------------------------------------------------------

  alm_rr_input u_input (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (cb_in.valid),
      .in_ready        (cb_in.ready),
      .in_data         (cb_in.data),
      .slot_abort      (slots.abort),
      .head_slot       (slot_rd.slot),
      .head_param      (slot_rd.fields),
      .rmw_token       (rmw.token),
      .rmw_next_token  (rmw.next_token),
      .rmw_fill_token  (rmw.fill_token),
      .rmw_ready       (rmw.ready),
      .rmw_next_ready  (rmw.next_ready),
      .rmw_fill_pending(rmw.fill_pending),
      .rmw_done        (rmw.done),
      .rmw_skip        (rmw.skip),
      .start           (start),
      .setup           (setup),
      .qm              (qm),
      .ncb_free        (ncb_free),
      .fill_start      (fill_start),
      .filler          (filler),
      .zc              (zc),
      .row_offset      (row_offset),
      .walk            (walk),
      .setup_done      (setup_done),
      .load_valid      (load_valid),
      .load_row        (load_row),
      .row_load        (row_load),
      .open            (open),
      .close           (close),
      .skip            (skip),
      .buffer          (buffer),
      .stream_walk     (stream_walk),
      .row_active      (row_active),
      .advance         (advance),
      .two_symbols     (two_symbols),
      .llr_first       (llr_first),
      .llr_second      (llr_second),
      .row_ok          (row_ok),
      .pop             (pop),
      .grant           (grant),
      .drain_buffer    (drain_buffer),
      .row_busy        (row_busy),
      .bank_busy       (bank_busy)
  );

  // ---------------------------------------------------------------------------
  // Row start positions
  // ---------------------------------------------------------------------------

  alm_rr_row_start u_row_start (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .setup     (setup),
      .qm        (qm),
      .start_q   (slot_rd.fields.q0),
      .row_offset(row_offset),
      .ncb_free  (ncb_free),
      .fill_start(fill_start),
      .filler    (filler),
      .zc        (zc),
      .done      (setup_done),
      .load_valid(load_valid),
      .load_row  (load_row),
      .load_pos  (load_pos)
  );

  // ---------------------------------------------------------------------------
  // Row address generators and write combining
  // ---------------------------------------------------------------------------

  for (genvar k = 0; k < MAX_ROWS; k++) begin : g_row
    alm_rr_row u_row (
        .clk         (clk),
        .rst_n       (rst_n),
        .open        (open),
        .close       (close),
        .active      (row_active[k]),
        .advance     (advance),
        .two_symbols (two_symbols),
        .walk        (stream_walk),
        .buffer      (buffer),
        .next_walk   (walk),
        .load        (row_load[k]),
        .load_pos    (load_pos),
        .llr_first   (llr_first[k]),
        .llr_second  (llr_second[k]),
        .pop         (pop[k]),
        .drain_buffer(drain_buffer),
        .ok          (row_ok[k]),
        .drain_busy  (row_busy[k]),
        .head_valid  (head_valid[k]),
        .head        (head[k]),
        .pushed      (row_pushes[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Bank read-modify-write
  // ---------------------------------------------------------------------------

  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_bank
    alm_rr_bank #(
        .BANK(g)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .head_valid  (head_valid),
        .head        (head),
        .grant       (grant[g]),
        .rd          (rmw.rd[g]),
        .wr          (rmw.wr[g]),
        .rd_buffer   (rmw.rd_buffer[g]),
        .wr_buffer   (rmw.wr_buffer[g]),
        .rd_addr     (rmw.rd_addr[g]),
        .wr_addr     (rmw.wr_addr[g]),
        .wdata       (rmw.wdata[g]),
        .rdata       (rmw.rdata[g]),
        .drain_buffer(drain_buffer),
        .drain_busy  (bank_busy[g])
    );
  end

endmodule
