// Lot size check by multiplying with the inverse of the odd part of the lot.
`include "lpw_assert.svh"

module lpw_lot_check (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [31:0] qty_i,
    input  logic [ 4:0] lot_shift_i,
    input  logic [31:0] lot_inv_i,
    input  logic [31:0] lot_max_i,
    output logic        valid_o,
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

  // OUTPUT AND STAGE VALIDS
  logic [2:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      valid_o <= 1'b0;
      fail_o  <= 1'b0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
      valid_o <= valid_q[2];
      fail_o  <= low_bits3_q || (prod_q > max3_q);
    end
  end

  // ASSERTIONS
  // The check is formed again from its formula. Where the entry is
  // consistent (lot_max times the odd part below 2^32, the odd part recovered
  // from lot_inv by Newton steps), a pass must leave a remainder of zero, so
  // the quotient times the lot gives the quantity back.
`ifndef SYNTHESIS
  logic [31:0] remainder_bits;
  logic [31:0] quotient;
  logic [31:0] odd_part;
  logic        consistent;
  logic        fail_expect;
  logic        remainder_zero;

  always_comb begin
    remainder_bits = qty_i & ((32'd1 << lot_shift_i) - 32'd1);
    quotient = (qty_i >> lot_shift_i) * lot_inv_i;
    odd_part = lot_inv_i;
    for (int i = 0; i < 4; i++) begin
      odd_part = odd_part * (32'd2 - lot_inv_i * odd_part);
    end
    consistent = lot_inv_i[0] && (((64'(lot_max_i) * 64'(odd_part)) >> 32) == '0);
    fail_expect = (remainder_bits != '0) || (quotient > lot_max_i);
    remainder_zero = ((64'(quotient) * 64'(odd_part)) << lot_shift_i) == 64'(qty_i);
  end

  `LPW_ASSERT_IMPL(FailAsFormula_A, valid_o, fail_o == $past(fail_expect, 4))
  `LPW_ASSERT_IMPL(PassLeavesNoRemainder_A, valid_o && !fail_o && $past(consistent, 4),
                   $past(remainder_zero, 4))
  `LPW_ASSERT_KNOWN(ValidKnown_A, valid_o)
`endif

endmodule
