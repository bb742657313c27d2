// Single-port RAM wrapper.
`include "lpw_assert.svh"

module lpw_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit Pipelined = 1'b0,  // registered macro groups, read data after ram_read_latency
    parameter int unsigned MacroGroups = 1,  // register sets of a pipelined array
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o,
    output logic             rvalid_o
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

  localparam int unsigned PipelinedLatency = lpw_pkg::ram_read_latency(MacroGroups);
  localparam int unsigned Latency = Pipelined ? PipelinedLatency : 1;
  localparam int unsigned LatencyW = $clog2(Latency + 1);

  logic read;
  assign read = req_i && !we_i;

  // READ VALID
  logic [Latency-1:0] rvalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= '0;
    end else begin
      rvalid_q <= Latency'({rvalid_q, read});
    end
  end

  assign rvalid_o = rvalid_q[Latency-1];

  if (!UseMacro) begin : g_flops

    logic [Width-1:0] mem_q[Depth];

    if (!Pipelined) begin : g_port
      logic [Width-1:0] rdata_q;

      always_ff @(posedge clk_i) begin
        if (req_i && we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (read) begin
          rdata_q <= mem_q[addr_i];
        end
      end

      assign rdata_o = rdata_q;

    end else begin : g_pipe
      // One register set stands for every macro group. The stages are those
      // of the macro build, so the latency is the same at every depth.
      logic             req_q;
      logic             we_q;
      logic             access_q;
      logic             group_valid_q;
      logic [AddrW-1:0] addr_q;
      logic [Width-1:0] wdata_q;
      logic [Width-1:0] array_q;
      logic [Width-1:0] group_rdata_q;

      // INPUT REGISTERS
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          req_q         <= 1'b0;
          we_q          <= 1'b0;
          access_q      <= 1'b0;
          group_valid_q <= 1'b0;
        end else begin
          req_q         <= req_i;
          we_q          <= we_i;
          access_q      <= req_q && !we_q;
          group_valid_q <= access_q;
        end
      end

      always_ff @(posedge clk_i) begin
        if (req_i) begin
          addr_q <= addr_i;
        end
        if (req_i && we_i) begin
          wdata_q <= wdata_i;
        end
      end

      // ARRAY ACCESS
      always_ff @(posedge clk_i) begin
        if (req_q && we_q) begin
          mem_q[addr_q] <= wdata_q;
        end
        if (req_q && !we_q) begin
          array_q <= mem_q[addr_q];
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

        assign rdata_o = select_q;

        `LPW_ASSERT(DataValid_A, rvalid_o == select_valid_q)
      end else begin : g_single
        assign rdata_o = group_rdata_q;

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
    logic [          Rows-1:0] row_ce;
    logic [          Rows-1:0] row_we;
    logic [     TileAddrW-1:0] row_addr [Rows];
    logic [Cols*TileWidth-1:0] row_wdata[Rows];
    logic [Cols*TileWidth-1:0] rdata_row[Rows];

    if (!Pipelined) begin : g_port
      logic [     WideAddrW-1:0] addr_wide;
      logic [     TileAddrW-1:0] tile_addr;
      logic [          RowW-1:0] row;
      logic [          RowW-1:0] row_q;
      logic [Cols*TileWidth-1:0] wdata_wide;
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
        if (read) begin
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

      for (genvar r = 0; r < Rows; r++) begin : g_row_port
        assign row_ce[r] = req_i && (row == RowW'(r));
        assign row_we[r] = we_i;
        assign row_addr[r] = tile_addr;
        assign row_wdata[r] = wdata_wide;
      end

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

        logic                      req_q;
        logic                      we_q;
        logic                      access_q;
        logic                      valid_q;
        logic [         AddrW-1:0] addr_q;
        logic [         Width-1:0] wdata_q;
        logic [     WideAddrW-1:0] addr_wide;
        logic [          RowW-1:0] row;
        logic                      group_read;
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
            req_q <= 1'b0;
            we_q  <= 1'b0;
          end else begin
            req_q <= req_i;
            we_q  <= we_i;
          end
        end

        // Address and write data load every cycle, so the caller's enables
        // do not fan out to every register of every group
        (* keep *)
        always_ff @(posedge clk_i) begin
          addr_q  <= addr_i;
          wdata_q <= wdata_i;
        end

        assign addr_wide = WideAddrW'(addr_q);
        assign row = RowW'(addr_wide >> TileAddrW);
        assign group_read = req_q && !we_q && ((32'(row) - FirstRow) < NumRows);

        always_comb begin
          wdata_wide = '0;
          wdata_wide[Width-1:0] = wdata_q;
        end

        // OWN TILES
        for (genvar r = FirstRow; r < FirstRow + NumRows; r++) begin : g_own_row
          assign row_ce[r] = req_q && (row == RowW'(r));
          assign row_we[r] = we_q;
          assign row_addr[r] = addr_wide[TileAddrW-1:0];
          assign row_wdata[r] = wdata_wide;
          assign own_rdata[r-FirstRow] = rdata_row[r][Width-1:0];
        end

        // GROUP READ DATA
        // Macro outputs also change on writes, so only reads load the register
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            access_q <= 1'b0;
            valid_q  <= 1'b0;
          end else begin
            access_q <= group_read;
            valid_q  <= access_q;
          end
        end

        always_ff @(posedge clk_i) begin
          if (group_read) begin
            local_row_q <= LocalRowW'(32'(row) - FirstRow);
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

        assign rdata_o = select_q;

        `LPW_ASSERT(DataValid_A, rvalid_o == select_valid_q)
      end else begin : g_single
        assign rdata_o = group_rdata[0];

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
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (row_we[r]),
                .addr_in(row_addr[r]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (row_we[r]),
                .addr_in(row_addr[r]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (row_we[r]),
                .addr_in(row_addr[r]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (row_we[r]),
                .addr_in(row_addr[r]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (row_we[r]),
                .addr_in(row_addr[r]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (row_we[r]),
                .addr_in(row_addr[r]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (row_we[r]),
                .addr_in(row_addr[r]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (row_we[r]),
                .addr_in(row_addr[r]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          8: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (row_we[r]),
                .addr_in(row_addr[r]),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // One row accessed per cycle
    `LPW_ASSERT(OneRowAccess_A, (row_ce & (row_ce - 1'b1)) == '0)

  end

  // ASSERTIONS
  `LPW_ASSERT_STATIC(ShapeInRange_A, Shape < NumShapes)
  `LPW_ASSERT_STATIC(DepthPositive_A, Depth > 0)
  `LPW_ASSERT_STATIC(WidthPositive_A, Width > 0)
  `LPW_ASSERT_STATIC(MacroGroupsPositive_A, MacroGroups > 0)
  `LPW_ASSERT_KNOWN(ReqKnown_A, req_i)
  `LPW_ASSERT_KNOWN(AddrKnown_A, (req_i ? {we_i, addr_i} : '0))
  `LPW_ASSERT_IMPL(AddrInRange_A, req_i, 32'(addr_i) < Depth)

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

  `LPW_ASSERT_IMPL(ReadValidLatency_A, settled, rvalid_o == $past(read, Latency))

endmodule
