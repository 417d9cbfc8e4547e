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

  logic opened;
  logic skid_valid_in;
  logic skid_ready;

  // Ready is held low until the first edge after reset, so that no transfer
  // is taken in reset and ready has no path from rst_n.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened <= 1'b0;
    end else begin
      opened <= 1'b1;
    end
  end

  assign skid_valid_in = in_valid && opened;
  assign in_ready      = skid_ready && opened;

  alm_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_valid_in),
      .in_ready (skid_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

endmodule
