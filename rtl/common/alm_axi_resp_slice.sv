// =============================================================================
// alm_axi_resp_slice.sv : registered slice for an AXI response channel
// =============================================================================

module alm_axi_resp_slice #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic             in_fire;

  assign in_fire = in_valid && in_ready;

  // Ready is a register of its own, not the inverse of skid_valid, so that it
  // is low in reset without a path from rst_n to the port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
      in_ready   <= 1'b0;
    end else begin
      if (!out_valid || out_ready) begin
        out_valid  <= in_fire || skid_valid;
        skid_valid <= 1'b0;
        in_ready   <= 1'b1;
      end else if (in_fire) begin
        skid_valid <= 1'b1;
        in_ready   <= 1'b0;
      end
    end
  end

  // Data: the skid word always leaves before a new input word
  always_ff @(posedge clk) begin
    if (!out_valid || out_ready) begin
      if (skid_valid) begin
        out_data <= skid_data;
      end else if (in_fire) begin
        out_data <= in_data;
      end
    end else if (in_fire) begin
      skid_data <= in_data;
    end
  end

endmodule
