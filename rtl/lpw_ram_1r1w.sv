// Two-port RAM wrapper with one read port and one write port.
`include "lpw_assert.svh"

module lpw_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit ReadStage = 1'b0,  // read data one cycle later, from a register
    parameter int unsigned ReadGroups = 1,  // address groups, each with its own read port copy
    parameter bit Pipelined = 1'b0,  // registered macro groups, read data after ram_read_latency
    parameter int unsigned MacroGroups = 1,  // register sets of a pipelined array
    parameter int unsigned ReadCopies = 1,  // equal read copies, each for a cluster of macro groups
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned ReadPorts = ReadGroups * ReadCopies
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [ReadPorts-1:0]            re_i,
    input  logic [ReadPorts-1:0][AddrW-1:0] raddr_i,
    output logic [    Width-1:0]            rdata_o,
    output logic                            rvalid_o,
    input  logic                            we_i,
    input  logic [    AddrW-1:0]            waddr_i,
    input  logic [    Width-1:0]            wdata_i
);

  // MACRO SHAPES
  // fakeregfile shapes of the ASAP7 platform with their placed footprint
  // (LEF size plus a 2 um halo on every side, in um^2).
  localparam int NumShapes = 3;
  localparam longint unsigned ShapeDepth[NumShapes] = '{32, 64, 128};
  localparam longint unsigned ShapeWidth[NumShapes] = '{46, 64, 64};
  localparam longint unsigned ShapeArea[NumShapes] = '{210, 396, 465};

  `include "lpw_ram_shape.svh"

  localparam int unsigned PipelinedLatency = lpw_pkg::ram_read_latency(MacroGroups);
  localparam int unsigned Latency = Pipelined ? PipelinedLatency : 32'(ReadStage) + 1;
  localparam int unsigned LatencyW = $clog2(Latency + 1);

  // Read data of the array, one cycle after the read, or after the whole
  // latency when pipelined
  logic [Width-1:0] rdata_array;

  // READ GROUPS
  // A read of an address whose top bits are g comes on re_i[g] and
  // raddr_i[g]. Each copy drives only the tiles of its own group, so a deep
  // RAM can take its read address from registers placed near each group.
  localparam int unsigned GroupW = $clog2(ReadGroups);
  logic             re_any;
  logic [AddrW-1:0] raddr_any;

  // Copies carry the same read, so the first stands for all of them
  always_comb begin
    re_any    = |re_i[ReadGroups-1:0];
    raddr_any = '0;
    for (int g = 0; g < ReadGroups; g++) begin
      if (re_i[g]) raddr_any = raddr_any | raddr_i[g];
    end
  end

  // READ VALID
  logic [Latency-1:0] rvalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= '0;
    end else begin
      rvalid_q <= Latency'({rvalid_q, re_any});
    end
  end

  assign rvalid_o = rvalid_q[Latency-1];

  // READ STAGE
  // Over many rows of tiles the row multiplexer takes most of a cycle after
  // the macro access, so it can end in a register of its own.
  if (ReadStage && !Pipelined) begin : g_stage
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

    if (!Pipelined) begin : g_port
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

    end else begin : g_pipe
      // One register set stands for every macro group. The stages are those
      // of the macro build, so the latency is the same at every depth.
      logic             re_q;
      logic             we_q;
      logic             access_q;
      logic             group_valid_q;
      logic [AddrW-1:0] raddr_q;
      logic [AddrW-1:0] waddr_q;
      logic [Width-1:0] wdata_q;
      logic [Width-1:0] array_q;
      logic [Width-1:0] group_rdata_q;

      // INPUT REGISTERS
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          re_q          <= 1'b0;
          we_q          <= 1'b0;
          access_q      <= 1'b0;
          group_valid_q <= 1'b0;
        end else begin
          re_q          <= re_any;
          we_q          <= we_i;
          access_q      <= re_q;
          group_valid_q <= access_q;
        end
      end

      always_ff @(posedge clk_i) begin
        if (re_any) begin
          raddr_q <= raddr_any;
        end
        if (we_i) begin
          waddr_q <= waddr_i;
          wdata_q <= wdata_i;
        end
      end

      // ARRAY ACCESS
      // Read before write, as in the macro
      always_ff @(posedge clk_i) begin
        if (we_q) begin
          mem_q[waddr_q] <= wdata_q;
        end
        if (re_q) begin
          array_q <= mem_q[raddr_q];
        end
      end

      // GROUP READ DATA
      always_ff @(posedge clk_i) begin
        if (access_q) begin
          group_rdata_q <= array_q;
        end
      end

      if (MacroGroups > 1) begin : g_select
        logic             select_valid_q;
        logic [Width-1:0] select_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            select_valid_q <= 1'b0;
          end else begin
            select_valid_q <= group_valid_q;
          end
        end

        always_ff @(posedge clk_i) begin
          if (group_valid_q) begin
            select_q <= group_rdata_q;
          end
        end

        assign rdata_array = select_q;

        `LPW_ASSERT(DataValid_A, rvalid_o == select_valid_q)
      end else begin : g_single
        assign rdata_array = group_rdata_q;

        `LPW_ASSERT(DataValid_A, rvalid_o == group_valid_q)
      end

    end

  end else begin : g_macro

    localparam int unsigned TileDepth = 32'(ShapeDepth[Shape]);
    localparam int unsigned TileWidth = 32'(ShapeWidth[Shape]);
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideAddrW = ((AddrW > TileAddrW) ? AddrW : TileAddrW) + 1;

    // Tile inputs and read data of each row
    logic [          Rows-1:0] row_re;
    logic [          Rows-1:0] row_we;
    logic [     TileAddrW-1:0] row_raddr[Rows];
    logic [     TileAddrW-1:0] row_waddr[Rows];
    logic [Cols*TileWidth-1:0] row_wdata[Rows];
    logic [Cols*TileWidth-1:0] rdata_row[Rows];

    if (!Pipelined) begin : g_port
      localparam int unsigned RowsPerGroup = (Rows + ReadGroups - 1) / ReadGroups;
      logic [     WideAddrW-1:0] waddr_wide;
      logic [     TileAddrW-1:0] tile_waddr;
      logic [          RowW-1:0] rrow;
      logic [          RowW-1:0] wrow;
      logic [          RowW-1:0] rrow_q;
      logic [Cols*TileWidth-1:0] wdata_wide;

      assign waddr_wide = WideAddrW'(waddr_i);
      assign tile_waddr = waddr_wide[TileAddrW-1:0];
      assign rrow = RowW'(WideAddrW'(raddr_any) >> TileAddrW);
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

      for (genvar r = 0; r < Rows; r++) begin : g_row_port
        localparam int unsigned Group = r / RowsPerGroup;
        logic [WideAddrW-1:0] group_raddr;
        assign group_raddr = WideAddrW'(raddr_i[Group]);
        assign row_raddr[r] = group_raddr[TileAddrW-1:0];
        assign row_re[r] = re_i[Group] && (RowW'(group_raddr >> TileAddrW) == RowW'(r));
        assign row_waddr[r] = tile_waddr;
        assign row_we[r] = we_i && (wrow == RowW'(r));
        assign row_wdata[r] = wdata_wide;
      end

      `LPW_ASSERT_STATIC(GroupsWithinRows_A, ReadGroups <= Rows)

    end else begin : g_pipe
      // Rows are split as evenly as they go, the first groups taking one
      // more row when the split is not exact.
      localparam int unsigned GroupRows = Rows / MacroGroups;
      localparam int unsigned ExtraRows = Rows % MacroGroups;

      logic [MacroGroups-1:0] group_valid;
      logic [      Width-1:0] group_rdata [MacroGroups];

      for (genvar g = 0; g < MacroGroups; g++) begin : g_group
        localparam int unsigned FirstRow = g * GroupRows + ((g < ExtraRows) ? g : ExtraRows);
        localparam int unsigned NumRows = GroupRows + ((g < ExtraRows) ? 1 : 0);
        localparam int unsigned LocalRowW = (NumRows > 1) ? $clog2(NumRows) : 1;
        localparam int unsigned Copy = g * ReadCopies / MacroGroups;

        logic                      re_q;
        logic                      we_q;
        logic                      access_q;
        logic                      valid_q;
        logic [         AddrW-1:0] raddr_q;
        logic [         AddrW-1:0] waddr_q;
        logic [         Width-1:0] wdata_q;
        logic [     WideAddrW-1:0] raddr_wide;
        logic [     WideAddrW-1:0] waddr_wide;
        logic [          RowW-1:0] rrow;
        logic [          RowW-1:0] wrow;
        logic                      group_re;
        logic [     LocalRowW-1:0] local_row_q;
        logic [         Width-1:0] rdata_q;
        logic [Cols*TileWidth-1:0] wdata_wide;
        logic [         Width-1:0] own_rdata   [NumRows];

        // GROUP REGISTERS
        // The copies of all groups have the same inputs, so they carry keep to
        // stop synthesis from merging them back into one register set.
        (* keep *)
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            re_q <= 1'b0;
            we_q <= 1'b0;
          end else begin
            re_q <= re_i[Copy];
            we_q <= we_i;
          end
        end

        // Addresses and write data load every cycle, so the caller's enables
        // do not fan out to every register of every group
        (* keep *)
        always_ff @(posedge clk_i) begin
          raddr_q <= raddr_i[Copy];
          waddr_q <= waddr_i;
          wdata_q <= wdata_i;
        end

        assign raddr_wide = WideAddrW'(raddr_q);
        assign waddr_wide = WideAddrW'(waddr_q);
        assign rrow = RowW'(raddr_wide >> TileAddrW);
        assign wrow = RowW'(waddr_wide >> TileAddrW);
        assign group_re = re_q && ((32'(rrow) - FirstRow) < NumRows);

        always_comb begin
          wdata_wide = '0;
          wdata_wide[Width-1:0] = wdata_q;
        end

        // OWN TILES
        for (genvar r = FirstRow; r < FirstRow + NumRows; r++) begin : g_own_row
          assign row_raddr[r] = raddr_wide[TileAddrW-1:0];
          assign row_re[r] = re_q && (rrow == RowW'(r));
          assign row_waddr[r] = waddr_wide[TileAddrW-1:0];
          assign row_we[r] = we_q && (wrow == RowW'(r));
          assign row_wdata[r] = wdata_wide;
          assign own_rdata[r-FirstRow] = rdata_row[r][Width-1:0];
        end

        // GROUP READ DATA
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            access_q <= 1'b0;
            valid_q  <= 1'b0;
          end else begin
            access_q <= group_re;
            valid_q  <= access_q;
          end
        end

        always_ff @(posedge clk_i) begin
          if (group_re) begin
            local_row_q <= LocalRowW'(32'(rrow) - FirstRow);
          end
          if (access_q) begin
            rdata_q <= own_rdata[local_row_q];
          end
        end

        assign group_valid[g] = valid_q;
        assign group_rdata[g] = rdata_q;
      end

      // GROUP SELECT
      if (MacroGroups > 1) begin : g_select
        logic             select_valid_q;
        logic [Width-1:0] select;
        logic [Width-1:0] select_q;

        always_comb begin
          select = '0;
          for (int g = 0; g < MacroGroups; g++) begin
            if (group_valid[g]) select = select | group_rdata[g];
          end
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            select_valid_q <= 1'b0;
          end else begin
            select_valid_q <= |group_valid;
          end
        end

        always_ff @(posedge clk_i) begin
          if (|group_valid) begin
            select_q <= select;
          end
        end

        assign rdata_array = select_q;

        `LPW_ASSERT(DataValid_A, rvalid_o == select_valid_q)
      end else begin : g_single
        assign rdata_array = group_rdata[0];

        `LPW_ASSERT(DataValid_A, rvalid_o == group_valid[0])
      end

      `LPW_ASSERT_STATIC(GroupsWithinRows_A, MacroGroups <= Rows)
      `LPW_ASSERT(OneGroupRead_A, (group_valid & (group_valid - 1'b1)) == '0)

    end

    // TILES
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;
        assign tile_wdata = row_wdata[r][c*TileWidth+:TileWidth];
        assign rdata_row[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Shape)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (row_re[r]),
                .raddr_in (row_raddr[r]),
                .rdata_out(tile_rdata),
                .wen_in   (row_we[r]),
                .waddr_in (row_waddr[r]),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (row_re[r]),
                .raddr_in (row_raddr[r]),
                .rdata_out(tile_rdata),
                .wen_in   (row_we[r]),
                .waddr_in (row_waddr[r]),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          2: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (row_re[r]),
                .raddr_in (row_raddr[r]),
                .rdata_out(tile_rdata),
                .wen_in   (row_we[r]),
                .waddr_in (row_waddr[r]),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // One row read and one row written per cycle
    `LPW_ASSERT(OneRowRead_A, (row_re & (row_re - 1'b1)) == '0)
    `LPW_ASSERT(OneRowWrite_A, (row_we & (row_we - 1'b1)) == '0)

  end

  // ASSERTIONS
  `LPW_ASSERT_STATIC(ShapeInRange_A, Shape < NumShapes)
  `LPW_ASSERT_STATIC(DepthPositive_A, Depth > 0)
  `LPW_ASSERT_STATIC(WidthPositive_A, Width > 0)
  `LPW_ASSERT_STATIC(GroupsPowerOfTwo_A, ReadGroups == (1 << GroupW))
  `LPW_ASSERT_STATIC(GroupsWithinDepth_A, (ReadGroups == 1) || (GroupW < AddrW))
  `LPW_ASSERT_STATIC(MacroGroupsPositive_A, MacroGroups > 0)
  `LPW_ASSERT_STATIC(PipelinedReadPort_A, !Pipelined || (ReadGroups == 1 && !ReadStage))
  `LPW_ASSERT_STATIC(CopiesOnlyPipelined_A, (ReadCopies == 1) || Pipelined)
  `LPW_ASSERT_STATIC(CopiesWithinGroups_A, ReadCopies <= MacroGroups)
  `LPW_ASSERT_KNOWN(EnableKnown_A, {re_i, we_i})
  `LPW_ASSERT_KNOWN(RaddrKnown_A, (re_any ? raddr_any : '0))
  `LPW_ASSERT_KNOWN(WaddrKnown_A, (we_i ? waddr_i : '0))
  `LPW_ASSERT(OneGroupReads_A, (re_i[ReadGroups-1:0] & (re_i[ReadGroups-1:0] - 1'b1)) == '0)

  for (genvar c = 1; c < ReadCopies; c++) begin : g_copy_check
    `LPW_ASSERT(CopyReadsAlike_A, re_i[c] == re_i[0])
    `LPW_ASSERT_IMPL(CopyAddressAlike_A, re_i[0], raddr_i[c] == raddr_i[0])
  end
  `LPW_ASSERT_IMPL(RaddrInRange_A, re_any, 32'(raddr_any) < Depth)
  `LPW_ASSERT_IMPL(WaddrInRange_A, we_i, 32'(waddr_i) < Depth)

  for (genvar g = 0; g < ReadGroups; g++) begin : g_group_check
    `LPW_ASSERT_IMPL(ReadInOwnGroup_A, re_i[g], (32'(raddr_i[g]) >> (AddrW - GroupW)) == g)
  end

  // Read valid exactly the latency after each read, once that many cycles
  // have passed since reset
  logic [LatencyW-1:0] since_reset_q;
  logic                settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (32'(since_reset_q) != Latency) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  assign settled = 32'(since_reset_q) == Latency;

  `LPW_ASSERT_IMPL(ReadValidLatency_A, settled, rvalid_o == $past(re_any, Latency))

endmodule
