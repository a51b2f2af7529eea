// Single-port RAM, held in flops up to 4,096 bits and tiled from fakeram macros above that.
module pyr_ram_1p #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // MACRO SHAPES
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned NumShapes = 9;

  function automatic int unsigned shape_depth(input int unsigned shape);
    case (shape)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned shape);
    case (shape)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned ceil_div(input int unsigned num, input int unsigned den);
    return (num + den - 1) / den;
  endfunction

  // Liberty area of one macro in 0.001 um2
  function automatic longint unsigned shape_area(input int unsigned shape);
    case (shape)
      0: return 56435;
      1: return 67185;
      2: return 75247;
      3: return 1517411;
      4: return 343985;
      5: return 343985;
      6: return 365484;
      7: return 2751883;
      default: return 3353857;
    endcase
  endfunction

  function automatic longint unsigned tiling_tiles(input int unsigned shape);
    return longint'(ceil_div(DEPTH, shape_depth(shape))) * ceil_div(WIDTH, shape_width(shape));
  endfunction

  // The fewest macros wins among tilings of at most 1.5 times the least area, then the least
  // area. Every macro takes a halo and its own pin access in placement, so a few large macros
  // place better than many small ones of slightly less area.
  function automatic int unsigned best_shape();
    longint unsigned tiles;
    longint unsigned area;
    longint unsigned least_area;
    longint unsigned best_area;
    longint unsigned best_tiles;
    logic in_limit;
    logic fewer;
    int unsigned best;
    least_area = '1;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      area = tiling_tiles(shape) * shape_area(shape);
      if (area < least_area) begin
        least_area = area;
      end
    end
    best = 0;
    best_area = '1;
    best_tiles = '1;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      tiles = tiling_tiles(shape);
      area = tiles * shape_area(shape);
      in_limit = (2 * area <= 3 * least_area);
      fewer = (tiles < best_tiles) || (tiles == best_tiles && area < best_area);
      if (in_limit && fewer) begin
        best = shape;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  localparam bit UseFlops = (DEPTH * WIDTH <= FlopBitsMax);
  localparam int unsigned Shape = best_shape();

  if (UseFlops) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] mem_rdata;
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    // Decoded over DEPTH words, so an address past the end reads 0.
    always_comb begin
      mem_rdata = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (addr == AddrW'(i)) begin
          mem_rdata = mem[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata_q <= mem_rdata;
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macros

    // TILING
    localparam int unsigned MacroDepth = shape_depth(Shape);
    localparam int unsigned MacroWidth = shape_width(Shape);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned TilesDeep = ceil_div(DEPTH, MacroDepth);
    localparam int unsigned TilesWide = ceil_div(WIDTH, MacroWidth);
    localparam int unsigned SelW = (TilesDeep > 1) ? $clog2(TilesDeep) : 1;
    localparam int unsigned PadW = TilesWide * MacroWidth;
    localparam int unsigned ExtW = AddrW + MacroAddrW;

    logic [      ExtW-1:0] addr_ext;
    logic [      PadW-1:0] tile_rdata [TilesDeep];
    logic [MacroAddrW-1:0] macro_addr;
    logic [      SelW-1:0] tile_sel;
    logic [      SelW-1:0] tile_sel_q;
    logic [      PadW-1:0] wdata_pad;

    assign addr_ext   = ExtW'(addr);
    assign macro_addr = addr_ext[MacroAddrW-1:0];
    assign tile_sel   = SelW'(addr_ext[ExtW-1:MacroAddrW]);

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata;
    end

    // Read mux select follows the address of the last read.
    always_ff @(posedge clk) begin
      if (en && !we) begin
        tile_sel_q <= tile_sel;
      end
    end

    always_comb begin
      rdata = '0;
      for (int unsigned i = 0; i < TilesDeep; i++) begin
        if (tile_sel_q == SelW'(i)) begin
          rdata = tile_rdata[i][WIDTH-1:0];
        end
      end
    end

    // Address bits above the tile select and pad columns of the last tile are unused.
    logic unused_addr;

    assign unused_addr = ^addr_ext;

    // MACRO ARRAY
    for (genvar row = 0; row < TilesDeep; row++) begin : g_row
      logic tile_ce;
      logic unused_pad;

      assign tile_ce = en && (tile_sel == SelW'(row));

      assign unused_pad = ^tile_rdata[row];

      for (genvar col = 0; col < TilesWide; col++) begin : g_col
        logic [MacroWidth-1:0] tile_wd;
        logic [MacroWidth-1:0] tile_rd;

        assign tile_wd = wdata_pad[col*MacroWidth+:MacroWidth];
        assign tile_rdata[row][col*MacroWidth+:MacroWidth] = tile_rd;

        case (Shape)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
        endcase
      end
    end

  end

endmodule
