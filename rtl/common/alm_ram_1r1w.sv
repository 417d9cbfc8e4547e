// =============================================================================
// alm_ram_1r1w.sv : one-read one-write RAM, flops or register files
// =============================================================================

// Read data appears the cycle after re and holds until the next read. A read
// of the word written at the same edge is undefined (the checker flags it).
// Contents are never reset and unwritten words read as unknown, so every read
// must be qualified by the user.
//
// Up to 4,096 bits the array is built from flops. Above that it is tiled from
// fakeregfile macros, chosen and arranged as in alm_ram_1rw, and CONTROL_STAGE
// and TILE_GROUP act as there: with the stage, re, raddr, we and waddr lead
// wdata by one cycle and read data appears two cycles after re.
module alm_ram_1r1w #(
    parameter int WORDS = 64,
    parameter int WIDTH = 32,
    parameter bit CONTROL_STAGE = 1'b0,
    parameter int TILE_GROUP = 4,
    localparam int AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                 clk,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    WIDTH-1:0] rdata,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    WIDTH-1:0] wdata
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // verilog_format: off
  localparam int BehavioralBits = 4096;
  localparam int MacroCount     = 3;
  localparam int TileOverhead   = 200;

  // Footprint with halo in um2, from the macros' LEF sizes
  //                                        32x46  64x64  128x64
  localparam int MacroDepth[MacroCount] = '{   32,    64,    128};
  localparam int MacroWidth[MacroCount] = '{   46,    64,     64};
  localparam int MacroArea [MacroCount] = '{  210,   396,    465};
  // verilog_format: on

  function automatic int tile_cost(int depth, int width, int area);
    int rows;
    int columns;
    rows    = (WORDS + depth - 1) / depth;
    columns = (WIDTH + width - 1) / width;
    return rows * columns * (area + TileOverhead);
  endfunction

  function automatic int pick_macro();
    int best;
    int best_cost;
    int cost;
    best      = 0;
    best_cost = tile_cost(MacroDepth[0], MacroWidth[0], MacroArea[0]);
    for (int index = 1; index < MacroCount; index++) begin
      cost = tile_cost(MacroDepth[index], MacroWidth[index], MacroArea[index]);
      if (cost < best_cost) begin
        best      = index;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam bit UseMacros = (WORDS * WIDTH > BehavioralBits);
  localparam int Macro = pick_macro();
  localparam int Depth = MacroDepth[Macro];
  localparam int Width = MacroWidth[Macro];
  localparam int Rows = (WORDS + Depth - 1) / Depth;
  localparam int Columns = (WIDTH + Width - 1) / Width;
  localparam int TileAddrW = $clog2(Depth);
  localparam int RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int WideAddrW = (AddrWidth > TileAddrW) ? AddrWidth : TileAddrW;
  localparam int Groups = (Columns + TILE_GROUP - 1) / TILE_GROUP;
  localparam int MuxRows = (Rows > 1) ? (1 << RowW) : 1;
  localparam bit FullDepth = (WORDS == (1 << AddrWidth));

  if (!UseMacros) begin : g_flops

    // =========================================================================
    // Behavioral array
    // =========================================================================

    logic                 access_re;
    logic [AddrWidth-1:0] access_raddr;
    logic                 access_we;
    logic [AddrWidth-1:0] access_waddr;
    logic                 write_in_range;
    logic [    WIDTH-1:0] memory         [1 << AddrWidth];

    if (CONTROL_STAGE) begin : g_stage
      always_ff @(posedge clk) begin
        access_re    <= re;
        access_raddr <= raddr;
        access_we    <= we;
        access_waddr <= waddr;
      end
    end else begin : g_direct
      assign access_re    = re;
      assign access_raddr = raddr;
      assign access_we    = we;
      assign access_waddr = waddr;
    end

    // The array is padded to a power of two, so that every read is in range.
    // Writes past the last word are dropped, and a read there gives an
    // unwritten word (the checker flags such an address).
    if (FullDepth) begin : g_full_depth
      assign write_in_range = 1'b1;
    end else begin : g_part_depth
      assign write_in_range = ({1'b0, access_waddr} < (AddrWidth + 1)'(WORDS));
    end

    always_ff @(posedge clk) begin
      if (access_we && write_in_range) begin
        memory[access_waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (access_re) begin
        rdata <= memory[access_raddr];
      end
    end

  end else begin : g_macros

    // =========================================================================
    // Macro tiles
    // =========================================================================

    logic [Columns*Width-1:0] write_word;
    logic [Columns*Width-1:0] read_word    [MuxRows];
    logic [    WideAddrW-1:0] wide_raddr;
    logic [    WideAddrW-1:0] wide_waddr;
    logic [         RowW-1:0] read_row_now;
    logic [         RowW-1:0] write_row;

    assign write_word = (Columns * Width)'(wdata);
    assign wide_raddr = WideAddrW'(raddr);
    assign wide_waddr = WideAddrW'(waddr);

    if (Rows > 1) begin : g_row_select
      assign read_row_now = wide_raddr[AddrWidth-1:TileAddrW];
      assign write_row    = wide_waddr[AddrWidth-1:TileAddrW];
    end else begin : g_one_row
      assign read_row_now = '0;
      assign write_row    = '0;
    end

    // Output mux, by the row of the last read
    if (Rows > 1) begin : g_read_mux
      logic            access_read;
      logic [RowW-1:0] access_row;
      logic [RowW-1:0] read_row;

      if (CONTROL_STAGE) begin : g_read_stage
        always_ff @(posedge clk) begin
          access_read <= re;
          access_row  <= read_row_now;
        end
      end else begin : g_read_direct
        assign access_read = re;
        assign access_row  = read_row_now;
      end

      always_ff @(posedge clk) begin
        if (access_read) begin
          read_row <= access_row;
        end
      end

      // Rows past the last tile row repeat it, so every read is in range
      for (genvar r = Rows; r < MuxRows; r++) begin : g_pad
        assign read_word[r] = read_word[Rows-1];
      end

      assign rdata = read_word[read_row][WIDTH-1:0];
    end else begin : g_read_one_row
      assign rdata = read_word[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar g = 0; g < Groups; g++) begin : g_group
        logic                 tile_re;
        logic [TileAddrW-1:0] tile_raddr;
        logic                 tile_we;
        logic [TileAddrW-1:0] tile_waddr;

        // Copies of one register are kept apart, or synthesis would merge
        // them back into a single driver.
        if (CONTROL_STAGE) begin : g_stage
          (* keep *) logic                 stage_re;
          (* keep *) logic [TileAddrW-1:0] stage_raddr;
          (* keep *) logic                 stage_we;
          (* keep *) logic [TileAddrW-1:0] stage_waddr;

          always_ff @(posedge clk) begin
            stage_re    <= re && (read_row_now == RowW'(r));
            stage_raddr <= wide_raddr[TileAddrW-1:0];
            stage_we    <= we && (write_row == RowW'(r));
            stage_waddr <= wide_waddr[TileAddrW-1:0];
          end

          assign tile_re    = stage_re;
          assign tile_raddr = stage_raddr;
          assign tile_we    = stage_we;
          assign tile_waddr = stage_waddr;
        end else begin : g_direct
          assign tile_re    = re && (read_row_now == RowW'(r));
          assign tile_raddr = wide_raddr[TileAddrW-1:0];
          assign tile_we    = we && (write_row == RowW'(r));
          assign tile_waddr = wide_waddr[TileAddrW-1:0];
        end

        for (
            genvar c = g * TILE_GROUP;
            c < (((g + 1) * TILE_GROUP < Columns) ? (g + 1) * TILE_GROUP : Columns);
            c++
        ) begin : g_column
          logic [Width-1:0] tile_wdata;
          logic [Width-1:0] tile_rdata;

          assign tile_wdata                   = write_word[c*Width+:Width];
          assign read_word[r][c*Width+:Width] = tile_rdata;

          case (Macro)
            0: begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_re),
                  .raddr_in (tile_raddr),
                  .rdata_out(tile_rdata),
                  .wen_in   (tile_we),
                  .waddr_in (tile_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in ('1)
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_re),
                  .raddr_in (tile_raddr),
                  .rdata_out(tile_rdata),
                  .wen_in   (tile_we),
                  .waddr_in (tile_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in ('1)
              );
            end
            default:
            begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (tile_re),
                  .raddr_in (tile_raddr),
                  .rdata_out(tile_rdata),
                  .wen_in   (tile_we),
                  .waddr_in (tile_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in ('1)
              );
            end
          endcase
        end
      end
    end

  end

endmodule
