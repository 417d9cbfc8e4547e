// =============================================================================
// alm_tp_input.sv : deprecoder input side, symbol writes and bypass
// =============================================================================

module alm_tp_input
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_digits_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
           alm_slot_rd_if.reader                   slot_rd,
           alm_stream_if.sink                      sym_in,
    input  logic                                   tp_idle,
    output logic                                   bypass_valid,
    output sym_beat_t                              bypass_data,
    input  logic                                   bypass_ready,
    input  logic                                   claim_ok,
    input  logic                 [   TP_BUF_W-1:0] claim_buffer,
    output logic                                   claim,
    output logic                                   write_valid,
    output logic                 [   TP_BUF_W-1:0] write_buffer,
    output logic                 [  TP_BANK_W-1:0] write_bank,
    output logic                 [  TP_ADDR_W-1:0] write_addr,
    output tp_point_t                              write_data,
    output logic                                   close,
    output job_tag_t                               close_job,
    output logic                 [  TP_SIZE_W-1:0] close_size,
    output tp_size_fields_t                        close_fields,
    output logic                 [    SCALE_W-1:0] close_scale,
    output logic                 [TP_FACTOR_W-1:0] close_factor,
    output logic                                   close_pad,
    output logic                                   close_last
);

  // F = rnd(C * G, 6)
  localparam int FactorShift = 6;
  localparam int GainProductW = TP_C_W + TP_GAIN_W;
  localparam logic [GainProductW-1:0] FactorHalf = GainProductW'(1) << (FactorShift - 1);

  typedef struct packed {
    logic [TP_BUF_W-1:0] buffer;
    logic                close;
    tp_point_t           point;
  } write_t;

  sym_beat_t                       beat;
  logic                            beat_tp;
  logic                            at_start;
  logic                            take;
  logic                            symbol_end;
  logic            [TP_SIZE_W-1:0] size;
  logic            [   TP_P_W-1:0] size_p;
  logic            [   TP_Q_W-1:0] size_q;
  logic            [   TP_S_W-1:0] size_s;
  logic            [ TP_MSC_W-1:0] symbol_last_re;
  logic            [TP_SIZE_W-1:0] symbol_size;
  logic            [   TP_P_W-1:0] symbol_p;
  logic            [  TP_N2_W-1:0] symbol_n2;
  logic            [  TP_N3_W-1:0] symbol_n3;
  logic            [ TP_BUF_W-1:0] symbol_buffer;
  logic                            symbol_pad;
  logic            [ TP_MSC_W-1:0] re_count;
  tp_dim1_t                        position_1;
  tp_base3_t                       position_2;
  tp_base5_t                       position_3;
  write_t                          entry;
  write_t                          located;
  logic            [TP_GAIN_W-1:0] close_gain;
  logic            [   TP_C_W-1:0] close_c;
  tp_size_fields_t                 size_fields;

  // ---------------------------------------------------------------------------
  // Job of the offered beat
  // ---------------------------------------------------------------------------

  assign beat         = sym_in.data;
  assign slot_rd.slot = tag_slot(beat.job);
  assign beat_tp      = slot_rd.fields.tp_en;

  // A symbol's size comes from the slot at its first RE and is held after
  assign at_start     = (re_count == '0);
  assign size         = at_start ? slot_rd.fields.tp_size : symbol_size;
  assign size_fields  = tp_size_fields(size);
  assign size_p       = size_fields.p;
  assign size_q       = size_fields.q;
  assign size_s       = size_fields.s;

  // Every symbol has at least 12 REs, so its first RE is never its last
  assign symbol_end   = !at_start && (re_count == symbol_last_re);

  // The input steps by one in every dimension

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  // A bypass beat waits for every transform-precoded sample ahead of it to
  // leave, and a symbol's first RE waits for a free buffer
  always_comb begin
    if (!rst_n) begin
      sym_in.ready = 1'b0;
    end else if (beat_tp) begin
      sym_in.ready = !at_start || claim_ok;
    end else begin
      sym_in.ready = tp_idle && bypass_ready;
    end
  end

  assign bypass_valid = rst_n && sym_in.valid && !beat_tp && tp_idle;
  assign bypass_data  = beat;

  assign take         = sym_in.valid && sym_in.ready && beat_tp;
  assign claim        = take && at_start;

  // ---------------------------------------------------------------------------
  // Position of RE n: (n mod N1, n mod N2, n mod N3)
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_count   <= '0;
      position_1 <= '0;
      position_2 <= '0;
      position_3 <= '0;
    end else if (take) begin
      if (symbol_end) begin
        re_count   <= '0;
        position_1 <= '0;
        position_2 <= '0;
        position_3 <= '0;
      end else begin
        re_count   <= re_count + 1'b1;
        position_1 <= tp_dim1_step(position_1, TP_DIM1_W'(1), size_p);
        position_2 <= tp_base3_step(position_2, tp_base3_of(1), size_q);
        position_3 <= tp_base5_step(position_3, tp_base5_of(1), size_s);
      end
    end
  end

  // Symbol fields
  always_ff @(posedge clk) begin
    if (claim) begin
      symbol_size    <= slot_rd.fields.tp_size;
      symbol_last_re <= size_fields.msc - 1'b1;
      symbol_p       <= size_p;
      symbol_n2      <= tp_n2_of(size_q);
      symbol_n3      <= tp_n3_of(size_s);
      symbol_buffer  <= claim_buffer;
    end
    if (take) begin
      symbol_pad <= (!at_start && symbol_pad) || beat.pad;
    end
  end

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------

  assign entry.buffer   = at_start ? claim_buffer : symbol_buffer;
  assign entry.close    = symbol_end;
  assign entry.point.re = TP_W'(signed'(beat.sample_i[0]));
  assign entry.point.im = TP_W'(signed'(beat.sample_q[0]));

  // The first RE of a symbol sits at position zero, which is bank 0 and
  // address 0 at any size, so the locate pipeline takes the size held for
  // the symbol, even where it still holds the last symbol's size for that RE
  alm_tp_locate #(
      .T(write_t)
  ) u_locate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_data  (entry),
      .in_p     (symbol_p),
      .in_n2    (symbol_n2),
      .in_n3    (symbol_n3),
      .in_b1    (position_1),
      .in_b2    (position_2),
      .in_b3    (position_3),
      .out_valid(write_valid),
      .out_data (located),
      .out_bank (write_bank),
      .out_addr (write_addr)
  );

  assign write_buffer = located.buffer;
  assign write_data   = located.point;
  assign close        = write_valid && located.close;

  // ---------------------------------------------------------------------------
  // Symbol record, taken at the last RE
  // ---------------------------------------------------------------------------

  // The scale and gain of a symbol are those of its last RE. The factor is
  // ready before the close, which trails the last RE by three cycles.
  always_ff @(posedge clk) begin
    if (take && symbol_end) begin
      close_job    <= beat.job;
      close_size   <= size;
      close_fields <= size_fields;
      close_scale  <= beat.scale[0];
      close_gain   <= beat.scale[1];
      close_c      <= size_fields.c;
      close_pad    <= (!at_start && symbol_pad) || beat.pad;
      close_last   <= beat.last;
    end
    close_factor <= TP_FACTOR_W'((close_c * close_gain + FactorHalf) >> FactorShift);
  end

endmodule
