// A one-read one-write RAM of up to 4,096 bits stays in flops. A larger one is tiled in depth
// and width from the ASAP7 fakeregfile shape that gives the least macro area, and every tile of
// a row is written whole.
// The macros read synchronously like the wrapper, but their output is only valid in the cycle
// after a read, so we hold the last word read in flops.
module fm_ram_1r1w_macro #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data
);

  typedef enum int unsigned {
    ShapeFlops,
    Shape32x46,
    Shape64x64,
    Shape128x64
  } shape_e;

  localparam int unsigned FlopBits = 4096;

  // Macro shapes
  function automatic int unsigned shape_depth(shape_e shape);
    case (shape)
      Shape32x46: return 32;
      Shape64x64: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned shape_width(shape_e shape);
    case (shape)
      Shape32x46: return 46;
      default: return 64;
    endcase
  endfunction

  // Cell area in 0.001 um^2, from the Liberty files
  function automatic longint unsigned shape_area(shape_e shape);
    case (shape)
      Shape32x46: return 82413;
      Shape64x64: return 229324;
      default: return 275188;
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
    best = Shape32x46;
    if (shape_cost(Shape64x64) < shape_cost(best)) begin
      best = Shape64x64;
    end
    if (shape_cost(Shape128x64) < shape_cost(best)) begin
      best = Shape128x64;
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
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end

  end else begin : g_tiles

    // Address split
    logic [ExtAddrW-1:0] rd_addr_ext;
    logic [ExtAddrW-1:0] wr_addr_ext;
    logic [    RowW-1:0] rd_row;
    logic [    RowW-1:0] wr_row;
    logic [ PaddedW-1:0] wr_data_padded;
    logic [ PaddedW-1:0] row_rd_data    [Rows];

    assign rd_addr_ext = ExtAddrW'(rd_addr);
    assign wr_addr_ext = ExtAddrW'(wr_addr);
    assign rd_row = rd_addr_ext[TileAddrW+:RowW];
    assign wr_row = wr_addr_ext[TileAddrW+:RowW];
    assign wr_data_padded = PaddedW'(wr_data);

    // Tile array
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic tile_rd_en;
      logic tile_wr_en;

      assign tile_rd_en = rd_en && rd_row == RowW'(row);
      assign tile_wr_en = wr_en && wr_row == RowW'(row);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (Shape == Shape32x46) begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rdata_out(row_rd_data[row][column*TileWidth+:TileWidth]),
              .raddr_in (rd_addr_ext[TileAddrW-1:0]),
              .ren_in   (tile_rd_en),
              .wdata_in (wr_data_padded[column*TileWidth+:TileWidth]),
              .waddr_in (wr_addr_ext[TileAddrW-1:0]),
              .wen_in   (tile_wr_en),
              .wmask_in ({TileWidth{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else if (Shape == Shape64x64) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rdata_out(row_rd_data[row][column*TileWidth+:TileWidth]),
              .raddr_in (rd_addr_ext[TileAddrW-1:0]),
              .ren_in   (tile_rd_en),
              .wdata_in (wr_data_padded[column*TileWidth+:TileWidth]),
              .waddr_in (wr_addr_ext[TileAddrW-1:0]),
              .wen_in   (tile_wr_en),
              .wmask_in ({TileWidth{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rdata_out(row_rd_data[row][column*TileWidth+:TileWidth]),
              .raddr_in (rd_addr_ext[TileAddrW-1:0]),
              .ren_in   (tile_rd_en),
              .wdata_in (wr_data_padded[column*TileWidth+:TileWidth]),
              .waddr_in (wr_addr_ext[TileAddrW-1:0]),
              .wen_in   (tile_wr_en),
              .wmask_in ({TileWidth{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end
      end
    end

    // Row select and hold
    logic [ RowW-1:0] rd_row_q;
    logic             rd_valid_q;
    logic [Width-1:0] tile_rd_data;
    logic [Width-1:0] rd_hold_q;

    // rd_valid_q has no reset because the hook has none. It is known one clock after rd_en is.
    always_ff @(posedge clk) begin
      rd_valid_q <= rd_en;
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
      if (rd_valid_q) begin
        rd_hold_q <= tile_rd_data;
      end
    end

    assign tile_rd_data = row_rd_data[rd_row_q][Width-1:0];
    assign rd_data = rd_valid_q ? tile_rd_data : rd_hold_q;

  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "fm_ram_1r1w_macro: Depth must be at least 2");
    assert (Width >= 1)
    else $fatal(1, "fm_ram_1r1w_macro: Width must be at least 1");
    assert (Shape == ShapeFlops || ExtAddrW >= AddrW)
    else $fatal(1, "fm_ram_1r1w_macro: tiles do not cover the address range");
  end

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < Depth);

  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < Depth);
`endif

endmodule
