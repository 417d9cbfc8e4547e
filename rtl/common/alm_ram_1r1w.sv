// =============================================================================
// alm_ram_1r1w.sv : one-read one-write RAM, flops or register files
// =============================================================================

// Read data appears the cycle after re and holds until the next read. A read
// of the word written at the same edge is undefined (the checker flags it).
// Contents are never reset and unwritten words read as unknown, so every read
// must be qualified by the user.
//
// Up to 4,096 bits the array is built from flops. Above that it is tiled from
// fakeregfile macros, chosen and arranged as in alm_ram_1rw.
module alm_ram_1r1w #(
    parameter int WORDS = 64,
    parameter int WIDTH = 32,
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

  if (!UseMacros) begin : g_flops

    // =========================================================================
    // Behavioral array
    // =========================================================================

    logic [WIDTH-1:0] memory[WORDS];

    always_ff @(posedge clk) begin
      if (we) begin
        memory[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= memory[raddr];
      end
    end

  end else begin : g_macros

    // =========================================================================
    // Macro tiles
    // =========================================================================

    logic [Columns*Width-1:0] write_word;
    logic [Columns*Width-1:0] read_word    [Rows];
    logic [    WideAddrW-1:0] wide_raddr;
    logic [    WideAddrW-1:0] wide_waddr;
    logic [    TileAddrW-1:0] tile_raddr;
    logic [    TileAddrW-1:0] tile_waddr;
    logic [         RowW-1:0] read_row_now;
    logic [         RowW-1:0] write_row;
    logic [         RowW-1:0] read_row;

    assign write_word = (Columns * Width)'(wdata);
    assign wide_raddr = WideAddrW'(raddr);
    assign wide_waddr = WideAddrW'(waddr);
    assign tile_raddr = wide_raddr[TileAddrW-1:0];
    assign tile_waddr = wide_waddr[TileAddrW-1:0];

    if (Rows > 1) begin : g_row_select
      assign read_row_now = wide_raddr[AddrWidth-1:TileAddrW];
      assign write_row    = wide_waddr[AddrWidth-1:TileAddrW];
    end else begin : g_one_row
      assign read_row_now = '0;
      assign write_row    = '0;
    end

    // Row of the last read, for the output mux
    always_ff @(posedge clk) begin
      if (re) begin
        read_row <= read_row_now;
      end
    end

    assign rdata = read_word[read_row][WIDTH-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_re;
      logic row_we;
      assign row_re = re && (read_row_now == RowW'(r));
      assign row_we = we && (write_row == RowW'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [Width-1:0] tile_wdata;
        logic [Width-1:0] tile_rdata;

        assign tile_wdata                   = write_word[c*Width+:Width];
        assign read_word[r][c*Width+:Width] = tile_rdata;

        case (Macro)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (row_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (row_we),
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
                .ren_in   (row_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (row_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

  end

endmodule
