// Price collar around the reference price, in ticks or as a fraction of it.
`include "lpw_assert.svh"

module lpw_collar (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            side_i,
    input  logic                     [63:0] price_i,
    input  lpw_pkg::refprice_entry_t        ref_i,
    input  lpw_pkg::collar_mode_e           mode_i,
    input  logic                     [31:0] ticks_i,
    input  logic                     [15:0] frac_i,
    output logic                            fail_o,
    output logic                            no_ref_o
);

  import lpw_pkg::*;

  localparam int unsigned ChkW = 68;

  // INPUT REGISTERS
  // The lookup registers feed the lot check and the order checks as well, so
  // the multiplier starts on copies one cycle later, and the final compare
  // gives that cycle back. |ref| is its inverse plus one when negative, so one
  // more fraction row is added at bit 0.
  logic        ref_neg;
  logic [63:0] ref_mag_q;
  logic [15:0] frac_q;
  logic [15:0] fix0_q;
  logic [63:0] price0_q;
  logic [63:0] ref0_q;
  logic        side0_q;
  logic        on0_q;
  logic        fraction0_q;
  logic        ref_valid0_q;
  logic [31:0] ticks0_q;

  assign ref_neg = ref_i.price[63];

  always_ff @(posedge clk_i) begin
    ref_mag_q    <= ref_neg ? ~ref_i.price : ref_i.price;
    frac_q       <= frac_i;
    fix0_q       <= ref_neg ? frac_i : '0;
    price0_q     <= price_i;
    ref0_q       <= ref_i.price;
    side0_q      <= side_i;
    on0_q        <= mode_i inside {COLLAR_TICKS, COLLAR_FRACTION};
    fraction0_q  <= mode_i == COLLAR_FRACTION;
    ref_valid0_q <= ref_i.valid;
    ticks0_q     <= ticks_i;
  end

  // PARTIAL PRODUCTS OF THE BAND
  logic [ 3:0][31:0] pp_q;
  logic [15:0]       fix_q;
  logic [63:0]       price1_q;
  logic [63:0]       ref1_q;
  logic              side1_q;
  logic              on1_q;
  logic              fraction1_q;
  logic              ref_valid1_q;
  logic [31:0]       ticks1_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 4; i++) begin
      pp_q[i] <= ref_mag_q[16*i+:16] * frac_q;
    end
    fix_q        <= fix0_q;
    price1_q     <= price0_q;
    ref1_q       <= ref0_q;
    side1_q      <= side0_q;
    on1_q        <= on0_q;
    fraction1_q  <= fraction0_q;
    ref_valid1_q <= ref_valid0_q;
    ticks1_q     <= ticks0_q;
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
  logic [    16:0]           low_sum;
  logic                      low_carry;
  logic [1:0][ChkW-1:0] l1a, l1b, l2a, l3a, l4a;
  logic [ChkW-1:0] sum_q, carry_q;
  logic cin_q;
  logic on2_q, ref_valid2_q;

  always_comb begin
    low_sum = {1'b0, pp_q[0][15:0]} + {1'b0, fix_q};
    if (fraction1_q) begin
      band[0]   = ChkW'(pp_q[0][31:16]);
      band[1]   = ChkW'(pp_q[1]);
      band[2]   = ChkW'(pp_q[2]) << 16;
      band[3]   = ChkW'(pp_q[3]) << 32;
      low_carry = low_sum[16];
    end else begin
      band      = '0;
      band[0]   = ChkW'(ticks1_q);
      low_carry = 1'b0;
    end
    upper = side1_q ? {{(ChkW - 64) {ref1_q[63]}}, ref1_q} : {{(ChkW - 64) {price1_q[63]}}, price1_q};
    lower = side1_q ? {{(ChkW - 64) {price1_q[63]}}, price1_q} : {{(ChkW - 64) {ref1_q[63]}}, ref1_q};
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
    on2_q        <= on1_q;
    ref_valid2_q <= ref_valid1_q;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_o   <= 1'b0;
      no_ref_o <= 1'b0;
    end else begin
      fail_o   <= on2_q && ref_valid2_q && !negative;
      no_ref_o <= on2_q && !ref_valid2_q;
    end
  end

endmodule
