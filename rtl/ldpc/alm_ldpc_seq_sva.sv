// =============================================================================
// alm_ldpc_seq_sva.sv : hazard, handshake and iteration checks for alm_ldpc_seq
// =============================================================================

module alm_ldpc_seq_sva
  import alm_pkg::*;
  import alm_ldpc_pkg::*;
#(
    parameter int DEC_COL_LATENCY = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     dec_token_valid,
    input logic                     dec_token_ready,
    input logic                     col_req,
    input logic                     col_rsp_valid,
    input logic                     release_valid,
    input logic                     read_valid,
    input logic                     read_readout,
    input logic        [ COL_W-1:0] read_column,
    input logic                     read_last,
    input logic                     copy_valid,
    input logic                     write_valid,
    input logic        [ COL_W-1:0] write_column,
    input logic                     layer_done,
    input logic        [ITER_W-1:0] iter_max,
    input logic        [  ITER_W:0] issued_iterations,
    input logic                     ro_col_valid,
    input logic                     ro_col_ready,
    input dec_column_t              ro_col,
    input logic                     ro_done_valid,
    input logic                     ro_done_ready,
    input dec_done_t                ro_done
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // ---------------------------------------------------------------------------
  // Shadow of the columns with a write in flight
  // ---------------------------------------------------------------------------

  logic [POST_WORDS-1:0] in_flight;
  logic                  edge_read;
  int                    tokens_open;
  int                    layers_open;

  assign edge_read = read_valid && !read_readout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      if (write_valid) begin
        in_flight[write_column] <= 1'b0;
      end
      if (edge_read) begin
        in_flight[read_column] <= 1'b1;
      end
    end
  end

  // Tokens taken and not yet answered by a decision; layers read and not done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens_open <= 0;
      layers_open <= 0;
    end else begin
      tokens_open <= tokens_open + int'(dec_token_valid && dec_token_ready)
                   - int'(ro_done_valid && ro_done_ready && (ro_done.skip || ro_done.commit));
      layers_open <= layers_open + int'(edge_read && read_last) - int'(layer_done);
    end
  end

  // verilog_format: off

  // Read-after-write hazards. Up to three layers can be open: one writing,
  // one waiting for the write port and one that has finished its reads.
  a_no_pending_read   : assert property (edge_read |-> !in_flight[read_column]);
  a_write_was_read    : assert property (write_valid |-> in_flight[write_column]);
  a_readout_drained   : assert property (read_valid && read_readout |-> in_flight == '0);
  a_no_copy_in_decode : assert property (copy_valid |-> !read_valid && in_flight == '0);
  a_layers_balanced   : assert property (layers_open >= 0 && layers_open <= 3);

  // Column reads answered after the stated latency, one for one
  a_rsp_latency       : assert property (col_req |-> ##DEC_COL_LATENCY col_rsp_valid);
  a_rsp_requested     : assert property (history_clean(DEC_COL_LATENCY) && col_rsp_valid
                                         |-> $past(col_req, DEC_COL_LATENCY));

  // One token at a time, one release and one decision for each
  a_one_token         : assert property (tokens_open >= 0 && tokens_open <= 1);
  a_token_when_free   : assert property (dec_token_ready |-> tokens_open == 0);
  a_release_once      : assert property (release_valid |=> !release_valid);

  // Iteration count
  a_iterations_limit  : assert property (tokens_open != 0 |-> issued_iterations <= (ITER_W + 1)'(iter_max));
  a_done_iterations   : assert property (ro_done_valid && !ro_done.skip
                                         |-> ro_done.iterations != '0 && ro_done.iterations <= iter_max);
  a_done_skip_commit  : assert property (ro_done_valid && ro_done.skip |-> !ro_done.commit);

  // Handshakes
  a_col_stable        : assert property (ro_col_valid && !ro_col_ready |=> ro_col_valid && $stable(ro_col));
  a_done_stable       : assert property (ro_done_valid && !ro_done_ready |=> ro_done_valid && $stable(ro_done));
  a_no_col_with_done  : assert property (ro_done_valid |-> !ro_col_valid);

  // verilog_format: on

endmodule
