// =============================================================================
// alm_out_record.sv : per-CB status bytes of one completion record
// =============================================================================

module alm_out_record
  import alm_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // CB status of the job being collected
    input  logic                      status_valid,
    input  logic                      crc_ok,
    input  logic                      skipped,
    input  logic [        ITER_W-1:0] iterations,
    input  logic                      last_cb,
    input  logic                      tb_crc_ok_in,
    input  logic                      clear,
    // summary
    output logic [      CB_CNT_W-1:0] cb_count,
    output logic [RECORD_COUNT_W-1:0] pass_count,
    output logic [RECORD_COUNT_W-1:0] skip_count,
    output logic                      tb_crc_ok,
    // line r holds the bytes of CBs 32r to 32r+31
    input  logic [ RECORD_LINE_W-1:0] line_index,
    output logic [    AXI_DATA_W-1:0] line_data
);

  localparam int LineBytes = AXI_DATA_W / 8;
  localparam int Lines = RECORD_LINES;
  localparam int ByteW = $clog2(LineBytes);

  logic [7:0] cb_bytes[Lines][LineBytes];
  logic [7:0] cb_byte;

  // ===========================================================================
  // Collection
  // ===========================================================================

  assign cb_byte = {crc_ok, skipped, 1'b0, iterations};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cb_count   <= '0;
      pass_count <= '0;
      skip_count <= '0;
      tb_crc_ok  <= 1'b0;
    end else if (clear) begin
      cb_count   <= '0;
      pass_count <= '0;
      skip_count <= '0;
      tb_crc_ok  <= 1'b0;
    end else if (status_valid) begin
      cb_count   <= cb_count + 1'b1;
      pass_count <= pass_count + RECORD_COUNT_W'(crc_ok);
      skip_count <= skip_count + RECORD_COUNT_W'(skipped);
      tb_crc_ok  <= last_cb && tb_crc_ok_in;
    end
  end

  always_ff @(posedge clk) begin
    if (status_valid && !clear) begin
      cb_bytes[cb_count[CB_W-1:ByteW]][cb_count[ByteW-1:0]] <= cb_byte;
    end
  end

  // ===========================================================================
  // Line read
  // ===========================================================================

  // The line is picked by comparison because the index can name more lines
  // than CB_MAX needs. Bytes past the job's last CB hold older jobs' data and
  // read as zero.
  always_comb begin
    line_data = '0;
    for (int line = 0; line < Lines; line++) begin
      if (line_index == RECORD_LINE_W'(line)) begin
        for (int index = 0; index < LineBytes; index++) begin
          if ((CB_CNT_W'(line * LineBytes + index)) < cb_count) begin
            line_data[8*index+:8] = cb_bytes[line][index];
          end
        end
      end
    end
  end

endmodule
