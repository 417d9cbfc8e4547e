// =============================================================================
// alm_cb_buffer.sv : three rotating CB buffers with valid bits
// =============================================================================

module alm_cb_buffer
  import alm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          alm_cbb_fill_if.pool  fill,
          alm_cbb_rmw_if.pool   rmw,
          alm_cbb_drain_if.pool drain,
          alm_cbb_col_if.pool   dec_col
);

  localparam int BankWidth = GROUP_LANES * ACC_W;
  localparam int LLR_MAX = (1 << (LLR_W - 1)) - 1;

  typedef enum logic [1:0] {
    ST_FILL,
    ST_COMBINE,
    ST_DRAIN
  } phase_t;

  typedef logic [GROUP_LANES-1:0][ACC_W-1:0] bank_word_t;
  typedef logic [GROUP_LANES-1:0][LLR_W-1:0] bank_llr_t;

  phase_t phase[CB_BUFS];
  cb_token_t token[CB_BUFS];
  logic [CB_BUFS-1:0] released;
  logic [CB_BUFS-1:0] written_back;
  logic [BUF_W-1:0] fill_ptr;
  logic [BUF_W-1:0] combine_ptr;
  logic [CB_BUFS-1:0][CB_WORDS-1:0][LANE_GROUPS-1:0] word_valid;

  logic ram_ce[CB_BUFS][LANE_GROUPS];
  logic ram_we[CB_BUFS][LANE_GROUPS];
  logic [WORD_W-1:0] ram_addr[CB_BUFS][LANE_GROUPS];
  bank_word_t ram_wdata[CB_BUFS][LANE_GROUPS];
  bank_word_t ram_rdata[CB_BUFS][LANE_GROUPS];
  logic read_valid_q[CB_BUFS][LANE_GROUPS];
  bank_word_t masked[CB_BUFS][LANE_GROUPS];

  bank_word_t fill_word;
  phase_t fill_phase;
  phase_t combine_phase;
  phase_t next_phase;
  cb_token_t combine_token;
  cb_token_t next_token;
  logic [BUF_W-1:0] combine_next;
  logic [LANE_GROUPS-1:0][BUF_W-1:0] combine_buffer_q;
  bank_word_t combine_data[LANE_GROUPS];
  bank_word_t dec_data[LANE_GROUPS];
  bank_word_t wb_data;
  logic dec_read;
  logic [BUF_W-1:0] dec_read_buffer;
  logic [WORD_W-1:0] dec_read_word;
  logic [BUF_W-1:0] dec_buffer_q;
  logic dec_req_q;
  logic dec_valid_q;
  logic [P-1:0][LLR_W-1:0] dec_llr_q;
  logic [BUF_W-1:0] wb_buffer_q;
  logic [GROUP_W-1:0] wb_group_q;
  logic wb_req_q;
  logic wb_accept;

  function automatic logic [BUF_W-1:0] next_buffer(logic [BUF_W-1:0] index);
    return (index == BUF_W'(CB_BUFS - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [LLR_W-1:0] saturate(logic [ACC_W-1:0] value);
    if ($signed(value) > $signed(ACC_W'(LLR_MAX))) begin
      return LLR_W'(LLR_MAX);
    end else if ($signed(value) < -$signed(ACC_W'(LLR_MAX))) begin
      return LLR_W'(-LLR_MAX);
    end
    return value[LLR_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Phase of each buffer
  // ---------------------------------------------------------------------------

  assign combine_next = next_buffer(combine_ptr);

  // Buffer selections; the pointers never reach CB_BUFS
  always_comb begin
    fill_phase    = ST_DRAIN;
    combine_phase = ST_DRAIN;
    next_phase    = ST_DRAIN;
    combine_token = token[0];
    next_token    = token[0];
    dec_data      = masked[0];
    wb_data       = masked[0][0];
    for (int g = 0; g < LANE_GROUPS; g++) begin
      combine_data[g] = masked[0][g];
    end
    for (int b = 0; b < CB_BUFS; b++) begin
      if (fill_ptr == BUF_W'(b)) begin
        fill_phase = phase[b];
      end
      if (combine_ptr == BUF_W'(b)) begin
        combine_phase = phase[b];
        combine_token = token[b];
      end
      if (combine_next == BUF_W'(b)) begin
        next_phase = phase[b];
        next_token = token[b];
      end
      for (int g = 0; g < LANE_GROUPS; g++) begin
        if (combine_buffer_q[g] == BUF_W'(b)) begin
          combine_data[g] = masked[b][g];
        end
      end
      if (dec_buffer_q == BUF_W'(b)) begin
        dec_data = masked[b];
      end
      for (int g = 0; g < LANE_GROUPS; g++) begin
        if (wb_buffer_q == BUF_W'(b) && wb_group_q == GROUP_W'(g)) begin
          wb_data = masked[b][g];
        end
      end
    end
  end

  assign fill.free   = (fill_phase == ST_FILL);
  assign fill.buffer = fill_ptr;
  assign rmw.ready   = (combine_phase == ST_COMBINE);
  assign rmw.token   = combine_token;

  // The combiner may start the next filled CB while the writes of the one at
  // the combine pointer still land.
  assign rmw.next_ready   = (next_phase == ST_COMBINE);
  assign rmw.next_token   = next_token;
  assign rmw.fill_pending = fill.pending;
  assign rmw.fill_token   = fill.token;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < CB_BUFS; b++) begin
        phase[b] <= ST_FILL;
      end
      released     <= '0;
      written_back <= '0;
      fill_ptr     <= '0;
      combine_ptr  <= '0;
      drain.enter  <= 1'b0;
    end else begin
      drain.enter <= 1'b0;

      if (fill.done && fill.free) begin
        phase[fill_ptr] <= ST_COMBINE;
        fill_ptr        <= next_buffer(fill_ptr);
      end

      if (rmw.done && rmw.ready) begin
        phase[combine_ptr]        <= ST_DRAIN;
        released[combine_ptr]     <= 1'b0;
        written_back[combine_ptr] <= 1'b0;
        combine_ptr               <= next_buffer(combine_ptr);
        drain.enter               <= 1'b1;
      end

      if (dec_col.release_valid) begin
        released[dec_col.release_buffer] <= 1'b1;
      end
      if (drain.wb_done) begin
        written_back[drain.wb_buffer] <= 1'b1;
      end

      for (int b = 0; b < CB_BUFS; b++) begin
        if (phase[b] == ST_DRAIN && released[b] && written_back[b]) begin
          phase[b] <= ST_FILL;
        end
      end
    end
  end

  // Tokens
  always_ff @(posedge clk) begin
    if (fill.done && fill.free) begin
      token[fill_ptr]        <= fill.token;
      token[fill_ptr].buffer <= fill_ptr;
    end
    if (rmw.done && rmw.ready) begin
      token[combine_ptr].skip <= combine_token.skip || rmw.skip;
      drain.token             <= combine_token;
      drain.token.skip        <= combine_token.skip || rmw.skip;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank port selection
  // ---------------------------------------------------------------------------

  // Column requests are registered before they reach the banks, because the
  // address fans out to every bank and valid-bit multiplexer of the buffer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_read <= 1'b0;
    end else begin
      dec_read <= dec_col.req;
    end
  end

  always_ff @(posedge clk) begin
    dec_read_buffer <= dec_col.req_buffer;
    dec_read_word   <= WORD_W'(dec_col.req_column - COL_W'(FIRST_COL));
  end

  assign wb_accept = drain.rd_valid && drain.rd_ready;

  // The decoder reads every bank of its buffer at once and is never refused
  assign drain.rd_ready = !(dec_read && (dec_read_buffer == drain.rd_buffer));

  always_comb begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      fill_word[i] = ACC_W'($signed(fill.wr_llr[i]));
    end
  end

  always_comb begin
    for (int b = 0; b < CB_BUFS; b++) begin
      for (int g = 0; g < LANE_GROUPS; g++) begin
        ram_ce[b][g]    = 1'b0;
        ram_we[b][g]    = 1'b0;
        ram_addr[b][g]  = '0;
        ram_wdata[b][g] = rmw.wdata[g];
        unique case (phase[b])
          ST_FILL: begin
            ram_wdata[b][g] = fill_word;
            if (fill.wr_valid && fill_ptr == BUF_W'(b) && fill.wr_group == GROUP_W'(g)) begin
              ram_ce[b][g]   = 1'b1;
              ram_we[b][g]   = 1'b1;
              ram_addr[b][g] = fill.wr_word;
            end
          end
          ST_COMBINE: begin
            if (rmw.wr[g] && rmw.wr_buffer[g] == BUF_W'(b)) begin
              ram_ce[b][g]   = 1'b1;
              ram_we[b][g]   = 1'b1;
              ram_addr[b][g] = rmw.wr_addr[g];
            end else if (rmw.rd[g] && rmw.rd_buffer[g] == BUF_W'(b)) begin
              ram_ce[b][g]   = 1'b1;
              ram_addr[b][g] = rmw.rd_addr[g];
            end
          end
          default: begin
            if (dec_read && dec_read_buffer == BUF_W'(b)) begin
              ram_ce[b][g]   = 1'b1;
              ram_addr[b][g] = dec_read_word;
            end else if (drain.rd_valid && drain.rd_buffer == BUF_W'(b)
                         && drain.rd_group == GROUP_W'(g)) begin
              ram_ce[b][g]   = 1'b1;
              ram_addr[b][g] = drain.rd_word;
            end
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks and valid bits
  // ---------------------------------------------------------------------------

  for (genvar b = 0; b < CB_BUFS; b++) begin : g_buffer
    for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_bank
      alm_ram_1rw #(
          .WIDTH(BankWidth),
          .WORDS(CB_WORDS)
      ) u_bank (
          .clk  (clk),
          .ce   (ram_ce[b][g]),
          .we   (ram_we[b][g]),
          .addr (ram_addr[b][g]),
          .wdata(ram_wdata[b][g]),
          .rdata(ram_rdata[b][g])
      );

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read_valid_q[b][g] <= 1'b0;
        end else if (ram_ce[b][g] && !ram_we[b][g]) begin
          read_valid_q[b][g] <= (ram_addr[b][g] < WORD_W'(CB_WORDS))
                                && word_valid[b][ram_addr[b][g]][g];
        end
      end

      assign masked[b][g] = read_valid_q[b][g] ? ram_rdata[b][g] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= '0;
    end else begin
      if (fill.clear) begin
        word_valid[fill_ptr] <= '0;
      end
      // Only fills and combiner writes set valid bits; the draining reads
      // stay out of this logic
      for (int b = 0; b < CB_BUFS; b++) begin
        for (int g = 0; g < LANE_GROUPS; g++) begin
          for (int w = 0; w < CB_WORDS; w++) begin
            if ((phase[b] == ST_FILL && fill_ptr == BUF_W'(b) && fill.wr_valid
                 && fill.wr_group == GROUP_W'(g) && fill.wr_word == WORD_W'(w))
                || (phase[b] == ST_COMBINE && rmw.wr[g] && rmw.wr_buffer[g] == BUF_W'(b)
                    && rmw.wr_addr[g] == WORD_W'(w))) begin
              word_valid[b][w][g] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  // Combiner: each bank's data comes from the buffer its read named
  always_ff @(posedge clk) begin
    for (int g = 0; g < LANE_GROUPS; g++) begin
      combine_buffer_q[g] <= rmw.rd_buffer[g];
      rmw.rdata[g]        <= combine_data[g];
    end
  end

  // Decoder columns: request register, bank read, saturated output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_req_q   <= 1'b0;
      dec_valid_q <= 1'b0;
    end else begin
      dec_req_q   <= dec_read;
      dec_valid_q <= dec_req_q;
    end
  end

  always_ff @(posedge clk) begin
    dec_buffer_q <= dec_read_buffer;
    for (int g = 0; g < LANE_GROUPS; g++) begin
      for (int i = 0; i < GROUP_LANES; i++) begin
        if (g * GROUP_LANES + i < P) begin
          dec_llr_q[g*GROUP_LANES+i] <= saturate(dec_data[g][i]);
        end
      end
    end
  end

  // Only the three-cycle read is built: a longer COL_READ_LATENCY needs output
  // stages here, and no build asks for one.
  if (COL_READ_LATENCY != 3) begin : g_latency_check
    $error("alm_cb_buffer: COL_READ_LATENCY must be 3");
  end

  assign dec_col.rsp_valid = dec_valid_q;
  assign dec_col.rsp_llr   = dec_llr_q;

  // Write-back lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_req_q        <= 1'b0;
      drain.rsp_valid <= 1'b0;
    end else begin
      wb_req_q        <= wb_accept;
      drain.rsp_valid <= wb_req_q;
    end
  end

  always_ff @(posedge clk) begin
    wb_buffer_q <= drain.rd_buffer;
    wb_group_q  <= drain.rd_group;
    for (int i = 0; i < GROUP_LANES; i++) begin
      drain.rsp_llr[i] <= saturate(wb_data[i]);
    end
  end

endmodule
