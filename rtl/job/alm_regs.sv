// =============================================================================
// alm_regs.sv : AXI4-Lite register file
// =============================================================================

module alm_regs
  import alm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // AXI4-Lite slave
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    // ring control
    output logic                   enable,
    output logic                   resume,
    output logic                   skip,
    output logic [ AXI_ADDR_W-1:7] ring_base,
    output logic [           15:0] ring_size,
    output logic [           15:0] ring_tail,
    output logic [           15:0] ring_head,
    input  logic                   head_load,
    input  logic [           15:0] head_value,
    input  logic                   head_locked,
    // job settings sampled at fetch
    output logic [     CLIP_W-1:0] llr_clip,
    output logic [   OFFSET_W-1:0] ms_offset,
    // abort command
    output logic                   abort_valid,
    output logic [           15:0] abort_index,
    output logic                   abort_all,
    // status and events
    input  logic                   reading,
    input  logic                   halted,
    input  logic [      SEQ_W-1:0] in_use,
    input  logic                   desc_error,
    input  logic                   retire_valid,
    input  logic                   retire_record_err,
    output logic                   irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h00C;
  localparam logic [11:0] AddrIrqEnable = 12'h010;
  localparam logic [11:0] AddrBaseLo = 12'h014;
  localparam logic [11:0] AddrBaseHi = 12'h018;
  localparam logic [11:0] AddrRingSize = 12'h01C;
  localparam logic [11:0] AddrRingTail = 12'h020;
  localparam logic [11:0] AddrRingHead = 12'h024;
  localparam logic [11:0] AddrCompleted = 12'h028;
  localparam logic [11:0] AddrAbort = 12'h02C;
  localparam logic [11:0] AddrLlrClip = 12'h030;
  localparam logic [11:0] AddrMsOffset = 12'h034;
  localparam logic [11:0] AddrConfig = 12'h038;

  localparam logic [31:0] IdValue = 32'h414C_4D02;
  localparam logic [31:0] ConfigValue = {4'd0, 4'(DEC_CORES), 8'(HARQ_CTX), 4'(JOB_SLOTS), 2'd0, 10'(P)};

  localparam int IrqDone = 0;
  localparam int IrqDescErr = 1;
  localparam int IrqRecordErr = 2;

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------

  // Address and data are taken independently and held until both are present.
  logic                   aw_held;
  logic [AXIL_ADDR_W-1:0] aw_addr_held;
  logic                   w_held;
  logic [AXIL_DATA_W-1:0] w_data_held;
  logic [            3:0] w_strb_held;
  logic                   write_fire;
  logic [AXIL_ADDR_W-1:0] write_addr;
  logic [AXIL_DATA_W-1:0] write_data;
  logic                   write_full;
  logic                   port_open;

  // The port opens one cycle after reset from a register, so that no path
  // runs from rst_n to a ready output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_open <= 1'b0;
    end else begin
      port_open <= 1'b1;
    end
  end

  assign s_axil_awready = port_open && !aw_held && !s_axil_bvalid;
  assign s_axil_wready  = port_open && !w_held && !s_axil_bvalid;
  assign s_axil_bresp   = RESP_OKAY;

  always_comb begin
    logic have_aw;
    logic have_w;
    have_aw    = aw_held || (s_axil_awvalid && s_axil_awready);
    have_w     = w_held || (s_axil_wvalid && s_axil_wready);
    write_fire = have_aw && have_w;
    write_addr = aw_held ? aw_addr_held : s_axil_awaddr;
    write_data = w_held ? w_data_held : s_axil_wdata;
    write_full = &(w_held ? w_strb_held : s_axil_wstrb);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held       <= 1'b0;
      w_held        <= 1'b0;
      s_axil_bvalid <= 1'b0;
    end else begin
      if (write_fire) begin
        aw_held       <= 1'b0;
        w_held        <= 1'b0;
        s_axil_bvalid <= 1'b1;
      end else begin
        if (s_axil_awvalid && s_axil_awready) begin
          aw_held <= 1'b1;
        end
        if (s_axil_wvalid && s_axil_wready) begin
          w_held <= 1'b1;
        end
        if (s_axil_bvalid && s_axil_bready) begin
          s_axil_bvalid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_held <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_held <= s_axil_wdata;
      w_strb_held <= s_axil_wstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // Status and retirement
  // ---------------------------------------------------------------------------

  logic       busy;
  logic [3:0] jobs;
  logic       job_retired;
  logic       record_error;

  assign jobs = 4'(in_use);
  assign busy = (in_use != '0) || reading;

  // Retirement is taken a cycle late, so the count and the interrupt status
  // are off the output DMA's response path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_retired  <= 1'b0;
      record_error <= 1'b0;
    end else begin
      job_retired  <= retire_valid;
      record_error <= retire_valid && retire_record_err;
    end
  end

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------

  logic        write_reg;
  logic [11:0] write_word;
  logic        status_desc_err;
  logic        status_record_err;
  logic [ 2:0] irq_status;
  logic [ 2:0] irq_enable;
  logic [31:0] completed_count;
  logic [ 7:0] ring_base_hi;
  logic [31:7] ring_base_lo;

  assign write_reg  = write_fire && write_full;
  assign write_word = {write_addr[11:2], 2'b00};
  assign ring_base  = {ring_base_hi, ring_base_lo};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable            <= 1'b0;
      resume            <= 1'b0;
      skip              <= 1'b0;
      ring_base_lo      <= '0;
      ring_base_hi      <= '0;
      ring_size         <= '0;
      ring_tail         <= '0;
      ring_head         <= '0;
      llr_clip          <= CLIP_W'(127);
      ms_offset         <= OFFSET_W'(1);
      irq_enable        <= '0;
      abort_valid       <= 1'b0;
      abort_index       <= '0;
      abort_all         <= 1'b0;
      status_desc_err   <= 1'b0;
      status_record_err <= 1'b0;
      irq_status        <= '0;
      completed_count   <= '0;
    end else begin
      resume      <= 1'b0;
      skip        <= 1'b0;
      abort_valid <= 1'b0;

      // Software writes
      if (write_reg) begin
        unique case (write_word)
          AddrCtrl: begin
            enable <= write_data[0];
            resume <= write_data[1] && !write_data[2];
            skip   <= write_data[2];
          end
          AddrIrqEnable: irq_enable <= write_data[2:0];
          AddrBaseLo: if (!enable) ring_base_lo <= write_data[31:7];
          AddrBaseHi: if (!enable) ring_base_hi <= write_data[7:0];
          AddrRingSize: if (!enable) ring_size <= write_data[15:0];
          AddrRingTail: ring_tail <= write_data[15:0];
          AddrRingHead: if (!enable && !head_locked) ring_head <= write_data[15:0];
          AddrAbort: begin
            abort_valid <= 1'b1;
            abort_index <= write_data[15:0];
            abort_all   <= write_data[31];
          end
          AddrLlrClip: llr_clip <= write_data[CLIP_W-1:0];
          AddrMsOffset: ms_offset <= write_data[OFFSET_W-1:0];
          default: ;
        endcase
      end

      // Ring head advance by the fetch
      if (head_load) begin
        ring_head <= head_value;
      end

      // Sticky status, set wins over clear
      if (write_reg && write_word == AddrStatus) begin
        if (write_data[2]) status_desc_err <= 1'b0;
        if (write_data[3]) status_record_err <= 1'b0;
      end
      if (desc_error) status_desc_err <= 1'b1;
      if (record_error) status_record_err <= 1'b1;

      if (write_reg && write_word == AddrIrqStatus) begin
        irq_status <= irq_status & ~write_data[2:0];
      end
      if (job_retired) irq_status[IrqDone] <= 1'b1;
      if (desc_error) irq_status[IrqDescErr] <= 1'b1;
      if (record_error) irq_status[IrqRecordErr] <= 1'b1;

      if (job_retired) begin
        completed_count <= completed_count + 1'b1;
      end
    end
  end

  assign irq = |(irq_status & irq_enable);

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  logic [31:0] read_value;

  always_comb begin
    unique case ({
      s_axil_araddr[11:2], 2'b00
    })
      AddrId: read_value = IdValue;
      AddrCtrl: read_value = {31'd0, enable};
      AddrStatus:
      read_value = {20'd0, jobs, 4'd0, status_record_err, status_desc_err, halted, busy};
      AddrIrqStatus: read_value = {29'd0, irq_status};
      AddrIrqEnable: read_value = {29'd0, irq_enable};
      AddrBaseLo: read_value = {ring_base_lo, 7'd0};
      AddrBaseHi: read_value = {24'd0, ring_base_hi};
      AddrRingSize: read_value = {16'd0, ring_size};
      AddrRingTail: read_value = {16'd0, ring_tail};
      AddrRingHead: read_value = {16'd0, ring_head};
      AddrCompleted: read_value = completed_count;
      AddrLlrClip: read_value = {{(32 - CLIP_W) {1'b0}}, llr_clip};
      AddrMsOffset: read_value = {{(32 - OFFSET_W) {1'b0}}, ms_offset};
      AddrConfig: read_value = ConfigValue;
      default: read_value = '0;
    endcase
  end

  assign s_axil_arready = port_open && !s_axil_rvalid;
  assign s_axil_rresp   = RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      s_axil_rvalid <= 1'b1;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      s_axil_rdata <= read_value;
    end
  end

  // Protection bits and byte offsets carry no meaning here
  logic unused_bits;
  assign unused_bits = ^{s_axil_awprot, s_axil_arprot, s_axil_araddr[1:0], write_addr[1:0]};

endmodule
