// =============================================================================
// alm_ram_1rw.sv : single-port RAM, behavioral or ASAP7 macro tiles
// =============================================================================

// Read data appears the cycle after a read (ce and not we) and holds until the
// next access; after a write it is undefined. Contents are never reset and
// unwritten words read as unknown, so every read must be qualified by the user.
//
// Up to 4,096 bits the array is built from flops. Above that it is tiled from
// fakeram7 macros: the macro type is the one whose tiles, each counted with
// its 2 um placement halo plus 200 um2 for routing and power access, take the
// least area. Word rows are selected by the upper address bits.
//
// With CONTROL_STAGE set, ce, we and addr are registered inside the wrapper.
// They are then given one cycle ahead of wdata, and read data appears two
// cycles after the read's ce. Every TILE_GROUP tiles of a row get their own
// copy of the registered controls, so no control register drives more than a
// few macro pins.
module alm_ram_1rw #(
    parameter int WORDS = 64,
    parameter int WIDTH = 32,
    parameter bit CONTROL_STAGE = 1'b0,
    parameter int TILE_GROUP = 4,
    localparam int AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  // verilog_format: off
  localparam int BehavioralBits = 4096;
  localparam int MacroCount     = 9;
  localparam int TileOverhead   = 200;

  // Footprint with halo in um2, from the macros' LEF sizes
  //                                        64x21  64x25  64x28  64x256  128x64  256x32  256x34  256x256  2048x39
  localparam int MacroDepth[MacroCount] = '{   64,    64,    64,     64,    128,    256,    256,     256,    2048};
  localparam int MacroWidth[MacroCount] = '{   21,    25,    28,    256,     64,     32,     34,     256,      39};
  localparam int MacroArea [MacroCount] = '{  145,   171,   186,   1892,    530,    569,    595,    3278,    4151};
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

    logic                 access_ce;
    logic                 access_we;
    logic [AddrWidth-1:0] access_addr;
    logic                 write_in_range;
    logic [    WIDTH-1:0] memory         [1 << AddrWidth];

    if (CONTROL_STAGE) begin : g_stage
      always_ff @(posedge clk) begin
        access_ce   <= ce;
        access_we   <= we;
        access_addr <= addr;
      end
    end else begin : g_direct
      assign access_ce   = ce;
      assign access_we   = we;
      assign access_addr = addr;
    end

    // The array is padded to a power of two, so that every read is in range.
    // Writes past the last word are dropped, and a read there gives an
    // unwritten word (the checker flags such an address).
    if (FullDepth) begin : g_full_depth
      assign write_in_range = 1'b1;
    end else begin : g_part_depth
      assign write_in_range = ({1'b0, access_addr} < (AddrWidth + 1)'(WORDS));
    end

    always_ff @(posedge clk) begin
      if (access_ce) begin
        if (access_we && write_in_range) begin
          memory[access_addr] <= wdata;
        end else if (!access_we) begin
          rdata <= memory[access_addr];
        end
      end
    end

  end else begin : g_macros

    // =========================================================================
    // Macro tiles
    // =========================================================================

    logic [Columns*Width-1:0] write_word;
    logic [Columns*Width-1:0] read_word  [MuxRows];
    logic [    WideAddrW-1:0] wide_addr;
    logic [         RowW-1:0] row;

    assign write_word = (Columns * Width)'(wdata);
    assign wide_addr  = WideAddrW'(addr);

    if (Rows > 1) begin : g_row_select
      assign row = wide_addr[AddrWidth-1:TileAddrW];
    end else begin : g_one_row
      assign row = '0;
    end

    // Output mux, by the row of the last read
    if (Rows > 1) begin : g_read_mux
      logic            access_read;
      logic [RowW-1:0] access_row;
      logic [RowW-1:0] read_row;

      if (CONTROL_STAGE) begin : g_read_stage
        always_ff @(posedge clk) begin
          access_read <= ce && !we;
          access_row  <= row;
        end
      end else begin : g_read_direct
        assign access_read = ce && !we;
        assign access_row  = row;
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
        logic                 tile_ce;
        logic                 tile_we;
        logic [TileAddrW-1:0] tile_addr;

        // Copies of one register are kept apart, or synthesis would merge
        // them back into a single driver.
        if (CONTROL_STAGE) begin : g_stage
          (* keep *) logic                 stage_ce;
          (* keep *) logic                 stage_we;
          (* keep *) logic [TileAddrW-1:0] stage_addr;

          always_ff @(posedge clk) begin
            stage_ce   <= ce && (row == RowW'(r));
            stage_we   <= we;
            stage_addr <= wide_addr[TileAddrW-1:0];
          end

          assign tile_ce   = stage_ce;
          assign tile_we   = stage_we;
          assign tile_addr = stage_addr;
        end else begin : g_direct
          assign tile_ce   = ce && (row == RowW'(r));
          assign tile_we   = we;
          assign tile_addr = wide_addr[TileAddrW-1:0];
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
            0: begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (tile_we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            1: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (tile_we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            2: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (tile_we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            3: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (tile_we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            4: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (tile_we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            5: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (tile_we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            6: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (tile_we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            7: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (tile_we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            default:
            begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (tile_we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
          endcase
        end
      end
    end

  end

endmodule
