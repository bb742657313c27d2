// Notional magnitude |price| x quantity from 16x16 partial products.
`include "lpw_assert.svh"

module lpw_notional #(
    localparam int unsigned ProdW = 96
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [63:0] price_i,
    input  logic [31:0] qty_i,
    output logic        valid_o,
    output logic [63:0] mag_o,
    output logic        mag_big_o,
    output logic        negative_o
);

  import lpw_pkg::*;

  localparam int unsigned PriceChunks = 4;
  localparam int unsigned QtyChunks = 2;
  localparam int unsigned Rows = PriceChunks * QtyChunks + 1;
  localparam int unsigned Delay = 4;  // stages behind the operand registers
  localparam int unsigned Latency = Delay + 1;

  // OPERAND REGISTERS
  // The header register fans out to every unit, so the multiplier starts on
  // copies of its operands one cycle later, and the final add gives that
  // cycle back. The magnitude of a negative price is its inverse plus one, so
  // the extra quantity row stands for the plus one.
  logic        sign;
  logic [63:0] price_inv;
  logic [63:0] price_q;
  logic [31:0] qty_q;
  logic        sign_in_q;

  assign sign = price_i[63] && (qty_i != '0);
  assign price_inv = sign ? ~price_i : price_i;

  always_ff @(posedge clk_i) begin
    price_q   <= price_inv;
    qty_q     <= qty_i;
    sign_in_q <= sign;
  end

  // PARTIAL PRODUCTS
  logic [PriceChunks-1:0][QtyChunks-1:0][31:0] pp_d;
  logic [PriceChunks-1:0][QtyChunks-1:0][31:0] pp_q;
  logic [           31:0]                      fix_q;

  always_comb begin
    for (int i = 0; i < PriceChunks; i++) begin
      for (int j = 0; j < QtyChunks; j++) begin
        pp_d[i][j] = price_q[16*i+:16] * qty_q[16*j+:16];
      end
    end
  end

  // CARRY-SAVE REDUCTION
  function automatic logic [1:0][ProdW-1:0] csa(
      input logic [ProdW-1:0] a, input logic [ProdW-1:0] b, input logic [ProdW-1:0] c);
    logic [1:0][ProdW-1:0] r;
    r[0] = a ^ b ^ c;
    r[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return r;
  endfunction

  logic [Rows-1:0][ProdW-1:0] rows;
  logic [1:0][ProdW-1:0] l1a, l1b, l1c, l2a, l2b, l3a, l4a;
  logic [ProdW-1:0] sum_d, carry_d, sum_q, carry_q;

  always_comb begin
    for (int i = 0; i < PriceChunks; i++) begin
      for (int j = 0; j < QtyChunks; j++) begin
        rows[i*QtyChunks+j] = ProdW'(pp_q[i][j]) << (16 * (i + j));
      end
    end
    rows[Rows-1] = ProdW'(fix_q);
    l1a = csa(rows[0], rows[1], rows[2]);
    l1b = csa(rows[3], rows[4], rows[5]);
    l1c = csa(rows[6], rows[7], rows[8]);
    l2a = csa(l1a[0], l1a[1], l1b[0]);
    l2b = csa(l1b[1], l1c[0], l1c[1]);
    l3a = csa(l2a[0], l2a[1], l2b[0]);
    l4a = csa(l3a[0], l3a[1], l2b[1]);
    sum_d = l4a[0];
    carry_d = l4a[1];
  end

  // FINAL ADD, LOW WORD FIRST
  // Bits 95:64 only decide whether the product reaches 2^63, so their sum is
  // never formed. A sum a + b is zero exactly when a ^ b equals (a | b) << 1,
  // and a + b + 1 is zero exactly when a ^ b is all ones, so both tests run
  // beside the add of bits 63:32 and its carry picks one.
  logic [32:0] lo_d, mid_d;
  logic [31:0] lo_q;
  logic lo_carry_q;
  logic [ProdW-1:32] sum2_q, carry2_q;
  logic [31:0] hi_xor;
  logic hi_zero, hi_zero_carry;
  logic [Delay-1:0] sign_q;

  assign lo_d          = {1'b0, sum_q[31:0]} + {1'b0, carry_q[31:0]};
  assign mid_d         = {1'b0, sum2_q[63:32]} + {1'b0, carry2_q[63:32]} + 33'(lo_carry_q);
  assign hi_xor        = sum2_q[95:64] ^ carry2_q[95:64];
  assign hi_zero       = hi_xor == ((sum2_q[95:64] | carry2_q[95:64]) << 1);
  assign hi_zero_carry = &hi_xor;

  always_ff @(posedge clk_i) begin
    pp_q       <= pp_d;
    fix_q      <= sign_in_q ? qty_q : '0;
    sum_q      <= sum_d;
    carry_q    <= carry_d;
    lo_q       <= lo_d[31:0];
    lo_carry_q <= lo_d[32];
    sum2_q     <= sum_q[ProdW-1:32];
    carry2_q   <= carry_q[ProdW-1:32];
    mag_o      <= {mid_d[31:0], lo_q};
    mag_big_o  <= mid_d[31] || !(mid_d[32] ? hi_zero_carry : hi_zero);
  end

  // SIGN AND STAGE VALIDS
  logic [Delay-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      valid_o    <= 1'b0;
      sign_q     <= '0;
      negative_o <= 1'b0;
    end else begin
      valid_q    <= {valid_q[Delay-2:0], valid_i};
      valid_o    <= valid_q[Delay-1];
      sign_q     <= {sign_q[Delay-2:0], sign};
      negative_o <= sign_q[Delay-1];
    end
  end

  // ASSERTIONS
  // The whole product is formed again, so the magnitude must be exact below
  // 2^63 and flagged from 2^63 up, the limit at which both signs saturate.
`ifndef SYNTHESIS
  logic [63:0] price_abs;
  logic [95:0] product;
  logic        product_big;
  logic        negative_expect;

  always_comb begin
    price_abs       = price_i[63] ? -price_i : price_i;
    product         = 96'(price_abs) * 96'(qty_i);
    product_big     = product[95:63] != '0;
    negative_expect = price_i[63] && (qty_i != '0);
  end

  `LPW_ASSERT_IMPL(BigOnlyFromLimit_A, valid_o, mag_big_o == $past(product_big, Latency))
  `LPW_ASSERT_IMPL(MagnitudeExact_A, valid_o && !mag_big_o, mag_o == $past(product[63:0], Latency))
  `LPW_ASSERT_IMPL(NegativeAsInputs_A, valid_o, negative_o == $past(negative_expect, Latency))
  `LPW_COVER(SaturatedPositive_C, valid_o && mag_big_o && !negative_o)
  `LPW_COVER(SaturatedNegative_C, valid_o && mag_big_o && negative_o)
  `LPW_ASSERT_KNOWN(ValidKnown_A, valid_o)
`endif

endmodule
