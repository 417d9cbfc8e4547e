// =============================================================================
// alm_tp_buffers.sv : three symbol buffers and their role rotation
// =============================================================================

module alm_tp_buffers
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_digits_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    // input role
    output logic                                       claim_ok,
    output logic      [   TP_BUF_W-1:0]                claim_buffer,
    input  logic                                       claim,
    input  logic                                       write_valid,
    input  logic      [   TP_BUF_W-1:0]                write_buffer,
    input  logic      [  TP_BANK_W-1:0]                write_bank,
    input  logic      [  TP_ADDR_W-1:0]                write_addr,
    input  tp_point_t                                  write_data,
    input  logic                                       close,
    input  job_tag_t                                   close_job,
    input  logic      [  TP_SIZE_W-1:0]                close_size,
    input  logic      [    SCALE_W-1:0]                close_scale,
    input  logic      [TP_FACTOR_W-1:0]                close_factor,
    input  logic                                       close_pad,
    input  logic                                       close_last,
    // transform role
    output logic                                       engine_start,
    output logic      [  TP_SIZE_W-1:0]                engine_size,
    input  logic                                       engine_busy,
    input  logic                                       engine_done,
    input  logic                                       engine_done_sat,
    input  logic      [   TP_BANKS-1:0]                engine_rd_en,
    input  logic      [   TP_BANKS-1:0][TP_ADDR_W-1:0] engine_rd_addr,
    output tp_point_t [   TP_BANKS-1:0]                engine_rd_data,
    input  logic      [   TP_BANKS-1:0]                engine_wr_en,
    input  logic      [   TP_BANKS-1:0][TP_ADDR_W-1:0] engine_wr_addr,
    input  tp_point_t [   TP_BANKS-1:0]                engine_wr_data,
    // output role
    output logic                                       ready_ok,
    output logic      [   TP_BUF_W-1:0]                ready_buffer,
    output job_tag_t                                   ready_job,
    output logic      [  TP_SIZE_W-1:0]                ready_size,
    output logic      [    SCALE_W-1:0]                ready_scale,
    output logic      [TP_FACTOR_W-1:0]                ready_factor,
    output logic                                       ready_pad,
    output logic                                       ready_last,
    output logic                                       ready_sat,
    input  logic                                       out_claim,
    input  logic                                       out_release,
    input  logic      [   TP_BUF_W-1:0]                release_buffer,
    input  logic                                       read_valid,
    input  logic      [   TP_BUF_W-1:0]                read_buffer,
    input  logic      [  TP_BANK_W-1:0]                read_bank,
    input  logic      [  TP_ADDR_W-1:0]                read_addr,
    output tp_point_t                                  read_data,
    output logic                                       all_free
);

  localparam int PointW = $bits(tp_point_t);

  tp_buffer_state_t                   state            [TP_BUFS];
  logic             [   TP_BUF_W-1:0] input_ptr;
  logic             [   TP_BUF_W-1:0] transform_ptr;
  logic             [   TP_BUF_W-1:0] output_ptr;
  logic                               skip_pad;
  job_tag_t                           meta_job         [TP_BUFS];
  logic             [  TP_SIZE_W-1:0] meta_size        [TP_BUFS];
  logic             [    SCALE_W-1:0] meta_scale       [TP_BUFS];
  logic             [TP_FACTOR_W-1:0] meta_factor      [TP_BUFS];
  logic                               meta_pad         [TP_BUFS];
  logic                               meta_last        [TP_BUFS];
  logic                               meta_sat         [TP_BUFS];
  logic             [   TP_BUF_W-1:0] engine_buffer_d1;
  logic             [   TP_BUF_W-1:0] engine_buffer_d2;
  logic             [   TP_BUF_W-1:0] read_buffer_d1;
  logic             [   TP_BUF_W-1:0] read_buffer_d2;
  logic             [  TP_BANK_W-1:0] read_bank_d1;
  logic             [  TP_BANK_W-1:0] read_bank_d2;
  tp_point_t        [   TP_BANKS-1:0] bank_rdata       [TP_BUFS];

  function automatic logic [TP_BUF_W-1:0] next_buffer(logic [TP_BUF_W-1:0] buffer);
    return (buffer == TP_BUF_W'(TP_BUFS - 1)) ? '0 : buffer + 1'b1;
  endfunction

  // ===========================================================================
  // Roles
  // ===========================================================================

  // Every buffer passes FREE, INPUT, FULL, TRANSFORM, READY and OUTPUT in
  // turn, and each role takes the buffers in symbol order. A padded symbol
  // goes from FULL to READY without the engine.
  assign claim_ok = (state[input_ptr] == TP_BUF_FREE);
  assign claim_buffer = input_ptr;

  assign skip_pad = (state[transform_ptr] == TP_BUF_FULL) && meta_pad[transform_ptr];
  assign engine_start = (state[transform_ptr] == TP_BUF_FULL) && !meta_pad[transform_ptr]
                     && !engine_busy;
  assign engine_size = meta_size[transform_ptr];

  assign ready_ok = (state[output_ptr] == TP_BUF_READY);
  assign ready_buffer = output_ptr;
  assign ready_job = meta_job[output_ptr];
  assign ready_size = meta_size[output_ptr];
  assign ready_scale = meta_scale[output_ptr];
  assign ready_factor = meta_factor[output_ptr];
  assign ready_pad = meta_pad[output_ptr];
  assign ready_last = meta_last[output_ptr];
  assign ready_sat = meta_sat[output_ptr];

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
      if (skip_pad || ((state[transform_ptr] == TP_BUF_TRANSFORM) && engine_done)) begin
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
      meta_job[write_buffer]    <= close_job;
      meta_size[write_buffer]   <= close_size;
      meta_scale[write_buffer]  <= close_scale;
      meta_factor[write_buffer] <= close_factor;
      meta_pad[write_buffer]    <= close_pad;
      meta_last[write_buffer]   <= close_last;
      meta_sat[write_buffer]    <= 1'b0;
    end
    if ((state[transform_ptr] == TP_BUF_TRANSFORM) && engine_done) begin
      meta_sat[transform_ptr] <= engine_done_sat;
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
    engine_rd_data <= bank_rdata[engine_buffer_d2];
    read_data      <= bank_rdata[read_buffer_d2][read_bank_d2];
  end

endmodule
