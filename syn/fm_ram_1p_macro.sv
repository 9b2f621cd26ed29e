// A single-port RAM of up to 4,096 bits stays in flops. A larger one is tiled in depth and
// width from the ASAP7 fakeram7 shape that gives the least macro area, and every tile of a row
// is written whole. The macros read synchronously like the wrapper, but their output is only
// valid in the cycle after a read, so we hold the last word read in flops.
module fm_ram_1p_macro #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  typedef enum int unsigned {
    ShapeFlops,
    Shape64x21,
    Shape256x32,
    Shape2048x39
  } shape_e;

  localparam int unsigned FlopBits = 4096;

  // Macro shapes
  function automatic int unsigned shape_depth(shape_e shape);
    case (shape)
      Shape64x21: return 64;
      Shape256x32: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned shape_width(shape_e shape);
    case (shape)
      Shape64x21: return 21;
      Shape256x32: return 32;
      default: return 39;
    endcase
  endfunction

  // Cell area in 0.001 um^2, from the Liberty files
  function automatic longint unsigned shape_area(shape_e shape);
    case (shape)
      Shape64x21: return 56435;
      Shape256x32: return 343985;
      default: return 3353857;
    endcase
  endfunction

  function automatic longint unsigned shape_cost(shape_e shape);
    int unsigned rows;
    int unsigned columns;
    rows = (Depth + shape_depth(shape) - 1) / shape_depth(shape);
    columns = (Width + shape_width(shape) - 1) / shape_width(shape);
    return 64'(rows) * 64'(columns) * shape_area(shape);
  endfunction

  function automatic shape_e pick_shape();
    shape_e best;
    if (Depth * Width <= FlopBits) begin
      return ShapeFlops;
    end
    best = Shape64x21;
    if (shape_cost(Shape256x32) < shape_cost(best)) begin
      best = Shape256x32;
    end
    if (shape_cost(Shape2048x39) < shape_cost(best)) begin
      best = Shape2048x39;
    end
    return best;
  endfunction

  localparam shape_e Shape = pick_shape();
  localparam int unsigned TileDepth = shape_depth(Shape);
  localparam int unsigned TileWidth = shape_width(Shape);
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;
  localparam int unsigned ExtAddrW = TileAddrW + RowW;
  localparam int unsigned PaddedW = Columns * TileWidth;

  if (Shape == ShapeFlops) begin : g_flops

    // Flop array
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem_q[addr];
      end
    end

  end else begin : g_tiles

    // Address split
    logic [ExtAddrW-1:0] addr_ext;
    logic [    RowW-1:0] row_sel;
    logic [ PaddedW-1:0] wdata_padded;
    logic [ PaddedW-1:0] row_rd_data  [Rows];

    assign addr_ext = ExtAddrW'(addr);
    assign row_sel = addr_ext[TileAddrW+:RowW];
    assign wdata_padded = PaddedW'(wdata);

    // Tile array
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic tile_en;

      assign tile_en = en && row_sel == RowW'(row);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (Shape == Shape64x21) begin : g_64x21
          fakeram7_64x21 u_tile (
              .clk    (clk),
              .rd_out (row_rd_data[row][column*TileWidth+:TileWidth]),
              .we_in  (we),
              .ce_in  (tile_en),
              .addr_in(addr_ext[TileAddrW-1:0]),
              .wd_in  (wdata_padded[column*TileWidth+:TileWidth])
          );
        end else if (Shape == Shape256x32) begin : g_256x32
          fakeram7_256x32 u_tile (
              .clk    (clk),
              .rd_out (row_rd_data[row][column*TileWidth+:TileWidth]),
              .we_in  (we),
              .ce_in  (tile_en),
              .addr_in(addr_ext[TileAddrW-1:0]),
              .wd_in  (wdata_padded[column*TileWidth+:TileWidth])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_tile (
              .clk    (clk),
              .rd_out (row_rd_data[row][column*TileWidth+:TileWidth]),
              .we_in  (we),
              .ce_in  (tile_en),
              .addr_in(addr_ext[TileAddrW-1:0]),
              .wd_in  (wdata_padded[column*TileWidth+:TileWidth])
          );
        end
      end
    end

    // Row select and hold
    logic             rd_en;
    logic [ RowW-1:0] rd_row_q;
    logic             rd_valid_q;
    logic [Width-1:0] tile_rd_data;
    logic [Width-1:0] rd_hold_q;

    assign rd_en = en && !we;

    // rd_valid_q has no reset because the hook has none. It is known one clock after en is.
    always_ff @(posedge clk) begin
      rd_valid_q <= rd_en;
      if (rd_en) begin
        rd_row_q <= row_sel;
      end
      if (rd_valid_q) begin
        rd_hold_q <= tile_rd_data;
      end
    end

    assign tile_rd_data = row_rd_data[rd_row_q][Width-1:0];
    assign rdata = rd_valid_q ? tile_rd_data : rd_hold_q;

  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "fm_ram_1p_macro: Depth must be at least 2");
    assert (Width >= 1)
    else $fatal(1, "fm_ram_1p_macro: Width must be at least 1");
    assert (Shape == ShapeFlops || ExtAddrW >= AddrW)
    else $fatal(1, "fm_ram_1p_macro: tiles do not cover the address range");
  end

  a_addr_range :
  assert property (@(posedge clk) en |-> 32'(addr) < Depth);
`endif

endmodule
