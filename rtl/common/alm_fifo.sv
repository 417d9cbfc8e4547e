// =============================================================================
// alm_fifo.sv : synchronous FIFO with valid/ready ports
// =============================================================================

// With FALL_THROUGH set, a word offered to an empty FIFO appears at the output
// in the same cycle. in_ready never depends on out_ready, so no combinational
// path runs from the read side back to the write side.
module alm_fifo #(
    parameter  int WIDTH        = 8,
    parameter  int DEPTH        = 4,
    parameter  bit FALL_THROUGH = 1'b0,
    localparam int CountWidth   = $clog2(DEPTH + 1),
    localparam int PtrWidth     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [CountWidth-1:0] count
);

  logic [WIDTH-1:0] storage[DEPTH];
  logic [PtrWidth-1:0] write_ptr;
  logic [PtrWidth-1:0] read_ptr;
  logic bypass;
  logic push;
  logic pop;

  // Handshakes
  assign in_ready = (count != CountWidth'(DEPTH));

  if (FALL_THROUGH) begin : g_fall_through
    assign bypass = (count == '0);
  end else begin : g_registered
    assign bypass = 1'b0;
  end

  assign out_valid = bypass ? in_valid : (count != '0);
  assign out_data  = bypass ? in_data : storage[read_ptr];

  // A bypassed word that leaves at once is never stored
  assign push      = in_valid && in_ready && !(bypass && out_ready);
  assign pop       = out_valid && out_ready && !bypass;

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PtrWidth'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == PtrWidth'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= in_data;
    end
  end

endmodule
