// Single-port RAM wrapper with one cycle of read latency.
`include "lpw_assert.svh"

module lpw_ram_1p #(
  parameter  int unsigned Depth = 64,
  parameter  int unsigned Width = 32,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  // MACRO SHAPES
  // fakeram7 shapes of the ASAP7 platform with their placed footprint
  // (LEF size plus a 2 um halo on every side, in um^2).
  localparam int NumShapes = 9;
  localparam longint unsigned ShapeDepth[NumShapes] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam longint unsigned ShapeWidth[NumShapes] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam longint unsigned ShapeArea[NumShapes] = '{
    145,
    171,
    186,
    1892,
    530,
    569,
    595,
    3278,
    4151
  };

  `include "lpw_ram_shape.svh"

  if (!UseMacro) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    localparam int unsigned TileDepth = 32'(ShapeDepth[Shape]);
    localparam int unsigned TileWidth = 32'(ShapeWidth[Shape]);
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideAddrW = ((AddrW > TileAddrW) ? AddrW : TileAddrW) + 1;

    logic [     WideAddrW-1:0] addr_wide;
    logic [     TileAddrW-1:0] tile_addr;
    logic [          RowW-1:0] row;
    logic [          RowW-1:0] row_q;
    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [Cols*TileWidth-1:0] rdata_row    [Rows];
    logic                      read_q;
    logic [         Width-1:0] rdata_read;
    logic [         Width-1:0] rdata_hold_q;

    assign addr_wide = WideAddrW'(addr_i);
    assign tile_addr = addr_wide[TileAddrW-1:0];
    assign row = RowW'(addr_wide >> TileAddrW);

    always_comb begin
      wdata_wide = '0;
      wdata_wide[Width-1:0] = wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    // Macro outputs also change on writes, so the last read is held here
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= req_i && !we_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        rdata_hold_q <= rdata_read;
      end
    end

    assign rdata_read = rdata_row[row_q][Width-1:0];
    assign rdata_o = read_q ? rdata_read : rdata_hold_q;

    // TILES
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic tile_ce;
      assign tile_ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;
        assign tile_wdata = wdata_wide[c*TileWidth+:TileWidth];
        assign rdata_row[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Shape)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          8: begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

  end

  // ASSERTIONS
  `LPW_ASSERT_STATIC(ShapeInRange_A, Shape < NumShapes)
  `LPW_ASSERT_STATIC(DepthPositive_A, Depth > 0)
  `LPW_ASSERT_STATIC(WidthPositive_A, Width > 0)
  `LPW_ASSERT_KNOWN(ReqKnown_A, req_i)
  `LPW_ASSERT_KNOWN(AddrKnown_A, (req_i ? {we_i, addr_i} : '0))
  `LPW_ASSERT_IMPL(AddrInRange_A, req_i, 32'(addr_i) < Depth)

endmodule
