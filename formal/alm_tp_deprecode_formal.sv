// =============================================================================
// alm_tp_deprecode_formal.sv : proof harness for deprecoder order and roles
// =============================================================================

// The input side, the symbol buffers and their roles, the output side, the
// locate pipelines and the output FIFO are the shipped RTL. The bank RAMs
// read as zero and the engine is replaced by a free stand-in of its ports,
// because no property depends on the sample values. Every slot holds a size
// index of 0 or 1 (M_sc = 12 or 24), fixed for the run.

// Bank stand-in. No property depends on the stored points, so every read
// returns zero, which also takes the sample values out of the model.
module alm_ram_1r1w #(
    parameter  int WORDS         = 64,
    parameter  int WIDTH         = 32,
    parameter  bit CONTROL_STAGE = 1'b0,
    parameter  int TILE_GROUP    = 4,
    localparam int AddrWidth     = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                 clk,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    WIDTH-1:0] rdata,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    WIDTH-1:0] wdata
);

  assign rdata = '0;

  logic unused_ports;
  assign unused_ports = ^{clk, re, raddr, we, waddr, wdata};

endmodule

module alm_tp_deprecode_formal
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_table_pkg::*;
  import alm_tp_digits_pkg::*;
#(
    // a beat offered and taken in every cycle
    parameter bit EAGER = 1'b0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input sym_beat_t                 in_data,
    input logic                      out_ready,
    // free choices, held for the run
    input logic      [JOB_SLOTS-1:0] slot_tp,
    input logic      [JOB_SLOTS-1:0] slot_large,
    input logic      [          8:0] watch
);

  localparam int OrdinalW = 9;
  localparam int BufferW = TP_BUF_W;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  alm_slot_rd_if #(.T(tp_slot_t)) slot_rd ();
  alm_slot_view_if slot_view ();
  alm_stream_if #(
      .T(sym_beat_t)
  ) sym_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(sym_beat_t)
  ) sym_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_flag_if flag ();

  // Slot table
  logic [JOB_SLOTS-1:0][TP_SIZE_W-1:0] slot_size;

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    assign slot_size[s] = TP_SIZE_W'(slot_large[s]);
  end

  assign slot_rd.fields.tp_en   = slot_tp[slot_rd.slot];
  assign slot_rd.fields.tp_size = slot_size[slot_rd.slot];

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slot_view.param[s]         = '0;
      slot_view.param[s].tp_en   = slot_tp[s];
      slot_view.param[s].tp_size = slot_size[s];
      slot_view.status[s]        = '0;
    end
  end

  assign sym_in.valid  = in_valid;
  assign sym_in.data   = in_data;
  assign sym_out.ready = out_ready;

  alm_tp_deprecode u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot_rd  (slot_rd),
      .slot_view(slot_view),
      .sym_in   (sym_in),
      .sym_out  (sym_out),
      .flag     (flag)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    assume (first == !rst_n);
  end

  // The slot table and the beat followed are picked once
  logic [JOB_SLOTS-1:0] slot_tp_held;
  logic [JOB_SLOTS-1:0] slot_large_held;
  logic [ OrdinalW-1:0] watch_held;

  always_ff @(posedge clk) begin
    slot_tp_held    <= slot_tp;
    slot_large_held <= slot_large;
    watch_held      <= watch;
  end

  always_comb begin
    if (!first) begin
      assume (slot_tp == slot_tp_held);
      assume (slot_large == slot_large_held);
      assume (watch == watch_held);
    end
  end

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------

  logic                     in_take;
  logic                     out_take;
  logic                     in_tp;
  logic      [TP_MSC_W-1:0] in_msc;
  logic      [TP_MSC_W-1:0] in_position;
  logic                     in_symbol_end;
  logic                     job_open;
  job_tag_t                 job_current;
  job_tag_t                 job_expected;
  logic                     held_valid;
  sym_beat_t                held_data;

  assign in_take       = sym_in.valid && sym_in.ready;
  assign out_take      = sym_out.valid && sym_out.ready;
  assign in_tp         = slot_tp[tag_slot(in_data.job)];
  assign in_msc        = TP_SIZE_MSC[slot_size[tag_slot(in_data.job)]];
  assign in_symbol_end = in_position == in_msc - 1'b1;
  assign job_expected  = job_open ? job_current : tag_next(job_current);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid  <= 1'b0;
      job_open    <= 1'b0;
      job_current <= '1;
      in_position <= '0;
    end else begin
      held_valid <= in_valid && !sym_in.ready;
      if (in_take) begin
        job_open    <= !in_data.last;
        job_current <= in_data.job;
        if (in_tp) begin
          in_position <= in_symbol_end ? '0 : in_position + 1'b1;
        end
      end
    end
    held_data <= in_data;
  end

  // Jobs arrive in tag order, one at a time, and a transform-precoded job
  // has one sample a beat and ends with a whole symbol. The beat offered is
  // held until it is taken.
  always_comb begin
    if (rst_n && held_valid) begin
      assume (in_valid && in_data == held_data);
    end
    if (in_valid) begin
      assume (in_data.job == job_expected);
    end
    if (EAGER && rst_n) begin
      assume (in_valid && out_ready);
    end
    if (in_valid && in_tp) begin
      assume (in_data.count == 2'd1);
      assume (!in_data.last || in_symbol_end);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat numbers
  // ---------------------------------------------------------------------------

  // Every RE of a transform-precoded job gives exactly one sample and every
  // other beat passes as it is, so the n-th beat out must stand for the n-th
  // beat in. One beat number is picked freely and that beat is followed.
  logic      [OrdinalW-1:0] in_count;
  logic      [OrdinalW-1:0] out_count;
  logic                     watch_in;
  logic                     watch_symbol_open;
  logic                     watch_symbol_done;
  sym_beat_t                watch_beat;
  logic                     watch_tp;
  logic                     watch_end;
  logic                     watch_pad;
  logic      [ SCALE_W-1:0] watch_scale;
  logic                     watch_last;
  logic                     symbol_pad;
  logic                     watch_now;

  assign watch_now = in_take && (in_count == watch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count          <= '0;
      out_count         <= '0;
      watch_in          <= 1'b0;
      watch_symbol_open <= 1'b0;
      watch_symbol_done <= 1'b0;
      symbol_pad        <= 1'b0;
    end else begin
      if (in_take) begin
        in_count <= in_count + 1'b1;
      end
      if (out_take) begin
        out_count <= out_count + 1'b1;
      end
      if (in_take && in_tp) begin
        symbol_pad <= !in_symbol_end && (symbol_pad || in_data.pad);
      end
      if (watch_now) begin
        watch_in <= 1'b1;
      end
      if (watch_now && in_tp && !in_symbol_end) begin
        watch_symbol_open <= 1'b1;
      end
      if ((watch_now || watch_symbol_open) && in_take && in_tp && in_symbol_end) begin
        watch_symbol_open <= 1'b0;
        watch_symbol_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_now) begin
      watch_beat <= in_data;
      watch_tp   <= in_tp;
      watch_end  <= in_symbol_end;
    end
    if ((watch_now || watch_symbol_open) && in_take && in_tp && in_symbol_end) begin
      watch_pad   <= symbol_pad || in_data.pad;
      watch_scale <= in_data.scale[0];
      watch_last  <= in_data.last;
    end
  end

  // ---------------------------------------------------------------------------
  // Property 1 and 3: every beat once and in order
  // ---------------------------------------------------------------------------

  logic watch_out;

  assign watch_out = out_take && (out_count == watch);

  always_comb begin
    if (rst_n && out_take) begin
      a_out_after_in : assert (out_count < in_count);
    end
    if (rst_n && watch_out) begin
      a_watch_in : assert (watch_in);
      a_watch_job : assert (sym_out.data.job == watch_beat.job);
    end
    if (rst_n && watch_out && !watch_tp) begin
      a_bypass_beat : assert (sym_out.data == watch_beat);
    end
    if (rst_n && watch_out && watch_tp) begin
      a_symbol_whole : assert (watch_symbol_done);
      a_tp_count : assert (sym_out.data.count == 2'd1);
      a_tp_pad : assert (sym_out.data.pad == watch_pad);
      a_tp_scale : assert (sym_out.data.scale[0] == (watch_pad ? '0 : watch_scale));
      a_tp_last : assert (sym_out.data.last == (watch_end && watch_last));
    end
  end

  // ---------------------------------------------------------------------------
  // Property 2: roles
  // ---------------------------------------------------------------------------

  // The buffer that each side works on, as that side sees it: the input's
  // open symbol and its writes on their way, the engine's buffer from start
  // until its last write, the output's symbol and its reads on their way
  tp_buffer_state_t               state         [TP_BUFS];
  logic                           engine_active;
  logic             [BufferW-1:0] engine_buffer;
  logic             [BufferW-1:0] output_buffer;
  logic             [TP_BUFS-1:0] input_holds;
  logic             [TP_BUFS-1:0] engine_holds;
  logic             [TP_BUFS-1:0] output_holds;

  assign state         = u_dut.u_buffers.state;
  assign engine_active = u_dut.engine_busy || (|u_dut.engine_rd_en) || (|u_dut.engine_wr_en);

  always_ff @(posedge clk) begin
    if (u_dut.engine_start) begin
      engine_buffer <= u_dut.u_buffers.transform_ptr;
    end
    if (u_dut.out_claim) begin
      output_buffer <= u_dut.ready_buffer;
    end
  end

  for (genvar b = 0; b < TP_BUFS; b++) begin : g_buffer
    assign input_holds[b] = (!u_dut.u_input.at_start && u_dut.u_input.symbol_buffer == BufferW'(b))
                          || (u_dut.write_valid && u_dut.write_buffer == BufferW'(b));
    assign engine_holds[b] = engine_active && !u_dut.engine_start && engine_buffer == BufferW'(b);
    assign output_holds[b] = (u_dut.u_output.active && output_buffer == BufferW'(b))
                          || (u_dut.read_valid && u_dut.read_buffer == BufferW'(b));

    always_comb begin
      if (rst_n) begin
        a_one_role :
        assert (32'(input_holds[b]) + 32'(engine_holds[b]) + 32'(output_holds[b]) <= 1);
        a_input_role : assert (!input_holds[b] || state[b] == TP_BUF_INPUT);
        a_engine_role : assert (!engine_holds[b] || state[b] == TP_BUF_TRANSFORM);
        a_output_role : assert (!output_holds[b] || state[b] == TP_BUF_OUTPUT);
      end
    end

    // A bank request takes effect a cycle after it was made, by the side
    // that holds the buffer's role
    tp_buffer_state_t state_before;
    logic             running_before;

    always_ff @(posedge clk) begin
      state_before   <= state[b];
      running_before <= rst_n;
    end

    for (genvar k = 0; k < TP_BANKS; k++) begin : g_bank
      logic input_wrote;
      logic engine_wrote;
      logic output_read;
      logic engine_read;
      logic bank_we;
      logic bank_re;

      assign bank_we = u_dut.u_buffers.g_buffer[b].g_bank[k].ram_we;
      assign bank_re = u_dut.u_buffers.g_buffer[b].g_bank[k].ram_re;

      always_ff @(posedge clk) begin
        input_wrote  <= u_dut.write_valid && u_dut.write_buffer == BufferW'(b)
                     && u_dut.write_bank == TP_BANK_W'(k);
        engine_wrote <= engine_holds[b] && u_dut.engine_wr_en[k];
        output_read  <= u_dut.read_valid && u_dut.read_buffer == BufferW'(b)
                     && u_dut.read_bank == TP_BANK_W'(k);
        engine_read <= engine_holds[b] && u_dut.engine_rd_en[k];
      end

      always_comb begin
        if (rst_n && running_before) begin
          a_bank_write :
          assert (bank_we == ((state_before == TP_BUF_INPUT && input_wrote)
                                          || (state_before == TP_BUF_TRANSFORM && engine_wrote)));
          a_bank_read :
          assert (bank_re == ((state_before == TP_BUF_OUTPUT && output_read)
                                          || (state_before == TP_BUF_TRANSFORM && engine_read)));
          a_input_kept : assert (!input_wrote || bank_we);
          a_output_kept : assert (!output_read || bank_re);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------

  // Symbols out, counted at the port from each job's own size
  logic                out_tp;
  logic [TP_MSC_W-1:0] out_msc;
  logic [TP_MSC_W-1:0] out_position;
  logic [         3:0] symbols_out;

  assign out_tp  = slot_tp[tag_slot(sym_out.data.job)];
  assign out_msc = TP_SIZE_MSC[slot_size[tag_slot(sym_out.data.job)]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_position <= '0;
      symbols_out  <= '0;
    end else if (out_take && out_tp) begin
      if (out_position == out_msc - 1'b1) begin
        out_position <= '0;
        symbols_out  <= symbols_out + 1'b1;
      end else begin
        out_position <= out_position + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_three_symbols : cover (symbols_out == 4'd3);
      c_bypass_after : cover (out_take && !out_tp && symbols_out >= 4'd3);
    end
  end

endmodule
