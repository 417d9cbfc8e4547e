// =============================================================================
// alm_tp_engine_env.sv : free engine stand-in for the deprecoder proofs
// =============================================================================

// Free values, replaced by cut points in the proof script
(* blackbox *)
module alm_formal_free_bit (
    output logic value
);
endmodule

(* blackbox *)
module alm_formal_free_banks (
    output logic [4:0] value
);
endmodule

// The engine is busy from the cycle after a start until the cycle after its
// done, and reads, writes and finishes only while busy. When it finishes and
// which banks it touches are free, so every transform time of the product
// engine is among its behaviours.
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

  logic                finish;
  logic                sat;
  logic [TP_BANKS-1:0] read;
  logic [TP_BANKS-1:0] write;

  alm_formal_free_bit u_finish (.value(finish));
  alm_formal_free_bit u_sat (.value(sat));

  alm_formal_free_banks u_read (.value(read));
  alm_formal_free_banks u_write (.value(write));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (start && !busy) begin
      busy <= 1'b1;
    end else if (done) begin
      busy <= 1'b0;
    end
  end

  assign done     = busy && finish;
  assign done_sat = done && sat;
  assign rd_en    = busy ? read : '0;
  assign wr_en    = busy ? write : '0;
  assign rd_addr  = '0;
  assign wr_addr  = '0;
  assign wr_data  = '0;

  logic unused_engine;
  assign unused_engine = ^{start_size, rd_data};

endmodule
