// =============================================================================
// alm_tp_engine.sv : in-place inverse transform over the five banks
// =============================================================================

module alm_tp_engine
  import alm_pkg::*;
  import alm_tp_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    input  logic      [TP_SIZE_W-1:0]                start_size,
    output logic                                     busy,
    output logic                                     done,
    output logic                                     done_sat,
    output logic      [ TP_BANKS-1:0]                rd_en,
    output logic      [ TP_BANKS-1:0][TP_ADDR_W-1:0] rd_addr,
    input  tp_point_t [ TP_BANKS-1:0]                rd_data,
    output logic      [ TP_BANKS-1:0]                wr_en,
    output logic      [ TP_BANKS-1:0][TP_ADDR_W-1:0] wr_addr,
    output tp_point_t [ TP_BANKS-1:0]                wr_data
);

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  // Issue register, read port, bank read latency, lane register, butterfly and
  // write port, so a butterfly's writes leave WriteDelay cycles after its reads
  localparam int BankW = $clog2(TP_BANKS);
  localparam int StageW = $clog2(TP_STAGES);
  localparam int ReadDelay = TP_RD_LATENCY;
  localparam int WriteDelay = TP_RD_LATENCY + TP_BFLY_LATENCY + 2;
  localparam int SlotDepth = WriteDelay - 1;

  typedef struct packed {
    logic                               last;
    logic [BankW-1:0]                   bank;
    logic [TP_BANKS-1:0]                en;
    logic [TP_BANKS-1:0][TP_ADDR_W-1:0] addr;
  } slot_t;

  logic                                        issue_valid;
  logic      [   TP_ADDR_W-1:0]                issue_addr;
  logic      [       BankW-1:0]                issue_bank;
  logic      [    TP_EXP_W-1:0]                issue_step;
  logic                                        issue_last;
  logic      [      StageW-1:0]                stage;
  tp_radix_t                                   stage_radix;
  tp_dim_t                                     stage_dim;
  logic      [             1:0]                stage_shift;
  logic      [TP_RADIX_MAX-1:0][TP_ADDR_W-1:0] stage_offset;

  logic      [    TP_BANKS-1:0]                read_en;
  logic      [    TP_BANKS-1:0][TP_ADDR_W-1:0] read_addr;
  logic      [       BankW-1:0]                read_bank;
  logic      [    TP_EXP_W-1:0]                read_step;
  logic                                        read_last;

  logic      [   SlotDepth-1:0]                slot_valid;
  slot_t     [   SlotDepth-1:0]                slot;
  logic      [   ReadDelay-1:0][ TP_EXP_W-1:0] slot_step;

  tp_point_t [TP_RADIX_MAX-1:0]                lane_point;
  logic                                        bfly_in_valid;
  tp_point_t [TP_RADIX_MAX-1:0]                bfly_in_point;
  logic      [    TP_EXP_W-1:0]                bfly_in_step;
  logic                                        bfly_out_valid;
  tp_point_t [TP_RADIX_MAX-1:0]                bfly_out_point;
  logic                                        bfly_out_sat;
  logic                                        out_valid;
  slot_t                                       out_slot;
  tp_point_t [    TP_BANKS-1:0]                bank_point;
  logic                                        sat_seen;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  alm_tp_sequencer #(
      .DRAIN_CYCLES(WriteDelay)
  ) u_sequencer (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .start_size  (start_size),
      .finished    (done),
      .busy        (busy),
      .issue_valid (issue_valid),
      .issue_addr  (issue_addr),
      .issue_bank  (issue_bank),
      .issue_step  (issue_step),
      .issue_last  (issue_last),
      .stage       (stage),
      .stage_radix (stage_radix),
      .stage_dim   (stage_dim),
      .stage_shift (stage_shift),
      .stage_offset(stage_offset)
  );

  // ===========================================================================
  // Reads
  // ===========================================================================

  alm_tp_address u_read_address (
      .valid    (issue_valid),
      .base_addr(issue_addr),
      .base_bank(issue_bank),
      .radix    (stage_radix),
      .offset   (stage_offset),
      .bank_en  (read_en),
      .bank_addr(read_addr)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_en <= '0;
    end else begin
      rd_en <= read_en;
    end
    rd_addr   <= read_addr;
    read_bank <= issue_bank;
    read_step <= issue_step;
    read_last <= issue_last;
  end

  // A write goes to the addresses of its own reads, which the slots carry
  // because the next stage's offsets are loaded before the last write leaves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= {slot_valid[SlotDepth-2:0], |rd_en};
    end
    slot <= {
      slot[SlotDepth-2:0], slot_t'{last: read_last, bank: read_bank, en: rd_en, addr: rd_addr}
    };
    slot_step <= {slot_step[ReadDelay-2:0], read_step};
  end

  // Read data back in lanes: lane m from bank (bank + m) mod 5
  always_comb begin
    for (int m = 0; m < TP_RADIX_MAX; m++) begin
      logic [BankW:0] bank;
      bank = {1'b0, slot[ReadDelay-1].bank} + (BankW + 1)'(m);
      if (bank >= (BankW + 1)'(TP_BANKS)) begin
        bank = bank - (BankW + 1)'(TP_BANKS);
      end
      lane_point[m] = rd_data[0];
      for (int k = 1; k < TP_BANKS; k++) begin
        if (bank == (BankW + 1)'(k)) lane_point[m] = rd_data[k];
      end
    end
  end

  // ===========================================================================
  // Butterfly
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bfly_in_valid <= 1'b0;
    end else begin
      bfly_in_valid <= slot_valid[ReadDelay-1];
    end
    bfly_in_point <= lane_point;
    bfly_in_step  <= slot_step[ReadDelay-1];
  end

  alm_tp_butterfly u_butterfly (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bfly_in_valid),
      .in_radix (stage_radix),
      .in_dim   (stage_dim),
      .in_shift (stage_shift),
      .in_step  (bfly_in_step),
      .in_point (bfly_in_point),
      .out_valid(bfly_out_valid),
      .out_point(bfly_out_point),
      .out_sat  (bfly_out_sat)
  );

  // ===========================================================================
  // Writes
  // ===========================================================================

  assign out_valid = slot_valid[SlotDepth-1];
  assign out_slot  = slot[SlotDepth-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en    <= '0;
      done     <= 1'b0;
      done_sat <= 1'b0;
      sat_seen <= 1'b0;
    end else begin
      wr_en    <= out_valid ? out_slot.en : '0;
      done     <= out_valid && out_slot.last;
      done_sat <= out_valid && out_slot.last && (sat_seen || (bfly_out_valid && bfly_out_sat));
      if (start && !busy) begin
        sat_seen <= 1'b0;
      end else if (bfly_out_valid && bfly_out_sat) begin
        sat_seen <= 1'b1;
      end
    end
    wr_addr <= out_slot.addr;
  end

  // Lane of bank k is (k - bank) mod 5
  always_comb begin
    for (int k = 0; k < TP_BANKS; k++) begin
      logic [BankW-1:0] lane;
      lane = (BankW'(k) >= out_slot.bank) ? BankW'(k) - out_slot.bank
                                          : BankW'(k) + BankW'(TP_BANKS) - out_slot.bank;
      bank_point[k] = bfly_out_point[0];
      for (int m = 1; m < TP_RADIX_MAX; m++) begin
        if (lane == BankW'(m)) bank_point[k] = bfly_out_point[m];
      end
    end
  end

  always_ff @(posedge clk) begin
    wr_data <= bank_point;
  end

endmodule
