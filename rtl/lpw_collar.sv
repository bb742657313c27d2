// Price collar around the reference price, in ticks or as a fraction of it.
`include "lpw_assert.svh"

module lpw_collar (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  logic                            side_i,
    input  logic                     [63:0] price_i,
    input  lpw_pkg::refprice_entry_t        ref_i,
    input  lpw_pkg::collar_mode_e           mode_i,
    input  logic                     [31:0] ticks_i,
    input  logic                     [15:0] frac_i,
    output logic                            valid_o,
    output logic                            fail_o,
    output logic                            no_ref_o
);

  import lpw_pkg::*;

  localparam int unsigned ChkW = 68;

  // Fields that both register stages carry toward the compare
  typedef struct packed {
    logic        side;
    logic        on;         // collar checked in ticks or as a fraction
    logic        fraction;
    logic        ref_valid;
    logic [63:0] price;
    logic [63:0] ref_price;
    logic [31:0] ticks;
    logic [15:0] fix;        // fraction row that completes |ref| of a negative price
  } stage_t;

  // INPUT REGISTERS
  // The lookup registers feed the lot check and the order checks as well, so
  // the multiplier starts on copies one cycle later, and the final compare
  // gives that cycle back. |ref| is its inverse plus one when negative, so one
  // more fraction row is added at bit 0.
  logic          ref_neg;
  logic   [63:0] ref_mag_q;
  logic   [15:0] frac_q;
  stage_t        stage0_d;
  stage_t        stage0_q;

  assign ref_neg = ref_i.price[63];

  always_comb begin
    stage0_d.side      = side_i;
    stage0_d.on        = mode_i inside {COLLAR_TICKS, COLLAR_FRACTION};
    stage0_d.fraction  = mode_i == COLLAR_FRACTION;
    stage0_d.ref_valid = ref_i.valid;
    stage0_d.price     = price_i;
    stage0_d.ref_price = ref_i.price;
    stage0_d.ticks     = ticks_i;
    stage0_d.fix       = ref_neg ? frac_i : '0;
  end

  always_ff @(posedge clk_i) begin
    ref_mag_q <= ref_neg ? ~ref_i.price : ref_i.price;
    frac_q    <= frac_i;
    stage0_q  <= stage0_d;
  end

  // PARTIAL PRODUCTS OF THE BAND
  logic   [3:0][31:0] pp_q;
  stage_t             stage1_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 4; i++) begin
      pp_q[i] <= ref_mag_q[16*i+:16] * frac_q;
    end
    stage1_q <= stage0_q;
  end

  // CARRY-SAVE FORM
  // A buy fails when price - ref - band - 1 >= 0 and a sell when
  // ref - band - price - 1 >= 0. The band is the sum of four rows plus the
  // carry out of bit 15, and each negated row costs one, hence the constant.
  function automatic logic [1:0][ChkW-1:0] csa(input logic [ChkW-1:0] a, input logic [ChkW-1:0] b,
                                               input logic [ChkW-1:0] c);
    logic [1:0][ChkW-1:0] r;
    r[0] = a ^ b ^ c;
    r[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return r;
  endfunction

  logic [     3:0][ChkW-1:0] band;
  logic [ChkW-1:0]           upper;
  logic [ChkW-1:0]           lower;
  logic [ChkW-1:0]           price_wide;
  logic [ChkW-1:0]           ref_wide;
  logic [    16:0]           low_sum;
  logic                      low_carry;
  logic [1:0][ChkW-1:0] l1a, l1b, l2a, l3a, l4a;
  logic [ChkW-1:0] sum_q, carry_q;
  logic cin_q;
  logic on2_q, ref_valid2_q;

  always_comb begin
    low_sum = {1'b0, pp_q[0][15:0]} + {1'b0, stage1_q.fix};
    if (stage1_q.fraction) begin
      band[0]   = ChkW'(pp_q[0][31:16]);
      band[1]   = ChkW'(pp_q[1]);
      band[2]   = ChkW'(pp_q[2]) << 16;
      band[3]   = ChkW'(pp_q[3]) << 32;
      low_carry = low_sum[16];
    end else begin
      band      = '0;
      band[0]   = ChkW'(stage1_q.ticks);
      low_carry = 1'b0;
    end
    price_wide = {{(ChkW - 64) {stage1_q.price[63]}}, stage1_q.price};
    ref_wide = {{(ChkW - 64) {stage1_q.ref_price[63]}}, stage1_q.ref_price};
    upper = stage1_q.side ? ref_wide : price_wide;
    lower = stage1_q.side ? price_wide : ref_wide;
    l1a = csa(upper, ~lower, ~band[0]);
    l1b = csa(~band[1], ~band[2], ~band[3]);
    l2a = csa(l1a[0], l1a[1], l1b[0]);
    l3a = csa(l2a[0], l2a[1], l1b[1]);
    l4a = csa(l3a[0], l3a[1], ChkW'(3));
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^low_sum[15:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    sum_q        <= l4a[0];
    carry_q      <= l4a[1];
    cin_q        <= !low_carry;
    on2_q        <= stage1_q.on;
    ref_valid2_q <= stage1_q.ref_valid;
  end

  // FINAL ADD
  // Only the sign of the 68-bit sum is needed. The high half is added for
  // both carries beside the low half, and the low carry picks one.
  localparam int unsigned LoW = ChkW / 2;
  logic [LoW:0] lo_d;
  logic [LoW-1:0] hi_d, hi_carry_d;
  logic negative;

  assign lo_d = {1'b0, sum_q[LoW-1:0]} + {1'b0, carry_q[LoW-1:0]} + (LoW + 1)'(cin_q);
  assign hi_d = sum_q[ChkW-1:LoW] + carry_q[ChkW-1:LoW];
  assign hi_carry_d = sum_q[ChkW-1:LoW] + carry_q[ChkW-1:LoW] + LoW'(1);
  assign negative = lo_d[LoW] ? hi_carry_d[LoW-1] : hi_d[LoW-1];

  // OUTPUT AND STAGE VALIDS
  logic [2:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      valid_o  <= 1'b0;
      fail_o   <= 1'b0;
      no_ref_o <= 1'b0;
    end else begin
      valid_q  <= {valid_q[1:0], valid_i};
      valid_o  <= valid_q[2];
      fail_o   <= on2_q && ref_valid2_q && !negative;
      no_ref_o <= on2_q && !ref_valid2_q;
    end
  end

  // ASSERTIONS
  // The band and both compares are formed again in plain arithmetic on the
  // inputs, and the outputs must match them four cycles later.
`ifndef SYNTHESIS
  logic               on_expect;
  logic        [63:0] ref_abs;
  logic        [63:0] band_fraction;
  logic signed [66:0] band_expect;
  logic signed [66:0] price_expect;
  logic signed [66:0] ref_expect;
  logic               fail_expect;
  logic               no_ref_expect;

  always_comb begin
    on_expect = (mode_i == COLLAR_TICKS) || (mode_i == COLLAR_FRACTION);
    ref_abs = ref_neg ? -ref_i.price : ref_i.price;
    band_fraction = 64'((80'(ref_abs) * 80'(frac_i)) >> 16);
    band_expect = (mode_i == COLLAR_FRACTION) ? {3'b000, band_fraction} : {35'd0, ticks_i};
    price_expect = {{3{price_i[63]}}, price_i};
    ref_expect = {{3{ref_i.price[63]}}, ref_i.price};
    fail_expect = on_expect && ref_i.valid &&
        (side_i ? (price_expect < ref_expect - band_expect) : (price_expect > ref_expect + band_expect));
    no_ref_expect = on_expect && !ref_i.valid;
  end

  `LPW_ASSERT_IMPL(FailAsBand_A, valid_o, fail_o == $past(fail_expect, 4))
  `LPW_ASSERT_IMPL(NoRefAsMode_A, valid_o, no_ref_o == $past(no_ref_expect, 4))
  `LPW_ASSERT(FailNeedsReference_A, !(fail_o && no_ref_o))
  `LPW_ASSERT_KNOWN(ValidKnown_A, valid_o)
`endif

endmodule
