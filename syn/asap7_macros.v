// Behavioural models of the ASAP7 fakeram7 and fakeregfile macros and of the
// clock gate cell.
// Yosys reads this file with -lib, so only the ports are used in elaboration.
// The platform gives no collision behaviour, so these models assume
// read-first, and a single-port macro also drives its output on a write.

module fakeram7_model #(
  parameter DEPTH = 64,
  parameter WIDTH = 32,
  parameter ADDRW = 6
) (
  input                  clk,
  input                  ce_in,
  input                  we_in,
  input      [ADDRW-1:0] addr_in,
  input      [WIDTH-1:0] wd_in,
  output reg [WIDTH-1:0] rd_out
);
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
      if (we_in) mem[addr_in] <= wd_in;
    end
  end
endmodule

module fakeregfile_model #(
  parameter DEPTH = 64,
  parameter WIDTH = 64,
  parameter ADDRW = 6
) (
  input                  rclk,
  input                  wclk,
  input                  ren_in,
  input      [ADDRW-1:0] raddr_in,
  output reg [WIDTH-1:0] rdata_out,
  input                  wen_in,
  input      [ADDRW-1:0] waddr_in,
  input      [WIDTH-1:0] wdata_in,
  input      [WIDTH-1:0] wmask_in
);
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end
endmodule

module fakeram7_64x21 (
  input           clk,
  input           ce_in,
  input           we_in,
  input  [5:0]   addr_in,
  input  [20:0]  wd_in,
  output [20:0]  rd_out
);
  fakeram7_model #(
    .DEPTH(64),
    .WIDTH(21),
    .ADDRW(6)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeram7_64x25 (
  input           clk,
  input           ce_in,
  input           we_in,
  input  [5:0]   addr_in,
  input  [24:0]  wd_in,
  output [24:0]  rd_out
);
  fakeram7_model #(
    .DEPTH(64),
    .WIDTH(25),
    .ADDRW(6)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeram7_64x28 (
  input           clk,
  input           ce_in,
  input           we_in,
  input  [5:0]   addr_in,
  input  [27:0]  wd_in,
  output [27:0]  rd_out
);
  fakeram7_model #(
    .DEPTH(64),
    .WIDTH(28),
    .ADDRW(6)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeram7_64x256 (
  input           clk,
  input           ce_in,
  input           we_in,
  input  [5:0]   addr_in,
  input  [255:0]  wd_in,
  output [255:0]  rd_out
);
  fakeram7_model #(
    .DEPTH(64),
    .WIDTH(256),
    .ADDRW(6)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeram7_128x64 (
  input           clk,
  input           ce_in,
  input           we_in,
  input  [6:0]   addr_in,
  input  [63:0]  wd_in,
  output [63:0]  rd_out
);
  fakeram7_model #(
    .DEPTH(128),
    .WIDTH(64),
    .ADDRW(7)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeram7_256x32 (
  input           clk,
  input           ce_in,
  input           we_in,
  input  [7:0]   addr_in,
  input  [31:0]  wd_in,
  output [31:0]  rd_out
);
  fakeram7_model #(
    .DEPTH(256),
    .WIDTH(32),
    .ADDRW(8)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeram7_256x34 (
  input           clk,
  input           ce_in,
  input           we_in,
  input  [7:0]   addr_in,
  input  [33:0]  wd_in,
  output [33:0]  rd_out
);
  fakeram7_model #(
    .DEPTH(256),
    .WIDTH(34),
    .ADDRW(8)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeram7_256x256 (
  input           clk,
  input           ce_in,
  input           we_in,
  input  [7:0]   addr_in,
  input  [255:0]  wd_in,
  output [255:0]  rd_out
);
  fakeram7_model #(
    .DEPTH(256),
    .WIDTH(256),
    .ADDRW(8)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeram7_2048x39 (
  input           clk,
  input           ce_in,
  input           we_in,
  input  [10:0]   addr_in,
  input  [38:0]  wd_in,
  output [38:0]  rd_out
);
  fakeram7_model #(
    .DEPTH(2048),
    .WIDTH(39),
    .ADDRW(11)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule

module fakeregfile_32x46 (
  input           rclk,
  input           wclk,
  input           ren_in,
  input  [4:0]   raddr_in,
  output [45:0]  rdata_out,
  input           wen_in,
  input  [4:0]   waddr_in,
  input  [45:0]  wdata_in,
  input  [45:0]  wmask_in
);
  fakeregfile_model #(
    .DEPTH(32),
    .WIDTH(46),
    .ADDRW(5)
  ) u_model (
    .rclk     (rclk),
    .wclk     (wclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_64x64 (
  input           rclk,
  input           wclk,
  input           ren_in,
  input  [5:0]   raddr_in,
  output [63:0]  rdata_out,
  input           wen_in,
  input  [5:0]   waddr_in,
  input  [63:0]  wdata_in,
  input  [63:0]  wmask_in
);
  fakeregfile_model #(
    .DEPTH(64),
    .WIDTH(64),
    .ADDRW(6)
  ) u_model (
    .rclk     (rclk),
    .wclk     (wclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_128x64 (
  input           rclk,
  input           wclk,
  input           ren_in,
  input  [6:0]   raddr_in,
  output [63:0]  rdata_out,
  input           wen_in,
  input  [6:0]   waddr_in,
  input  [63:0]  wdata_in,
  input  [63:0]  wmask_in
);
  fakeregfile_model #(
    .DEPTH(128),
    .WIDTH(64),
    .ADDRW(7)
  ) u_model (
    .rclk     (rclk),
    .wclk     (wclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );
endmodule

// The enable is latched while the clock is low, so the gated clock has no
// glitch.
module ICGx1_ASAP7_75t_R (
  input  CLK,
  input  ENA,
  input  SE,
  output GCLK
);
  reg enable_latch;

  /* verilator lint_off LATCH */
  always @(CLK or ENA or SE) begin
    if (!CLK) enable_latch = ENA | SE;
  end
  /* verilator lint_on LATCH */

  assign GCLK = CLK & enable_latch;
endmodule
