// Two-port RAM wrapper with one read port and one write port.
`include "lpw_assert.svh"

module lpw_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit ReadStage = 1'b0,  // read data one cycle later, from a register
    parameter int unsigned ReadGroups = 1,  // address groups, each with its own read port copy
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [ReadGroups-1:0]            re_i,
    input  logic [ReadGroups-1:0][AddrW-1:0] raddr_i,
    output logic [     Width-1:0]            rdata_o,
    input  logic                             we_i,
    input  logic [     AddrW-1:0]            waddr_i,
    input  logic [     Width-1:0]            wdata_i
);

  // MACRO SHAPES
  // fakeregfile shapes of the ASAP7 platform with their placed footprint
  // (LEF size plus a 2 um halo on every side, in um^2).
  localparam int NumShapes = 3;
  localparam longint unsigned ShapeDepth[NumShapes] = '{32, 64, 128};
  localparam longint unsigned ShapeWidth[NumShapes] = '{46, 64, 64};
  localparam longint unsigned ShapeArea[NumShapes] = '{210, 396, 465};

  `include "lpw_ram_shape.svh"

  // The read data of the array, one cycle after the read
  logic [Width-1:0] rdata_array;

  // READ GROUPS
  // A read of an address whose top bits are g comes on re_i[g] and
  // raddr_i[g]. Each copy drives only the tiles of its own group, so a deep
  // RAM can take its read address from registers placed near each group.
  localparam int unsigned GroupW = $clog2(ReadGroups);
  logic             re_any;
  logic [AddrW-1:0] raddr_any;

  always_comb begin
    re_any    = |re_i;
    raddr_any = '0;
    for (int g = 0; g < ReadGroups; g++) begin
      if (re_i[g]) raddr_any = raddr_any | raddr_i[g];
    end
  end

  // READ STAGE
  // Over many rows of tiles the row multiplexer takes most of a cycle after
  // the macro access, so it can end in a register of its own.
  if (ReadStage) begin : g_stage
    logic             re_q;
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        re_q <= 1'b0;
      end else begin
        re_q <= re_any;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_q) begin
        rdata_q <= rdata_array;
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_direct
    assign rdata_o = rdata_array;
  end

  if (!UseMacro) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // A read of the address being written returns the old word
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_any) begin
        rdata_q <= mem_q[raddr_any];
      end
    end

    assign rdata_array = rdata_q;

  end else begin : g_macro

    localparam int unsigned TileDepth = 32'(ShapeDepth[Shape]);
    localparam int unsigned TileWidth = 32'(ShapeWidth[Shape]);
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideAddrW = ((AddrW > TileAddrW) ? AddrW : TileAddrW) + 1;

    localparam int unsigned RowsPerGroup = (Rows + ReadGroups - 1) / ReadGroups;
    logic [     WideAddrW-1:0] raddr_wide;
    logic [     WideAddrW-1:0] waddr_wide;
    logic [     TileAddrW-1:0] tile_waddr;
    logic [          RowW-1:0] rrow;
    logic [          RowW-1:0] wrow;
    logic [          RowW-1:0] rrow_q;
    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [Cols*TileWidth-1:0] rdata_row  [Rows];

    assign raddr_wide = WideAddrW'(raddr_any);
    assign waddr_wide = WideAddrW'(waddr_i);
    assign tile_waddr = waddr_wide[TileAddrW-1:0];
    assign rrow = RowW'(raddr_wide >> TileAddrW);
    assign wrow = RowW'(waddr_wide >> TileAddrW);

    always_comb begin
      wdata_wide = '0;
      wdata_wide[Width-1:0] = wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (re_any) begin
        rrow_q <= rrow;
      end
    end

    assign rdata_array = rdata_row[rrow_q][Width-1:0];

    `LPW_ASSERT_STATIC(GroupsWithinRows_A, ReadGroups <= Rows)

    // TILES
    for (genvar r = 0; r < Rows; r++) begin : g_row
      localparam int unsigned Group = r / RowsPerGroup;
      logic [WideAddrW-1:0] group_raddr;
      logic [TileAddrW-1:0] tile_raddr;
      logic tile_re;
      logic tile_we;
      assign group_raddr = WideAddrW'(raddr_i[Group]);
      assign tile_raddr = group_raddr[TileAddrW-1:0];
      assign tile_re = re_i[Group] && (RowW'(group_raddr >> TileAddrW) == RowW'(r));
      assign tile_we = we_i && (wrow == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;
        assign tile_wdata = wdata_wide[c*TileWidth+:TileWidth];
        assign rdata_row[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Shape)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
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
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (tile_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (tile_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          2: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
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

  // ASSERTIONS
  `LPW_ASSERT_STATIC(ShapeInRange_A, Shape < NumShapes)
  `LPW_ASSERT_STATIC(DepthPositive_A, Depth > 0)
  `LPW_ASSERT_STATIC(WidthPositive_A, Width > 0)
  `LPW_ASSERT_STATIC(GroupsPowerOfTwo_A, ReadGroups == (1 << GroupW))
  `LPW_ASSERT_STATIC(GroupsWithinDepth_A, (ReadGroups == 1) || (GroupW < AddrW))
  `LPW_ASSERT_KNOWN(EnableKnown_A, {re_i, we_i})
  `LPW_ASSERT_KNOWN(RaddrKnown_A, (re_any ? raddr_any : '0))
  `LPW_ASSERT_KNOWN(WaddrKnown_A, (we_i ? waddr_i : '0))
  `LPW_ASSERT(OneGroupReads_A, (re_i & (re_i - 1'b1)) == '0)
  `LPW_ASSERT_IMPL(RaddrInRange_A, re_any, 32'(raddr_any) < Depth)
  `LPW_ASSERT_IMPL(WaddrInRange_A, we_i, 32'(waddr_i) < Depth)

  for (genvar g = 0; g < ReadGroups; g++) begin : g_group_check
    `LPW_ASSERT_IMPL(ReadInOwnGroup_A, re_i[g], (32'(raddr_i[g]) >> (AddrW - GroupW)) == g)
  end

endmodule
