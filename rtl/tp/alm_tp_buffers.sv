// =============================================================================
// alm_tp_buffers.sv : three symbol buffers and their role rotation
// =============================================================================

module alm_tp_buffers
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_digits_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // input role
    output logic                                             claim_ok,
    output logic            [   TP_BUF_W-1:0]                claim_buffer,
    input  logic                                             claim,
    input  logic                                             write_valid,
    input  logic            [   TP_BUF_W-1:0]                write_buffer,
    input  logic            [  TP_BANK_W-1:0]                write_bank,
    input  logic            [  TP_ADDR_W-1:0]                write_addr,
    input  tp_point_t                                        write_data,
    input  logic                                             close,
    input  job_tag_t                                         close_job,
    input  logic            [  TP_SIZE_W-1:0]                close_size,
    input  tp_size_fields_t                                  close_fields,
    input  logic            [    SCALE_W-1:0]                close_scale,
    input  logic            [TP_FACTOR_W-1:0]                close_factor,
    input  logic                                             close_pad,
    input  logic                                             close_last,
    // transform role
    output logic                                             engine_start,
    output logic            [  TP_SIZE_W-1:0]                engine_size,
    input  logic                                             engine_busy,
    input  logic                                             engine_done,
    input  logic                                             engine_done_sat,
    input  logic            [   TP_BANKS-1:0]                engine_rd_en,
    input  logic            [   TP_BANKS-1:0][TP_ADDR_W-1:0] engine_rd_addr,
    output tp_point_t       [   TP_BANKS-1:0]                engine_rd_data,
    input  logic            [   TP_BANKS-1:0]                engine_wr_en,
    input  logic            [   TP_BANKS-1:0][TP_ADDR_W-1:0] engine_wr_addr,
    input  tp_point_t       [   TP_BANKS-1:0]                engine_wr_data,
    // output role
    output logic                                             ready_ok,
    output logic            [   TP_BUF_W-1:0]                ready_buffer,
    output job_tag_t                                         ready_job,
    output tp_size_fields_t                                  ready_fields,
    output logic            [    SCALE_W-1:0]                ready_scale,
    output logic            [TP_FACTOR_W-1:0]                ready_factor,
    output logic                                             ready_pad,
    output logic                                             ready_last,
    output logic                                             ready_sat,
    input  logic                                             out_claim,
    input  logic                                             out_release,
    input  logic            [   TP_BUF_W-1:0]                release_buffer,
    input  logic                                             read_valid,
    input  logic            [   TP_BUF_W-1:0]                read_buffer,
    input  logic            [  TP_BANK_W-1:0]                read_bank,
    input  logic            [  TP_ADDR_W-1:0]                read_addr,
    output tp_point_t                                        read_data,
    output logic                                             all_free
);

  localparam int PointW = $bits(tp_point_t);

  typedef struct packed {
    job_tag_t               job;
    logic [TP_SIZE_W-1:0]   size;
    tp_size_fields_t        fields;
    logic [SCALE_W-1:0]     scale;
    logic [TP_FACTOR_W-1:0] factor;
    logic                   pad;
    logic                   last;
    logic                   sat;
  } record_t;

  typedef tp_point_t [TP_BANKS-1:0] bank_points_t;

  tp_buffer_state_t                 state            [TP_BUFS];
  record_t                          record           [TP_BUFS];
  logic             [ TP_BUF_W-1:0] input_ptr;
  logic             [ TP_BUF_W-1:0] transform_ptr;
  logic             [ TP_BUF_W-1:0] output_ptr;
  tp_buffer_state_t                 input_state;
  tp_buffer_state_t                 transform_state;
  tp_buffer_state_t                 output_state;
  record_t                          transform_record;
  record_t                          output_record;
  logic                             skip_pad;
  logic                             closing;
  logic                             transform_full;
  logic                             transform_pad;
  logic                             pass_done;
  logic                             transform_done;
  logic             [ TP_BUF_W-1:0] engine_buffer_d1;
  logic             [ TP_BUF_W-1:0] engine_buffer_d2;
  logic             [ TP_BUF_W-1:0] read_buffer_d1;
  logic             [ TP_BUF_W-1:0] read_buffer_d2;
  logic             [TP_BANK_W-1:0] read_bank_d1;
  logic             [TP_BANK_W-1:0] read_bank_d2;
  bank_points_t                     bank_rdata       [TP_BUFS];

  function automatic logic [TP_BUF_W-1:0] next_buffer(logic [TP_BUF_W-1:0] buffer);
    return (buffer == TP_BUF_W'(TP_BUFS - 1)) ? '0 : buffer + 1'b1;
  endfunction

  // Selections by a buffer or bank index. Index values past the last buffer
  // or bank never occur and select entry 0, so no read passes an array's end.
  function automatic tp_buffer_state_t state_of(tp_buffer_state_t states[TP_BUFS],
                                                logic [TP_BUF_W-1:0] buffer);
    tp_buffer_state_t picked;
    picked = states[0];
    for (int index = 1; index < TP_BUFS; index++) begin
      if (buffer == TP_BUF_W'(index)) picked = states[index];
    end
    return picked;
  endfunction

  function automatic record_t record_of(record_t records[TP_BUFS], logic [TP_BUF_W-1:0] buffer);
    record_t picked;
    picked = records[0];
    for (int index = 1; index < TP_BUFS; index++) begin
      if (buffer == TP_BUF_W'(index)) picked = records[index];
    end
    return picked;
  endfunction

  function automatic bank_points_t points_of(bank_points_t points[TP_BUFS],
                                             logic [TP_BUF_W-1:0] buffer);
    bank_points_t picked;
    picked = points[0];
    for (int index = 1; index < TP_BUFS; index++) begin
      if (buffer == TP_BUF_W'(index)) picked = points[index];
    end
    return picked;
  endfunction

  function automatic tp_point_t point_of(bank_points_t points, logic [TP_BANK_W-1:0] bank);
    tp_point_t picked;
    picked = points[0];
    for (int index = 1; index < TP_BANKS; index++) begin
      if (bank == TP_BANK_W'(index)) picked = points[index];
    end
    return picked;
  endfunction

  // ===========================================================================
  // Roles
  // ===========================================================================

  // Every buffer passes FREE, INPUT, FULL, TRANSFORM, READY and OUTPUT in
  // turn, and each role takes the buffers in symbol order. A padded symbol
  // goes from FULL to READY without the engine.
  assign input_state = state_of(state, input_ptr);
  assign transform_state = state_of(state, transform_ptr);
  assign output_state = state_of(state, output_ptr);
  assign transform_record = record_of(record, transform_ptr);
  assign output_record = record_of(record, output_ptr);

  assign claim_ok = (input_state == TP_BUF_FREE);
  assign claim_buffer = input_ptr;

  // The engine may start in the cycle the last write is issued, because its
  // first read comes at least a cycle after start and so reaches the bank
  // after that write
  assign closing = close && (write_buffer == transform_ptr);
  assign transform_full = closing || (transform_state == TP_BUF_FULL);
  assign transform_pad = closing ? close_pad : transform_record.pad;
  assign skip_pad = transform_full && transform_pad;
  assign engine_start = transform_full && !transform_pad && !engine_busy;
  assign engine_size = closing ? close_size : transform_record.size;
  assign transform_done = (transform_state == TP_BUF_TRANSFORM) && engine_done;

  // Only the size and the pad mark of a symbol matter to the engine
  logic unused_transform_record;
  assign unused_transform_record = ^{transform_record.job, transform_record.fields, transform_record.scale,
                                     transform_record.factor, transform_record.last,
                                     transform_record.sat};

  // The output side may take a symbol in the cycle its transform is done
  assign pass_done = transform_done && (transform_ptr == output_ptr);
  assign ready_ok = (output_state == TP_BUF_READY) || pass_done;
  assign ready_buffer = output_ptr;
  assign ready_job = output_record.job;
  assign ready_fields = output_record.fields;
  assign ready_scale = output_record.scale;
  assign ready_factor = output_record.factor;
  assign ready_pad = output_record.pad;
  assign ready_last = output_record.last;
  assign ready_sat = pass_done ? engine_done_sat : output_record.sat;

  // The output side reads the size as fields, and only the engine its index
  logic unused_output_size;
  assign unused_output_size = ^output_record.size;

  // A buffer's later role is written last, so a buffer that closes and
  // starts, or finishes and is taken, in one cycle ends in the later role
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_ptr     <= '0;
      transform_ptr <= '0;
      output_ptr    <= '0;
      for (int buffer = 0; buffer < TP_BUFS; buffer++) begin
        state[buffer] <= TP_BUF_FREE;
      end
    end else begin
      if (claim) begin
        state[input_ptr] <= TP_BUF_INPUT;
        input_ptr        <= next_buffer(input_ptr);
      end
      if (close) begin
        state[write_buffer] <= TP_BUF_FULL;
      end
      if (engine_start) begin
        state[transform_ptr] <= TP_BUF_TRANSFORM;
      end
      if (skip_pad || transform_done) begin
        state[transform_ptr] <= TP_BUF_READY;
        transform_ptr        <= next_buffer(transform_ptr);
      end
      if (out_claim) begin
        state[output_ptr] <= TP_BUF_OUTPUT;
        output_ptr        <= next_buffer(output_ptr);
      end
      if (out_release) begin
        state[release_buffer] <= TP_BUF_FREE;
      end
    end
  end

  always_comb begin
    all_free = 1'b1;
    for (int buffer = 0; buffer < TP_BUFS; buffer++) begin
      if (state[buffer] != TP_BUF_FREE) begin
        all_free = 1'b0;
      end
    end
  end

  // Symbol records
  always_ff @(posedge clk) begin
    if (close) begin
      record[write_buffer] <= '{
          job: close_job,
          size: close_size,
          fields: close_fields,
          scale: close_scale,
          factor: close_factor,
          pad: close_pad,
          last: close_last,
          sat: 1'b0
      };
    end
    if (transform_done) begin
      record[transform_ptr].sat <= engine_done_sat;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Requests are registered on their way in and read data on its way out, so
  // the engine sees its data TP_RD_LATENCY cycles after the request and the
  // writes it issued one cycle before a read have reached the bank.
  for (genvar buffer = 0; buffer < TP_BUFS; buffer++) begin : g_buffer
    logic is_input;
    logic is_transform;

    assign is_input     = (state[buffer] == TP_BUF_INPUT) && (write_buffer == TP_BUF_W'(buffer));
    assign is_transform = (state[buffer] == TP_BUF_TRANSFORM);

    for (genvar bank = 0; bank < TP_BANKS; bank++) begin : g_bank
      logic                      ram_re;
      logic      [TP_ADDR_W-1:0] ram_raddr;
      logic                      ram_we;
      logic      [TP_ADDR_W-1:0] ram_waddr;
      tp_point_t                 ram_wdata;
      logic                      output_read;
      logic                      input_write;

      assign output_read = read_valid && (read_buffer == TP_BUF_W'(buffer))
                        && (read_bank == TP_BANK_W'(bank));
      assign input_write = is_input && write_valid && (write_bank == TP_BANK_W'(bank));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ram_re <= 1'b0;
          ram_we <= 1'b0;
        end else begin
          ram_re <= (is_transform && engine_rd_en[bank]) || output_read;
          ram_we <= (is_transform && engine_wr_en[bank]) || input_write;
        end
      end

      always_ff @(posedge clk) begin
        ram_raddr <= is_transform ? engine_rd_addr[bank] : read_addr;
        ram_waddr <= is_transform ? engine_wr_addr[bank] : write_addr;
        ram_wdata <= is_transform ? engine_wr_data[bank] : write_data;
      end

      alm_ram_1r1w #(
          .WORDS(TP_BANK_WORDS),
          .WIDTH(PointW)
      ) u_ram (
          .clk  (clk),
          .re   (ram_re),
          .raddr(ram_raddr),
          .rdata(bank_rdata[buffer][bank]),
          .we   (ram_we),
          .waddr(ram_waddr),
          .wdata(ram_wdata)
      );
    end
  end

  // Read data, selected by the buffer and bank of the request
  always_ff @(posedge clk) begin
    engine_buffer_d1 <= transform_ptr;
    engine_buffer_d2 <= engine_buffer_d1;
    read_buffer_d1   <= read_buffer;
    read_buffer_d2   <= read_buffer_d1;
    read_bank_d1     <= read_bank;
    read_bank_d2     <= read_bank_d1;
  end

  always_ff @(posedge clk) begin
    engine_rd_data <= points_of(bank_rdata, engine_buffer_d2);
    read_data      <= point_of(points_of(bank_rdata, read_buffer_d2), read_bank_d2);
  end

endmodule
