// =============================================================================
// alm_tp_engine_sva.sv : deprecoder engine order and bank checks
// =============================================================================

module alm_tp_engine_sva
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_table_pkg::*;
#(
    parameter  int WRITE_DELAY     = 11,
    parameter  int ROTATION_CYCLES = 4,
    localparam int StageW          = $clog2(TP_STAGES)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     start,
    input logic      [TP_SIZE_W-1:0]                start_size,
    input logic                                     busy,
    input logic                                     done,
    input logic                                     done_sat,
    input logic      [ TP_BANKS-1:0]                rd_en,
    input logic      [ TP_BANKS-1:0][TP_ADDR_W-1:0] rd_addr,
    input logic      [ TP_BANKS-1:0]                wr_en,
    input logic      [ TP_BANKS-1:0][TP_ADDR_W-1:0] wr_addr,
    input logic      [   StageW-1:0]                stage,
    input tp_radix_t                                stage_radix,
    input logic                                     issue_valid,
    input logic                                     lanes_busy,
    input logic                                     out_valid,
    input logic                                     bfly_out_valid
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // ===========================================================================
  // Symbol bookkeeping
  // ===========================================================================

  // version holds how often each point has been written since start. A point
  // read or written in stage t must have been written exactly t times before.
  logic                               accept;
  logic                               pending;
  logic [            2:0]             stages;
  logic [    TP_ADDR_W:0]             quarter;
  logic [            2:0]             version     [TP_BANKS][TP_BANK_WORDS];
  logic [WRITE_DELAY-1:0][StageW-1:0] read_stage;
  logic [   TP_BANKS-1:0]             read_order;
  logic [   TP_BANKS-1:0]             write_order;
  logic [   TP_BANKS-1:0]             read_range;
  logic [   TP_BANKS-1:0]             write_range;
  logic [           15:0]             reads;
  logic [           15:0]             writes;
  logic [           15:0]             points;
  logic [           15:0]             elapsed;
  logic [           15:0]             budget;
  logic [            2:0]             lanes;

  assign accept = start && !busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (accept) begin
      pending <= 1'b1;
    end else if (done) begin
      pending <= 1'b0;
    end
  end

  // Cycles from start to done, against the carrier pace of 3.5 cycles per RE
  // less the buffer rotation
  always_ff @(posedge clk) begin
    if (accept) begin
      elapsed <= 16'd1;
    end else if (pending && !done) begin
      elapsed <= elapsed + 16'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      reads  <= '0;
      writes <= '0;
      points <= 16'(TP_SIZE_MSC[start_size]) * 16'(TP_SIZE_STAGES[start_size]);
    end else begin
      reads  <= reads + 16'($countones(rd_en));
      writes <= writes + 16'($countones(wr_en));
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stages  <= TP_SIZE_STAGES[start_size];
      quarter <= (TP_ADDR_W + 1)'(TP_SIZE_MSC[start_size] >> 2);
      budget  <= ((16'(TP_SIZE_MSC[start_size]) * 16'd7) >> 1) - 16'(ROTATION_CYCLES);
      for (int k = 0; k < TP_BANKS; k++) begin
        for (int a = 0; a < TP_BANK_WORDS; a++) begin
          version[k][a] <= '0;
        end
      end
    end else begin
      for (int k = 0; k < TP_BANKS; k++) begin
        if (wr_en[k] && int'(wr_addr[k]) < TP_BANK_WORDS) begin
          version[k][wr_addr[k]] <= version[k][wr_addr[k]] + 3'd1;
        end
      end
    end
    read_stage <= {read_stage[WRITE_DELAY-2:0], stage};
  end

  always_comb begin
    for (int k = 0; k < TP_BANKS; k++) begin
      read_range[k] = !rd_en[k] || (TP_ADDR_W + 1)'(rd_addr[k]) < quarter;
      write_range[k] = !wr_en[k] || (TP_ADDR_W + 1)'(wr_addr[k]) < quarter;
      read_order[k] = !rd_en[k] || !read_range[k] || version[k][rd_addr[k]] == 3'(stage);
      write_order[k] = !wr_en[k] || !write_range[k]
                     || version[k][wr_addr[k]] == 3'(read_stage[WRITE_DELAY-1]);
    end
  end

  always_comb begin
    unique case (stage_radix)
      TP_RADIX_2: lanes = 3'd2;
      TP_RADIX_3: lanes = 3'd3;
      TP_RADIX_4: lanes = 3'd4;
      default:    lanes = 3'd5;
    endcase
  end

  // verilog_format: off

  // ===========================================================================
  // Start and done
  // ===========================================================================

  a_start_idle     : assert property (start |-> !busy);
  a_done_pending   : assert property (done |-> pending);
  a_accept_idle    : assert property (accept |-> !pending);
  a_done_ends_busy : assert property (done |=> !busy);
  a_busy_until_done: assert property (busy && !done |=> busy);
  a_done_sat       : assert property (done_sat |-> done);
  a_busy_after     : assert property (accept |=> busy);
  a_budget         : assert property (pending |-> elapsed <= budget);

  // ===========================================================================
  // Banks
  // ===========================================================================

  // The r points of a butterfly in r distinct banks, every address in range,
  // and each write to the addresses of its own butterfly's reads
  a_read_lanes     : assert property (rd_en != '0 |-> $countones(rd_en) == int'(lanes));
  a_read_range     : assert property (read_range == '1);
  a_write_range    : assert property (write_range == '1);
  a_write_mirror   : assert property (history_clean(WRITE_DELAY)
                                      |-> wr_en == $past(rd_en, WRITE_DELAY));
  a_write_addr     : assert property (history_clean(WRITE_DELAY) && wr_en != '0
                                      |-> wr_addr == $past(rd_addr, WRITE_DELAY));
  a_write_lanes    : assert property (bfly_out_valid == out_valid);

  // ===========================================================================
  // Stage order
  // ===========================================================================

  a_stage_rises    : assert property (history_clean(1) && busy && $past(busy)
                                      && stage != $past(stage) |-> stage == $past(stage) + 1'b1);
  a_stage_count    : assert property (busy |-> 3'(stage) < stages);
  a_stage_quiet    : assert property (history_clean(1) && stage != $past(stage)
                                      |-> !issue_valid && !lanes_busy);
  a_read_order     : assert property (read_order == '1);
  a_write_order    : assert property (history_clean(WRITE_DELAY) |-> write_order == '1);

  // With the order checks, M_sc reads and writes per stage mean that every
  // point was read and written once by every stage
  a_all_read       : assert property (done |-> reads == points);
  a_all_written    : assert property (done |=> writes == points);

  // verilog_format: on

endmodule
