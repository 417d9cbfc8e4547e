// =============================================================================
// alm_ldpc_seq.sv : LDPC sequencer, schedule, hazards and readout
// =============================================================================

module alm_ldpc_seq
  import alm_pkg::*;
  import alm_ldpc_pkg::*;
#(
    parameter int DEC_COL_LATENCY = 2
) (
    input logic clk,
    input logic rst_n,

    alm_slot_if.reader    slots,
    alm_slot_rd_if.reader slot_rd,
    alm_stream_if.sink dec_token,

    // CB buffer columns
    output logic             col_req,
    output logic [BUF_W-1:0] col_req_buffer,
    output logic [COL_W-1:0] col_req_column,
    input  logic             col_rsp_valid,
    output logic             release_valid,
    output logic [BUF_W-1:0] release_buffer,

    // datapath
    output logic     [    ZC_W-1:0] zc,
    output logic     [OFFSET_W-1:0] ms_offset,
    output logic                    read_valid,
    output read_op_t                read_op,
    output logic                    copy_valid,
    output copy_op_t                copy_op,
    input  logic                    write_valid,
    input  logic     [   COL_W-1:0] write_column,
    input  logic                    layer_done,
    input  logic                    layer_parity_ok,
    input  logic                    layer_sign_changed,
    input  logic                    readout_valid,
    input  logic     [       P-1:0] readout_bits,

    // readout
    output logic        ro_col_valid,
    input  logic        ro_col_ready,
    output dec_column_t ro_col,
    input  logic        ro_crc_valid,
    input  logic        ro_crc_pass,
    output logic        ro_done_valid,
    input  logic        ro_done_ready,
    output dec_done_t   ro_done
);

  localparam int COLUMNS = POST_WORDS;
  localparam int READOUT_DEPTH = 4;
  localparam int CREDIT_W = $clog2(READOUT_DEPTH + 1);
  localparam int PRODUCT_W = K_W + 1;
  localparam int COUNT_W = ITER_W + 1;
  localparam int FLIGHT_W = 3;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_COPY,
    ST_DECODE,
    ST_CHECK,
    ST_DRAIN,
    ST_READOUT,
    ST_CRC,
    ST_DONE
  } state_t;

  state_t state;

  // The pool answers a column request a fixed time later. Responses are
  // counted, so only a latency of at least one cycle is needed.
  if (DEC_COL_LATENCY < 1) begin : g_latency_check
    $error("alm_ldpc_seq: DEC_COL_LATENCY must be at least 1");
  end

  // ---------------------------------------------------------------------------
  // Token and job parameters
  // ---------------------------------------------------------------------------

  cb_token_t              token;
  logic      [SLOT_W-1:0] token_slot;
  logic                   token_take;
  logic                   token_skip;
  logic                   bg2;
  logic      [       2:0] i_ls;
  logic      [   K_W-1:0] k_prime;
  logic      [ COL_W-1:0] hw_new;
  logic      [ ROW_W-1:0] rows;
  logic      [ITER_W-1:0] iter_max;
  logic                   et_en;
  logic      [ COL_W-1:0] sys_cols;
  logic      [ COL_W-1:0] last_col;

  assign dec_token.ready = (state == ST_IDLE);
  assign token_take      = dec_token.valid && dec_token.ready;
  assign token_slot      = dec_token.data.job[SLOT_W-1:0];
  assign token_skip      = dec_token.data.skip || slots.abort[token_slot];
  assign slot_rd.slot    = token_slot;
  assign last_col        = sys_cols - 1'b1 + COL_W'(rows);

  always_ff @(posedge clk) begin
    if (token_take) begin
      token     <= dec_token.data;
      bg2       <= slot_rd.fields.bg2;
      zc        <= slot_rd.fields.zc;
      i_ls      <= slot_rd.fields.i_ls;
      k_prime   <= slot_rd.fields.k_prime;
      hw_new    <= slot_rd.fields.hw_new;
      rows      <= slot_rd.fields.rows;
      iter_max  <= slot_rd.fields.iter_max;
      et_en     <= slot_rd.fields.et_en;
      ms_offset <= slot_rd.fields.ms_offset;
      sys_cols  <= slot_rd.fields.bg2 ? COL_W'(SYS_COLS_BG2) : COL_W'(SYS_COLS_BG1);
    end
  end

  // ---------------------------------------------------------------------------
  // Copy-in
  // ---------------------------------------------------------------------------

  logic             copy_start;
  logic             req_active;
  logic [COL_W-1:0] req_column;
  logic [COL_W-1:0] rsp_column;
  logic             rsp_done;
  logic             zero_active;
  logic [COL_W-1:0] zero_column;
  logic             zero_write;
  logic [COL_W-1:0] zero_next;
  logic             copy_done;

  assign copy_start = token_take && !token_skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_active  <= 1'b0;
      zero_active <= 1'b0;
    end else if (copy_start) begin
      req_active  <= 1'b1;
      zero_active <= 1'b1;
    end else begin
      if (req_active && req_column == hw_new) begin
        req_active <= 1'b0;
      end
      if (zero_write && zero_next > last_col) begin
        zero_active <= 1'b0;
      end
    end
  end

  // Zero writes cover columns 0, 1 and hw_new + 1 to the last scheduled column
  always_ff @(posedge clk) begin
    if (copy_start) begin
      req_column  <= COL_W'(FIRST_COL);
      rsp_column  <= COL_W'(FIRST_COL);
      zero_column <= '0;
    end else begin
      if (req_active) begin
        req_column <= req_column + 1'b1;
      end
      if (col_rsp_valid && state == ST_COPY) begin
        rsp_column <= rsp_column + 1'b1;
      end
      if (zero_write) begin
        zero_column <= zero_next;
      end
    end
  end

  assign zero_next = (zero_column == COL_W'(FIRST_COL - 1)) ? hw_new + 1'b1 : zero_column + 1'b1;
  assign rsp_done = (rsp_column > hw_new);
  assign zero_write = (state == ST_COPY) && zero_active && !col_rsp_valid && (zero_column <= last_col);
  assign copy_done = (state == ST_COPY) && rsp_done && !zero_active;

  assign col_req = req_active;
  assign col_req_buffer = token.buffer;
  assign col_req_column = req_column;

  // First filler lane of a column: K' - column * zc, clamped to 0 .. zc
  function automatic logic [ZC_CMP_W-1:0] fill_from(logic [COL_W-1:0] column);
    logic signed [PRODUCT_W:0] remaining;
    if (column >= sys_cols) begin
      return ZC_CMP_W'(zc);
    end
    remaining = $signed({2'b00, k_prime}) - $signed({1'b0, PRODUCT_W'(column) * PRODUCT_W'(zc)});
    if (remaining <= 0) begin
      return '0;
    end else if (remaining >= $signed((PRODUCT_W + 1)'(zc))) begin
      return ZC_CMP_W'(zc);
    end
    return ZC_CMP_W'(remaining);
  endfunction

  assign copy_valid = (state == ST_COPY) && (col_rsp_valid || zero_write);

  always_comb begin
    copy_op.zero      = !col_rsp_valid;
    copy_op.column    = col_rsp_valid ? rsp_column : zero_column;
    copy_op.fill_from = col_rsp_valid ? fill_from(rsp_column) : fill_from(zero_column);
  end

  // ---------------------------------------------------------------------------
  // Edge fetch
  // ---------------------------------------------------------------------------

  logic              fetch_start;
  logic              head_valid;
  logic              head_take;
  logic [ COL_W-1:0] head_column;
  logic [ ROW_W-1:0] head_row;
  logic [ POS_W-1:0] head_position;
  logic              head_first;
  logic              head_last;
  logic [ ROT_W-1:0] head_shift;
  logic [ITER_W-1:0] head_iteration;

  assign fetch_start = copy_done;

  alm_ldpc_fetch u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (fetch_start),
      .bg2           (bg2),
      .zc            (zc),
      .i_ls          (i_ls),
      .rows          (rows),
      .iter_max      (iter_max),
      .head_valid    (head_valid),
      .head_take     (head_take),
      .head_column   (head_column),
      .head_row      (head_row),
      .head_position (head_position),
      .head_first    (head_first),
      .head_last     (head_last),
      .head_shift    (head_shift),
      .head_iteration(head_iteration)
  );

  // ---------------------------------------------------------------------------
  // Hazards
  // ---------------------------------------------------------------------------

  logic [            COLUMNS-1:0] pending;
  logic [              ROT_W-1:0] rotation                [COLUMNS];
  logic [CHECK_WRITE_LATENCY-1:0] check_write_pipe;
  logic [              POS_W-1:0] write_slot;
  logic                           bank;
  logic                           head_pending;
  logic                           issue;
  logic                           issue_last_of_iteration;
  logic [            COUNT_W-1:0] issued_iterations;
  logic [           FLIGHT_W-1:0] layers_in_flight;
  logic                           drained;

  // Column reads guarded against indices past the last column
  function automatic logic column_pending(logic [COLUMNS-1:0] bits, logic [COL_W-1:0] column);
    return (column < COL_W'(COLUMNS)) ? bits[column] : 1'b0;
  endfunction

  function automatic logic [ROT_W-1:0] column_rotation(logic [ROT_W-1:0] table_in[COLUMNS],
                                                       logic [COL_W-1:0] column);
    return (column < COL_W'(COLUMNS)) ? table_in[column] : '0;
  endfunction

  // A layer's first read also reads its check message, which must not meet a
  // message write on the single port. Its last read must leave the previous
  // layer's write phase room to finish, because write phases never overlap.
  assign head_pending = column_pending(pending, head_column);

  assign issue = (state == ST_DECODE) && head_valid
               && (COUNT_W'(head_iteration) == issued_iterations)
               && !head_pending
               && !(head_first && check_write_pipe[CHECK_WRITE_LATENCY-1])
               && !(head_last && write_slot != '0);

  assign head_take = issue;
  assign issue_last_of_iteration = issue && head_last && (head_row == rows - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending          <= '0;
      check_write_pipe <= '0;
      write_slot       <= '0;
    end else begin
      check_write_pipe <= {check_write_pipe[CHECK_WRITE_LATENCY-2:0], issue && head_last};
      if (issue && head_last) begin
        write_slot <= head_position;
      end else if (write_slot != '0) begin
        write_slot <= write_slot - 1'b1;
      end
      if (copy_start) begin
        pending <= '0;
      end else begin
        if (write_valid) begin
          pending[write_column] <= 1'b0;
        end
        if (issue) begin
          pending[head_column] <= 1'b1;
        end
      end
    end
  end

  // Every column is stored in the check order of the layer that wrote it last
  always_ff @(posedge clk) begin
    if (copy_start) begin
      for (int c = 0; c < COLUMNS; c++) begin
        rotation[c] <= '0;
      end
    end else if (issue) begin
      rotation[head_column] <= head_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || copy_start) begin
      bank <= 1'b0;
    end else if (issue && head_first) begin
      bank <= !bank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || token_take) begin
      issued_iterations <= '0;
      layers_in_flight  <= '0;
    end else begin
      if (issue_last_of_iteration) begin
        issued_iterations <= issued_iterations + 1'b1;
      end
      if ((issue && head_last) && !layer_done) begin
        layers_in_flight <= layers_in_flight + 1'b1;
      end else if (!(issue && head_last) && layer_done) begin
        layers_in_flight <= layers_in_flight - 1'b1;
      end
    end
  end

  assign drained = (layers_in_flight == '0);

  // ---------------------------------------------------------------------------
  // Early termination flags of the iteration in flight
  // ---------------------------------------------------------------------------

  logic iteration_clean;

  always_ff @(posedge clk) begin
    if (!rst_n || (issue && head_first && head_row == '0)) begin
      iteration_clean <= 1'b1;
    end else if (layer_done) begin
      iteration_clean <= iteration_clean && layer_parity_ok && !layer_sign_changed;
    end
  end

  // ---------------------------------------------------------------------------
  // Readout
  // ---------------------------------------------------------------------------

  logic [   COL_W-1:0] ro_issue_column;
  logic [   COL_W-1:0] ro_recv_column;
  logic                ro_issue;
  logic [CREDIT_W-1:0] ro_in_flight;
  logic [CREDIT_W-1:0] ro_fifo_count;
  logic                ro_fifo_in_ready;
  logic                ro_all_sent;
  logic                crc_seen;
  logic                crc_pass;
  logic                final_readout;
  logic [   ROT_W-1:0] ro_rotation;

  typedef struct packed {
    logic [4:0]   column;
    logic         last;
    logic [P-1:0] bits;
  } ro_entry_t;

  ro_entry_t ro_fifo_in;
  ro_entry_t ro_fifo_out;

  assign ro_issue = (state == ST_READOUT) && (ro_issue_column < sys_cols)
                  && (ro_in_flight + ro_fifo_count < CREDIT_W'(READOUT_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ro_in_flight <= '0;
    end else if (ro_issue && !readout_valid) begin
      ro_in_flight <= ro_in_flight + 1'b1;
    end else if (!ro_issue && readout_valid) begin
      ro_in_flight <= ro_in_flight - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state != ST_READOUT) begin
      ro_issue_column <= '0;
      ro_recv_column  <= '0;
    end else begin
      if (ro_issue) begin
        ro_issue_column <= ro_issue_column + 1'b1;
      end
      if (readout_valid) begin
        ro_recv_column <= ro_recv_column + 1'b1;
      end
    end
  end

  assign ro_rotation = column_rotation(rotation, ro_issue_column);

  assign ro_fifo_in.column = ro_recv_column[4:0];
  assign ro_fifo_in.last = (ro_recv_column == sys_cols - 1'b1);
  assign ro_fifo_in.bits = readout_bits;

  alm_fifo #(
      .WIDTH       ($bits(ro_entry_t)),
      .DEPTH       (READOUT_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_readout_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (readout_valid),
      .in_ready (ro_fifo_in_ready),
      .in_data  (ro_fifo_in),
      .out_valid(ro_col_valid),
      .out_ready(ro_col_ready),
      .out_data (ro_fifo_out),
      .count    (ro_fifo_count)
  );

  assign ro_col.job    = token.job;
  assign ro_col.cb     = token.cb;
  assign ro_col.column = ro_fifo_out.column;
  assign ro_col.bits   = ro_fifo_out.bits;
  assign ro_col.last   = ro_fifo_out.last;

  assign ro_all_sent   = (ro_recv_column == sys_cols) && (ro_fifo_count == '0);

  // The CRC result is held through the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_seen <= 1'b0;
      crc_pass <= 1'b0;
    end else if (state == ST_READOUT || state == ST_CRC) begin
      if (ro_crc_valid) begin
        crc_seen <= 1'b1;
        crc_pass <= ro_crc_pass;
      end
    end else if (state != ST_DONE) begin
      crc_seen <= 1'b0;
      crc_pass <= 1'b0;
    end
  end


  // ---------------------------------------------------------------------------
  // Reads to the datapath
  // ---------------------------------------------------------------------------

  logic [ROT_W-1:0] edge_rotation;
  logic [  ROT_W:0] rotation_difference;

  assign rotation_difference = {1'b0, head_shift} - {1'b0, column_rotation(rotation, head_column)};
  assign edge_rotation       = rotation_difference[ROT_W] ? rotation_difference[ROT_W-1:0] + zc
                                                          : rotation_difference[ROT_W-1:0];

  assign read_valid = issue || ro_issue;

  // Readout and decoding never overlap, so the state picks the source
  always_comb begin
    read_op                 = '0;
    read_op.readout         = (state == ST_READOUT);
    read_op.position        = head_position;
    read_op.row             = head_row;
    read_op.first           = head_first;
    read_op.last            = head_last;
    read_op.first_iteration = (head_iteration == '0);
    read_op.bank            = head_first ? !bank : bank;
    if (state == ST_READOUT) begin
      read_op.column = ro_issue_column;
      read_op.rotate = (ro_rotation == '0) ? '0 : zc - ro_rotation;
    end else begin
      read_op.column = head_column;
      read_op.rotate = edge_rotation;
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  logic release_pulse;
  logic done_skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      release_pulse <= 1'b0;
      done_skip     <= 1'b0;
      final_readout <= 1'b0;
    end else begin
      release_pulse <= (token_take && token_skip) || copy_done;
      unique case (state)
        ST_IDLE: begin
          if (token_take) begin
            done_skip     <= token_skip;
            final_readout <= 1'b0;
            state         <= token_skip ? ST_DONE : ST_COPY;
          end
        end
        ST_COPY: begin
          if (copy_done) begin
            state <= ST_DECODE;
          end
        end
        ST_DECODE: begin
          if (issue_last_of_iteration) begin
            if (issued_iterations + 1'b1 == COUNT_W'(iter_max)) begin
              final_readout <= 1'b1;
              state         <= ST_DRAIN;
            end else if (et_en) begin
              state <= ST_CHECK;
            end
          end
        end
        ST_CHECK: begin
          if (drained) begin
            state <= iteration_clean ? ST_READOUT : ST_DECODE;
          end
        end
        ST_DRAIN: begin
          if (drained) begin
            state <= ST_READOUT;
          end
        end
        ST_READOUT: begin
          if (ro_all_sent) begin
            state <= ST_CRC;
          end
        end
        ST_CRC: begin
          if (crc_seen) begin
            state <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (ro_done_ready) begin
            state <= (done_skip || final_readout || crc_pass) ? ST_IDLE : ST_DECODE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign release_valid      = release_pulse;
  assign release_buffer     = token.buffer;

  assign ro_done_valid      = (state == ST_DONE);
  assign ro_done.job        = token.job;
  assign ro_done.cb         = token.cb;
  assign ro_done.skip       = done_skip;
  assign ro_done.commit     = !done_skip && (final_readout || crc_pass);
  assign ro_done.iterations = done_skip ? '0 : ITER_W'(issued_iterations);
  assign ro_done.last_cb    = token.last_cb;

  logic unused_signals;
  assign unused_signals = ^{ro_fifo_in_ready, token.skip};

endmodule
