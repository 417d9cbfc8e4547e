// =============================================================================
// alm_stream_if.sv : valid/ready stream of one payload type
// =============================================================================

interface alm_stream_if #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n
);

  logic valid;
  logic ready;
  T     data;

  modport source(output valid, output data, input ready);
  modport sink(input valid, input data, output ready);
  modport monitor(input valid, input data, input ready);

endinterface
