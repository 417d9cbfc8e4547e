// =============================================================================
// alm_ldpc_fetch.sv : edge fetch and shift reduction pipeline
// =============================================================================

// Edges of the scheduled rows are fetched in table order, iteration after
// iteration, and each shift value is reduced to V mod zc by conditional
// subtraction of zc times 64 down to zc times 1 over three stages. The whole
// pipeline moves when its head is empty or taken.
module alm_ldpc_fetch
  import alm_pkg::*;
  import alm_ldpc_pkg::*;
  import alm_ldpc_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input logic              start,
    input logic              bg2,
    input logic [  ZC_W-1:0] zc,
    input logic [       2:0] i_ls,
    input logic [ ROW_W-1:0] rows,
    input logic [ITER_W-1:0] iter_max,

    // head of the pipeline
    output logic              head_valid,
    input  logic              head_take,
    output logic [ COL_W-1:0] head_column,
    output logic [ ROW_W-1:0] head_row,
    output logic [ POS_W-1:0] head_position,
    output logic              head_first,
    output logic              head_last,
    output logic [ ROT_W-1:0] head_shift,
    output logic [ITER_W-1:0] head_iteration
);

  localparam int STAGES = 3;
  localparam int PRODUCT_W = ROT_W + 7;

  // ---------------------------------------------------------------------------
  // Shift reduction
  // ---------------------------------------------------------------------------

  function automatic logic [ROT_W-1:0] reduce(logic [ROT_W-1:0] value, logic [ZC_W-1:0] size,
                                              int high, int low);
    logic [ROT_W-1:0] result;
    result = value;
    for (int k = high; k >= low; k--) begin
      if (PRODUCT_W'(result) >= (PRODUCT_W'(size) << k)) begin
        result = result - ROT_W'(PRODUCT_W'(size) << k);
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Address counter
  // ---------------------------------------------------------------------------

  logic                   advance;
  logic                   active;
  logic [EDGE_ADDR_W-1:0] address;
  logic [EDGE_ADDR_W-1:0] first_address;
  logic [EDGE_ADDR_W-1:0] end_address;
  logic [EDGE_ADDR_W-1:0] next_address;
  logic [     ITER_W-1:0] iteration;
  logic                   wrap;

  assign advance      = !head_valid || head_take;
  assign next_address = address + 1'b1;
  assign wrap         = (next_address == end_address);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
    end else if (advance && active && wrap && (iteration + 1'b1 == iter_max)) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      first_address <= row_start(bg2, '0);
      end_address   <= row_start(bg2, rows);
      address       <= row_start(bg2, '0);
      iteration     <= '0;
    end else if (advance && active) begin
      address <= wrap ? first_address : next_address;
      if (wrap) begin
        iteration <= iteration + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table and reduction stages
  // ---------------------------------------------------------------------------

  edge_entry_t              entry;
  logic        [STAGES-1:0] stage_valid;
  logic        [ITER_W-1:0] stage_iteration[    STAGES];
  edge_entry_t              stage_entry    [1:STAGES-1];
  logic        [ ROT_W-1:0] stage_shift    [1:STAGES-1];

  alm_ldpc_tables u_tables (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(advance),
      .addr  (address),
      .entry (entry)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[STAGES-2:0], active};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_iteration[0] <= iteration;
      for (int s = 1; s < STAGES; s++) begin
        stage_iteration[s] <= stage_iteration[s-1];
      end
      stage_entry[1] <= entry;
      stage_shift[1] <= reduce(entry.shift[i_ls], zc, 6, 5);
      stage_entry[2] <= stage_entry[1];
      stage_shift[2] <= reduce(stage_shift[1], zc, 4, 2);
    end
  end

  // ---------------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      head_valid <= 1'b0;
    end else if (advance) begin
      head_valid <= stage_valid[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      head_column    <= stage_entry[2].column;
      head_row       <= stage_entry[2].row;
      head_position  <= stage_entry[2].position;
      head_first     <= (stage_entry[2].position == '0);
      head_last      <= stage_entry[2].last;
      head_shift     <= reduce(stage_shift[2], zc, 1, 0);
      head_iteration <= stage_iteration[STAGES-1];
    end
  end

endmodule
