// Lot size check by multiplying with the inverse of the odd part of the lot.
`include "lpw_assert.svh"

module lpw_lot_check (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] qty_i,
    input  logic [ 4:0] lot_shift_i,
    input  logic [31:0] lot_inv_i,
    input  logic [31:0] lot_max_i,
    output logic        fail_o
);

  // SHIFT
  logic [31:0] shifted_q;
  logic        low_bits_q;
  logic [31:0] inv_q;
  logic [31:0] max1_q;

  always_ff @(posedge clk_i) begin
    shifted_q  <= qty_i >> lot_shift_i;
    low_bits_q <= (qty_i & ((32'd1 << lot_shift_i) - 32'd1)) != '0;
    inv_q      <= lot_inv_i;
    max1_q     <= lot_max_i;
  end

  // PARTIAL PRODUCTS
  // Only the low 32 bits of the product are needed.
  logic [31:0] ll_q;
  logic [15:0] hl_q;
  logic [15:0] lh_q;
  logic        low_bits2_q;
  logic [31:0] max2_q;

  always_ff @(posedge clk_i) begin
    ll_q        <= shifted_q[15:0] * inv_q[15:0];
    hl_q        <= shifted_q[31:16] * inv_q[15:0];
    lh_q        <= shifted_q[15:0] * inv_q[31:16];
    low_bits2_q <= low_bits_q;
    max2_q      <= max1_q;
  end

  // SUM AND COMPARE
  logic [31:0] prod_q;
  logic        low_bits3_q;
  logic [31:0] max3_q;

  always_ff @(posedge clk_i) begin
    prod_q      <= ll_q + {hl_q, 16'd0} + {lh_q, 16'd0};
    low_bits3_q <= low_bits2_q;
    max3_q      <= max2_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_o <= 1'b0;
    end else begin
      fail_o <= low_bits3_q || (prod_q > max3_q);
    end
  end

endmodule
