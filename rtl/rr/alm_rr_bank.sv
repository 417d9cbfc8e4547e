// =============================================================================
// alm_rr_bank.sv : flush arbitration and read-modify-write for one bank
// =============================================================================

module alm_rr_bank
  import alm_pkg::*;
  import alm_rr_pkg::*;
#(
    parameter int BANK = 0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic       [MAX_ROWS-1:0] head_valid,
    input  flush_t     [MAX_ROWS-1:0] head,
    output logic       [MAX_ROWS-1:0] grant,
    output logic                      rd,
    output logic                      wr,
    output logic       [   BUF_W-1:0] rd_buffer,
    output logic       [   BUF_W-1:0] wr_buffer,
    output logic       [  WORD_W-1:0] rd_addr,
    output logic       [  WORD_W-1:0] wr_addr,
    output bank_word_t                wdata,
    input  bank_word_t                rdata,
    input  logic       [   BUF_W-1:0] drain_buffer,
    output logic                      drain_busy
);

  logic       [MAX_ROWS-1:0] request;
  logic                      read_slot;
  logic                      issue;
  logic                      take;
  bank_op_t                  selected;
  logic                      pick_valid;
  bank_op_t                  pick;
  logic                      first_valid;
  bank_op_t                  first_op;
  logic                      second_valid;
  bank_op_t                  second_op;
  logic                      forward_valid;
  logic       [   BUF_W-1:0] forward_buffer;
  logic       [  WORD_W-1:0] forward_word;
  bank_word_t                forward_data;
  bank_word_t                base;
  bank_word_t                sum;

  always_comb begin
    for (int k = 0; k < MAX_ROWS; k++) begin
      request[k] = head_valid[k] && (head[k].group == GROUP_W'(BANK));
    end
  end

  // Lowest row first, into a pick register that drives the bank address
  always_comb begin
    grant    = '0;
    selected = '{buffer: head[0].buffer, word: head[0].word, mask: head[0].mask, llr: head[0].llr};
    for (int k = MAX_ROWS - 1; k >= 0; k--) begin
      if (request[k]) begin
        grant    = '0;
        grant[k] = 1'b1;
        selected = '{buffer: head[k].buffer, word: head[k].word, mask: head[k].mask,
                     llr: head[k].llr};
      end
    end
    if (!take) begin
      grant = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-modify-write pipeline
  // ---------------------------------------------------------------------------

  // A bank reads only in a cycle that no write needs, so the reads run up to
  // two ahead of the writes. A read of a word whose previous update is written in
  // the next cycle takes that update's sum instead of the stale RAM data. Two
  // CBs may share the pipeline at a CB boundary, so the buffer is compared too.
  assign read_slot = !second_valid;
  assign issue     = pick_valid && read_slot;
  assign take      = !pick_valid || issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid    <= 1'b0;
      first_valid   <= 1'b0;
      second_valid  <= 1'b0;
      forward_valid <= 1'b0;
    end else begin
      if (take) begin
        pick_valid <= |request;
      end
      first_valid   <= issue;
      second_valid  <= first_valid;
      forward_valid <= second_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pick <= selected;
    end
    first_op       <= pick;
    second_op      <= first_op;
    forward_buffer <= second_op.buffer;
    forward_word   <= second_op.word;
    forward_data   <= sum;
  end

  always_comb begin
    base = (forward_valid && forward_word == second_op.word
            && forward_buffer == second_op.buffer) ? forward_data : rdata;
    for (int i = 0; i < GROUP_LANES; i++) begin
      sum[i] = base[i] + (second_op.mask[i] ? ACC_W'($signed(second_op.llr[i])) : '0);
    end
  end

  assign rd        = issue;
  assign wr        = second_valid;
  assign rd_buffer = pick.buffer;
  assign wr_buffer = second_op.buffer;
  assign rd_addr   = pick.word;
  assign wr_addr   = second_op.word;
  assign wdata     = sum;

  // Flushes of the CB whose buffer is being closed
  assign drain_busy = (pick_valid && pick.buffer == drain_buffer)
                    || (first_valid && first_op.buffer == drain_buffer)
                    || (second_valid && second_op.buffer == drain_buffer);

endmodule
