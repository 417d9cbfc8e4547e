// =============================================================================
// alm_tp_engine_tb.sv : engine with behavioural banks for the cocotb tests
// =============================================================================

// The banks stand in for the symbol buffer in its transform role. Read data
// appears TP_RD_LATENCY cycles after rd_en and is random in every other cycle.
// A read sees the writes of earlier cycles only, and a read of a word written
// in the same cycle returns random data. The host port writes or reads one
// address of all five banks at once, with bank k in bits k*2*TP_W upwards.
// cycles counts from the accepted start, and holds the count at done.
module alm_tp_engine_tb
  import alm_pkg::*;
  import alm_tp_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  start,
    input  logic [                 TP_SIZE_W-1:0] start_size,
    output logic                                  busy,
    output logic                                  done,
    output logic                                  done_sat,
    input  logic                                  host_we,
    input  logic [                 TP_ADDR_W-1:0] host_addr,
    input  logic [TP_BANKS*$bits(tp_point_t)-1:0] host_wdata,
    output logic [TP_BANKS*$bits(tp_point_t)-1:0] host_rdata,
    output logic [                          15:0] cycles,
    output logic [                          15:0] same_cycle_hits
);

  logic      [TP_BANKS-1:0]                rd_en;
  logic      [TP_BANKS-1:0][TP_ADDR_W-1:0] rd_addr;
  tp_point_t [TP_BANKS-1:0]                rd_data;
  logic      [TP_BANKS-1:0]                wr_en;
  logic      [TP_BANKS-1:0][TP_ADDR_W-1:0] wr_addr;
  tp_point_t [TP_BANKS-1:0]                wr_data;

  alm_tp_engine u_engine (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .start_size(start_size),
      .busy      (busy),
      .done      (done),
      .done_sat  (done_sat),
      .rd_en     (rd_en),
      .rd_addr   (rd_addr),
      .rd_data   (rd_data),
      .wr_en     (wr_en),
      .wr_addr   (wr_addr),
      .wr_data   (wr_data)
  );

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  tp_point_t                     bank      [TP_BANKS] [TP_BANK_WORDS];
  logic      [TP_RD_LATENCY-1:0] read_valid[TP_BANKS];
  tp_point_t                     read_pipe [TP_BANKS] [TP_RD_LATENCY];

  always_ff @(posedge clk) begin
    for (int k = 0; k < TP_BANKS; k++) begin
      read_valid[k] <= {read_valid[k][TP_RD_LATENCY-2:0], rd_en[k]};
      for (int i = TP_RD_LATENCY - 1; i > 0; i--) begin
        read_pipe[k][i] <= read_pipe[k][i-1];
      end
      if (rd_en[k] && wr_en[k] && rd_addr[k] == wr_addr[k]) begin
        read_pipe[k][0] <= tp_point_t'({$urandom, $urandom});
      end else begin
        read_pipe[k][0] <= bank[k][rd_addr[k]];
      end
      if (wr_en[k]) begin
        bank[k][wr_addr[k]] <= wr_data[k];
      end
      if (host_we) begin
        bank[k][host_addr] <= host_wdata[k*$bits(tp_point_t)+:$bits(tp_point_t)];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < TP_BANKS; k++) begin
      host_rdata[k*$bits(tp_point_t)+:$bits(tp_point_t)] = bank[k][host_addr];
    end
  end

  // Random data outside the read cycles
  tp_point_t [TP_BANKS-1:0] noise;

  always_ff @(negedge clk) begin
    for (int k = 0; k < TP_BANKS; k++) begin
      noise[k] <= tp_point_t'({$urandom, $urandom});
    end
  end

  always_comb begin
    for (int k = 0; k < TP_BANKS; k++) begin
      rd_data[k] = read_valid[k][TP_RD_LATENCY-1] ? read_pipe[k][TP_RD_LATENCY-1] : noise[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles          <= '0;
      same_cycle_hits <= '0;
    end else begin
      if (start && !busy) begin
        cycles <= 16'd1;
      end else if (busy && !done) begin
        cycles <= cycles + 16'd1;
      end
      for (int k = 0; k < TP_BANKS; k++) begin
        if (rd_en[k] && wr_en[k] && rd_addr[k] == wr_addr[k]) begin
          same_cycle_hits <= same_cycle_hits + 16'd1;
        end
      end
    end
  end

endmodule
