// Clock gate for a group of flops that are written together.
`include "lpw_assert.svh"

// The macro build uses the platform's integrated clock gate. The behavioural
// model latches the enable while the clock is low, as that cell does, so the
// gated clock has no glitch.
module lpw_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

`ifdef LPW_ASAP7_MACROS
  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk_i),
      .ENA (enable_i),
      .SE  (test_enable_i),
      .GCLK(clk_o)
  );
`else
  logic enable_latch;

  always_latch begin
    if (!clk_i) begin
      enable_latch = enable_i || test_enable_i;
    end
  end

  assign clk_o = clk_i && enable_latch;
`endif

  // ASSERTIONS
  `LPW_ASSERT_KNOWN_AT(EnableKnown_A, {enable_i, test_enable_i}, clk_i, 1'b1)

endmodule
