// =============================================================================
// alm_layer_demap.sv : input framing, layer order and packet length
// =============================================================================

module alm_layer_demap
  import alm_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                     [AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic                     [AXIS_USER_W-1:0] s_axis_tuser,
    input  logic                                       s_axis_tlast,
    input  logic                                       s_axis_tvalid,
    output logic                                       s_axis_tready,
           alm_slot_if.reader                          slots,
           alm_slot_rd_if.reader                       slot_rd,
           alm_slot_view_if.monitor                    slot_view,
           alm_flag_if.source                          flag,
           alm_packet_done_if.source                   packet_done,
           alm_stream_if.source                        sym_out
);

  typedef enum logic [2:0] {
    S_WAIT,
    S_PASS,
    S_PAD,
    S_HOLD,
    S_FLUSH,
    S_DROP
  } state_t;

  localparam int OutDepth = 2;
  localparam int OutCountW = $clog2(OutDepth + 1);

  state_t                    state;
  job_tag_t                  job;
  logic      [    NRE_W-1:0] last_re;
  logic      [    NRE_W-1:0] re_count;
  logic      [          1:0] layers_minus_1;
  logic                      two_beats;
  logic                      second_beat;
  logic      [   SLOT_W-1:0] job_slot;
  logic                      job_rejected;
  logic      [    NRE_W-1:0] job_n_re;
  logic      [          1:0] job_layers_minus_1;
  logic                      in_take;
  logic                      out_ready;
  logic                      out_push;
  logic                      at_last_re;
  logic                      re_end;
  logic                      at_last_beat;
  logic                      count_beat;
  logic                      one_symbol;
  logic                      layer_two_only;
  sym_beat_t                 beat;
  logic                      flag_short;
  logic                      flag_long;
  logic                      hold_last;
  sym_beat_t                 re_beat;
  sym_beat_t                 held_beat;
  job_tag_t                  flag_job;
  logic                      job_done;
  logic      [OutCountW-1:0] out_count;

  // ---------------------------------------------------------------------------
  // Job parameters
  // ---------------------------------------------------------------------------

  assign job_slot           = tag_slot(job);
  assign slot_rd.slot       = job_slot;
  assign job_rejected       = slot_rd.fields.param_err || slot_rd.fields.no_record;
  assign job_n_re           = slot_rd.fields.n_re;
  assign job_layers_minus_1 = slot_rd.fields.layers_minus_1;

  // ---------------------------------------------------------------------------
  // Position in the packet
  // ---------------------------------------------------------------------------

  // With three or four layers an RE is two beats, layers 0 and 1 then 2 and 3
  assign two_beats          = layers_minus_1[1];
  assign re_end             = !two_beats || second_beat;
  assign at_last_re         = (re_count == last_re);
  assign at_last_beat       = at_last_re && re_end;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  always_comb begin
    s_axis_tready = 1'b0;
    unique case (state)
      S_PASS:         s_axis_tready = out_ready;
      S_HOLD, S_DROP: s_axis_tready = 1'b1;
      default:        s_axis_tready = 1'b0;
    endcase
  end

  assign in_take = s_axis_tvalid && s_axis_tready;
  assign hold_last = (state == S_PASS) && in_take && at_last_beat && !s_axis_tlast;
  assign out_push   = ((state == S_PASS) && in_take && !hold_last)
                   || (((state == S_PAD) || (state == S_FLUSH)) && out_ready);
  assign count_beat = ((state == S_PASS) && in_take) || ((state == S_PAD) && out_ready);
  assign job_done   = ((state == S_PASS) && in_take && at_last_beat && s_axis_tlast)
                   || ((state == S_PAD) && out_ready && at_last_beat)
                   || ((state == S_FLUSH) && out_ready)
                   || ((state == S_DROP) && in_take && s_axis_tlast);

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------

  // The last beat of a long packet is held until TLAST, so the job cannot
  // retire before INPUT_LONG is raised and the rest of its packet is dropped.
  // A TLAST before the last beat pads from the next beat on, which with two
  // beats per RE may be the second half of the RE that TLAST ended.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= S_WAIT;
      job        <= '0;
      flag_short <= 1'b0;
      flag_long  <= 1'b0;
    end else begin
      flag_short <= 1'b0;
      flag_long  <= 1'b0;
      unique case (state)
        S_WAIT: begin
          if (tag_live(job, slots.ready, slots.lap)) begin
            state <= job_rejected ? S_DROP : S_PASS;
          end
        end
        S_PASS: begin
          if (in_take) begin
            if (at_last_beat && s_axis_tlast) begin
              job   <= tag_next(job);
              state <= S_WAIT;
            end else if (at_last_beat) begin
              state     <= S_HOLD;
              flag_long <= 1'b1;
            end else if (s_axis_tlast) begin
              state      <= S_PAD;
              flag_short <= 1'b1;
            end
          end
        end
        S_PAD: begin
          if (out_ready && at_last_beat) begin
            job   <= tag_next(job);
            state <= S_WAIT;
          end
        end
        S_HOLD: begin
          if (in_take && s_axis_tlast) begin
            state <= S_FLUSH;
          end
        end
        S_FLUSH: begin
          if (out_ready) begin
            job   <= tag_next(job);
            state <= S_WAIT;
          end
        end
        S_DROP: begin
          if (in_take && s_axis_tlast) begin
            job   <= tag_next(job);
            state <= S_WAIT;
          end
        end
        default: state <= S_WAIT;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    flag_job <= job;
  end

  // RE and beat counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_count    <= '0;
      second_beat <= 1'b0;
    end else if (state == S_WAIT) begin
      re_count    <= '0;
      second_beat <= 1'b0;
    end else if (count_beat) begin
      re_count    <= re_end ? re_count + 1'b1 : re_count;
      second_beat <= two_beats && !second_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_WAIT) begin
      last_re        <= job_n_re - 1'b1;
      layers_minus_1 <= job_layers_minus_1;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol beat
  // ---------------------------------------------------------------------------

  // One symbol from one layer and from the second beat of three layers. On
  // one layer scale[1] carries TUSER 15:8, the gain of a transform-precoded
  // symbol, and units that demap a one-symbol beat never read it.
  assign layer_two_only = (layers_minus_1 == 2'd2) && second_beat;
  assign one_symbol     = (layers_minus_1 == 2'd0) || layer_two_only;

  always_comb begin
    re_beat.job         = job;
    re_beat.count       = one_symbol ? 2'd1 : 2'd2;
    re_beat.last        = at_last_beat;
    re_beat.sample_i[0] = s_axis_tdata[15:0];
    re_beat.sample_q[0] = s_axis_tdata[31:16];
    re_beat.scale[0]    = s_axis_tuser[7:0];
    re_beat.sample_i[1] = one_symbol ? '0 : s_axis_tdata[47:32];
    re_beat.sample_q[1] = one_symbol ? '0 : s_axis_tdata[63:48];
    re_beat.scale[1]    = layer_two_only ? '0 : s_axis_tuser[15:8];
    re_beat.pad         = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (hold_last) begin
      held_beat <= re_beat;
    end
  end

  // Padding beats carry zero samples and zero scale, and are marked
  always_comb begin
    unique case (state)
      S_PAD: begin
        beat          = re_beat;
        beat.sample_i = '0;
        beat.sample_q = '0;
        beat.scale    = '0;
        beat.pad      = 1'b1;
      end
      S_FLUSH: beat = held_beat;
      default: beat = re_beat;
    endcase
  end

  alm_fifo #(
      .WIDTH       ($bits(sym_beat_t)),
      .DEPTH       (OutDepth),
      .FALL_THROUGH(1'b0)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_ready),
      .in_data  (beat),
      .out_valid(sym_out.valid),
      .out_ready(sym_out.ready),
      .out_data (sym_out.data),
      .count    (out_count)
  );

  // Occupancy is not needed, the handshake carries everything
  // verilator lint_off UNUSEDSIGNAL
  logic unused_out_count;
  assign unused_out_count = ^out_count;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Flags
  // ---------------------------------------------------------------------------

  always_comb begin
    flag.flags                = '0;
    flag.flags[FLAG_IN_SHORT] = flag_short;
    flag.flags[FLAG_IN_LONG]  = flag_long;
  end

  assign flag.valid = flag_short || flag_long;
  assign flag.job   = flag_job;

  // ---------------------------------------------------------------------------
  // Packet end
  // ---------------------------------------------------------------------------

  // The slot table holds a job's slot until this report, so a rejected job
  // that retires early is still live when its packet comes up. The report is
  // registered to keep the stream inputs off the table's free logic.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_done.valid <= 1'b0;
    end else begin
      packet_done.valid <= job_done;
    end
  end

  always_ff @(posedge clk) begin
    packet_done.job <= job;
  end

endmodule
