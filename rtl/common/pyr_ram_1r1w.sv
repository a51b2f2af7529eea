// One-write one-read RAM, held in flops up to 4,096 bits and tiled from fakeregfile macros above that.
module pyr_ram_1r1w #(
    parameter  int unsigned DEPTH            = 64,
    parameter  int unsigned WIDTH            = 32,
    parameter  bit          WRITE_DATA_KNOWN = 1'b1,
    localparam int unsigned AddrW            = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  // Read by the bound checker only
  logic unused_write_data_known;

  assign unused_write_data_known = WRITE_DATA_KNOWN;

  // MACRO SHAPES
  // The 128x64 register file is left out. Its M4 supply rails end 0.024 um past a third of its
  // pins, and the router cannot keep the end-of-line rule there.
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned NumShapes = 2;

  function automatic int unsigned shape_depth(input int unsigned shape);
    case (shape)
      0: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned shape);
    case (shape)
      0: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned ceil_div(input int unsigned num, input int unsigned den);
    return (num + den - 1) / den;
  endfunction

  // Liberty area of one macro in 0.001 um2
  function automatic longint unsigned shape_area(input int unsigned shape);
    case (shape)
      0: return 82413;
      default: return 229324;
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

  logic collide;

  assign collide = wr_en && rd_en && (wr_addr == rd_addr);

  if (UseFlops) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] mem_rd_data;
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    // Decoded over DEPTH words, so an address past the end reads 0.
    always_comb begin
      mem_rd_data = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (rd_addr == AddrW'(i)) begin
          mem_rd_data = mem[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= collide ? wr_data : mem_rd_data;
      end
    end

    assign rd_data = rd_data_q;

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

    logic [      ExtW-1:0] wr_addr_ext;
    logic [      ExtW-1:0] rd_addr_ext;
    logic [      PadW-1:0] tile_rdata    [TilesDeep];
    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [      SelW-1:0] wr_sel;
    logic [      SelW-1:0] rd_sel;
    logic [      SelW-1:0] rd_sel_q;
    logic [      PadW-1:0] wr_data_pad;
    logic                  bypass_q;
    logic [     WIDTH-1:0] bypass_data_q;

    assign wr_addr_ext = ExtW'(wr_addr);
    assign rd_addr_ext = ExtW'(rd_addr);
    assign macro_waddr = wr_addr_ext[MacroAddrW-1:0];
    assign macro_raddr = rd_addr_ext[MacroAddrW-1:0];
    assign wr_sel      = SelW'(wr_addr_ext[ExtW-1:MacroAddrW]);
    assign rd_sel      = SelW'(rd_addr_ext[ExtW-1:MacroAddrW]);

    always_comb begin
      wr_data_pad = '0;
      wr_data_pad[WIDTH-1:0] = wr_data;
    end

    // Read mux select and write-first bypass, both taken with the read.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_sel_q <= rd_sel;
        bypass_q <= collide;
      end
    end

    always_ff @(posedge clk) begin
      if (collide) begin
        bypass_data_q <= wr_data;
      end
    end

    logic [WIDTH-1:0] tile_rd_sel;

    always_comb begin
      tile_rd_sel = '0;
      for (int unsigned i = 0; i < TilesDeep; i++) begin
        if (rd_sel_q == SelW'(i)) begin
          tile_rd_sel = tile_rdata[i][WIDTH-1:0];
        end
      end
    end

    assign rd_data = bypass_q ? bypass_data_q : tile_rd_sel;

    // Address bits above the tile select and pad columns of the last tile are unused.
    logic unused_addr;

    assign unused_addr = ^{wr_addr_ext, rd_addr_ext};

    // MACRO ARRAY
    for (genvar row = 0; row < TilesDeep; row++) begin : g_row
      logic tile_wen;
      logic tile_ren;
      logic unused_pad;

      assign tile_wen   = wr_en && (wr_sel == SelW'(row));
      assign tile_ren   = rd_en && (rd_sel == SelW'(row));

      assign unused_pad = ^tile_rdata[row];

      for (genvar col = 0; col < TilesWide; col++) begin : g_col
        logic [MacroWidth-1:0] tile_wd;
        logic [MacroWidth-1:0] tile_rd;

        assign tile_wd = wr_data_pad[col*MacroWidth+:MacroWidth];
        assign tile_rdata[row][col*MacroWidth+:MacroWidth] = tile_rd;

        case (Shape)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rd),
                .wen_in   (tile_wen),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wd),
                .wmask_in ('1)
            );
          end
          default: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rd),
                .wen_in   (tile_wen),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wd),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

  end

endmodule
