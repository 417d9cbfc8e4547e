// =============================================================================
// alm_tp_engine_stub.sv : engine stand-in that leaves the points in place
// =============================================================================

// The stand-in answers start with done after a fixed delay and touches no
// bank, so the deprecoder's output is its input in the order of the index
// maps. done_sat is raised for every symbol of a size given by SAT_SIZE.
module alm_tp_engine
  import alm_pkg::*;
  import alm_tp_pkg::*;
#(
    parameter int DELAY    = 40,
    parameter int SAT_SIZE = 63
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           start,
    input  logic      [TP_SIZE_W-1:0]                      start_size,
    output logic                                           busy,
    output logic                                           done,
    output logic                                           done_sat,
    output logic      [ TP_BANKS-1:0]                      rd_en,
    output logic      [ TP_BANKS-1:0][TP_ADDR_W-1:0]       rd_addr,
    input  tp_point_t [ TP_BANKS-1:0]                      rd_data,
    output logic      [ TP_BANKS-1:0]                      wr_en,
    output logic      [ TP_BANKS-1:0][TP_ADDR_W-1:0]       wr_addr,
    output tp_point_t [ TP_BANKS-1:0]                      wr_data
);

  int                 count;
  logic [TP_SIZE_W-1:0] size;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      done  <= 1'b0;
      count <= 0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy  <= 1'b1;
        count <= DELAY;
        size  <= start_size;
      end else if (busy && count == 0) begin
        busy <= 1'b0;
      end else if (busy) begin
        count <= count - 1;
        done  <= (count == 1);
      end
    end
  end

  assign done_sat = done && (size == TP_SIZE_W'(SAT_SIZE));
  assign rd_en    = '0;
  assign rd_addr  = '0;
  assign wr_en    = '0;
  assign wr_addr  = '0;
  assign wr_data  = '0;

  logic unused_rd_data;
  assign unused_rd_data = ^rd_data;

endmodule
