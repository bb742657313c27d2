// Unit testbench of the notional, lot and collar units against plain wide arithmetic.
`include "lpw_assert.svh"

module tb_lpw_check_units;

  import lpw_pkg::*;

  localparam longint NotionalLatency = 5;
  localparam longint CheckLatency = 4;  // lot and collar
  localparam logic [127:0] Limit = 128'(1) << 63;

  // CLOCK AND UNITS
  logic clk_i = 1'b0;
  logic rst_ni;
  always #1 clk_i = !clk_i;

  logic                   n_valid_i;
  logic            [63:0] n_price_i;
  logic            [31:0] n_qty_i;
  logic                   n_valid_o;
  logic            [63:0] n_mag_o;
  logic                   n_big_o;
  logic                   n_negative_o;

  logic                   l_valid_i;
  logic            [31:0] l_qty_i;
  logic            [ 4:0] l_shift_i;
  logic            [31:0] l_inv_i;
  logic            [31:0] l_max_i;
  logic                   l_valid_o;
  logic                   l_fail_o;

  logic                   c_valid_i;
  logic                   c_side_i;
  logic            [63:0] c_price_i;
  refprice_entry_t        c_ref_i;
  collar_mode_e           c_mode_i;
  logic            [31:0] c_ticks_i;
  logic            [15:0] c_frac_i;
  logic                   c_valid_o;
  logic                   c_fail_o;
  logic                   c_no_ref_o;

  lpw_notional u_notional (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (n_valid_i),
      .price_i   (n_price_i),
      .qty_i     (n_qty_i),
      .valid_o   (n_valid_o),
      .mag_o     (n_mag_o),
      .mag_big_o (n_big_o),
      .negative_o(n_negative_o)
  );

  lpw_lot_check u_lot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (l_valid_i),
      .qty_i      (l_qty_i),
      .lot_shift_i(l_shift_i),
      .lot_inv_i  (l_inv_i),
      .lot_max_i  (l_max_i),
      .valid_o    (l_valid_o),
      .fail_o     (l_fail_o)
  );

  lpw_collar u_collar (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (c_valid_i),
      .side_i  (c_side_i),
      .price_i (c_price_i),
      .ref_i   (c_ref_i),
      .mode_i  (c_mode_i),
      .ticks_i (c_ticks_i),
      .frac_i  (c_frac_i),
      .valid_o (c_valid_o),
      .fail_o  (c_fail_o),
      .no_ref_o(c_no_ref_o)
  );

  // EXPECTED RESULTS
  typedef struct {
    longint      cycle;
    logic        big;
    logic [63:0] mag;
    logic        negative;
  } notional_t;

  typedef struct {
    longint cycle;
    logic   fail;
  } lot_t;

  typedef struct {
    longint cycle;
    logic   fail;
    logic   no_ref;
  } collar_t;

  notional_t notional_q[$];
  lot_t      lot_q     [$];
  collar_t   collar_q  [$];

  longint    cycle = 0;
  int        errors = 0;
  int        seed;
  int        cycles;

  // corners that must be reached
  int        at_limit_below = 0;  // product 2^63 - 1
  int        at_limit = 0;  // product exactly 2^63
  int        saturated_pos = 0;
  int        saturated_neg = 0;
  int        lot_pass = 0;
  int        lot_fail = 0;
  int        lot_near_miss = 0;  // a multiple of the lot plus or minus one
  int        collar_edge = 0;  // price exactly on the band
  int        collar_fail_buy = 0;
  int        collar_fail_sell = 0;
  int        collar_neg_fraction = 0;  // fraction band on a negative reference

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endtask

  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  // NOTIONAL STIMULUS
  function automatic notional_t notional_expect(logic [63:0] price, logic [31:0] qty);
    notional_t e;
    logic [ 63:0] magnitude;
    logic [127:0] product;
    magnitude = price[63] ? -price : price;
    product = magnitude * 128'(qty);
    e.cycle = cycle + NotionalLatency;
    e.big = product >= Limit;
    e.mag = product[63:0];
    e.negative = price[63] && (qty != '0);
    return e;
  endfunction

  task automatic drive_notional();
    logic [63:0] magnitude;
    logic [31:0] qty;
    logic        negative;
    logic [127:0] product;
    n_valid_i = ($urandom % 8) != 0;
    negative = 1'($urandom);
    case ($urandom % 6)
      0: begin  // product next to 2^63
        qty = $urandom | 32'd1;
        magnitude = 64'(Limit / 128'(qty)) + 64'($urandom % 3) - 64'd1;
      end
      1: begin
        qty = 32'd1;
        magnitude = 64'h7FFF_FFFF_FFFF_FFFF + 64'($urandom % 2);
      end
      2: begin
        qty = $urandom;
        magnitude = 64'($urandom);
      end
      3: begin
        qty = ($urandom % 4 == 0) ? 32'd0 : $urandom;
        magnitude = rand64() >> ($urandom % 64);
      end
      4: begin
        qty = 32'hFFFF_FFFF;
        magnitude = rand64() >> (30 + $urandom % 6);
      end
      default: begin
        qty = $urandom % 1000;
        magnitude = 64'($urandom % 100000);
      end
    endcase
    // -2^63 is the one magnitude without a positive twin
    if (magnitude[63] && magnitude != 64'h8000_0000_0000_0000) magnitude = magnitude >> 1;
    if (magnitude == 64'h8000_0000_0000_0000) negative = 1'b1;
    n_price_i = negative ? -magnitude : magnitude;
    n_qty_i = qty;
    if (n_valid_i) begin
      notional_q.push_back(notional_expect(n_price_i, n_qty_i));
      product = 128'(magnitude) * 128'(qty);
      if (product == Limit - 1) at_limit_below++;
      if (product == Limit) at_limit++;
      if (product > Limit && !negative) saturated_pos++;
      if (product > Limit && negative) saturated_neg++;
    end
  endtask

  // LOT STIMULUS
  // The inverse is found by Newton steps and the bound by a divide, both
  // written here apart from the design.
  function automatic logic [31:0] inverse_of(logic [31:0] odd);
    logic [31:0] x;
    x = odd;
    for (int i = 0; i < 5; i++) x = x * (32'd2 - odd * x);
    return x;
  endfunction

  task automatic drive_lot();
    logic [31:0] odd;
    logic [ 4:0] shift;
    logic [31:0] lot;
    logic [31:0] qty;
    logic        consistent;
    logic        near_miss;
    logic        expect_fail;
    lot_t        e;
    l_valid_i = ($urandom % 8) != 0;
    shift = 5'($urandom % 12);
    case ($urandom % 4)
      0: odd = 32'd1;
      1: odd = ($urandom % 64) | 32'd1;
      2: odd = ($urandom % 100000) | 32'd1;
      default: odd = ($urandom >> shift) | 32'd1;
    endcase
    lot = odd << shift;
    near_miss = 1'b0;
    case ($urandom % 5)
      0: qty = lot * ($urandom % (32'hFFFF_FFFF / lot + 1));
      1: begin
        qty = lot * (1 + $urandom % (32'hFFFF_FFFF / lot));
        qty = qty + (($urandom % 2 == 0) ? 32'd1 : -32'd1);
        near_miss = 1'b1;
      end
      2: qty = $urandom;
      3: qty = 32'hFFFF_FFFF - ($urandom % 4);
      default: qty = $urandom % 4096;
    endcase
    consistent = ($urandom % 8) != 0;
    l_shift_i = shift;
    l_qty_i = qty;
    if (consistent) begin
      l_inv_i = inverse_of(odd);
      l_max_i = 32'hFFFF_FFFF / odd;
      expect_fail = (qty % lot) != 0;
    end else begin
      // an entry software got wrong still follows the formula of the specification
      l_inv_i = $urandom;
      l_max_i = $urandom;
      expect_fail = ((qty & ((32'd1 << shift) - 32'd1)) != '0) ||
          (32'((qty >> shift) * l_inv_i) > l_max_i);
    end
    if (l_valid_i) begin
      e.cycle = cycle + CheckLatency;
      e.fail  = expect_fail;
      lot_q.push_back(e);
      if (expect_fail) lot_fail++;
      else lot_pass++;
      if (near_miss && consistent && lot > 1) lot_near_miss++;
    end
  endtask

  // COLLAR STIMULUS
  task automatic drive_collar();
    logic signed [127:0] reference;
    logic signed [127:0] band;
    logic signed [127:0] price;
    logic        [ 63:0] magnitude;
    logic                on;
    collar_t             e;
    c_valid_i = ($urandom % 8) != 0;
    c_side_i = 1'($urandom);
    c_mode_i = collar_mode_e'($urandom % 4);
    c_ref_i.valid = ($urandom % 8) != 0;
    case ($urandom % 5)
      0: c_ref_i.price = rand64();
      1: c_ref_i.price = 64'h8000_0000_0000_0000 + 64'($urandom % 4);
      2: c_ref_i.price = 64'h7FFF_FFFF_FFFF_FFFF - 64'($urandom % 4);
      3: c_ref_i.price = -64'($urandom % 100000);
      default: c_ref_i.price = 64'($urandom % 100000);
    endcase
    case ($urandom % 4)
      0: c_frac_i = 16'hFFFF;
      1: c_frac_i = 16'($urandom % 8);
      default: c_frac_i = 16'($urandom);
    endcase
    c_ticks_i = ($urandom % 4 == 0) ? 32'hFFFF_FFFF : $urandom % 5000;

    reference = 128'($signed(c_ref_i.price));
    magnitude = c_ref_i.price[63] ? -c_ref_i.price : c_ref_i.price;
    band = (c_mode_i == COLLAR_TICKS) ? 128'(c_ticks_i) : 128'((magnitude * 128'(c_frac_i)) >> 16);
    case ($urandom % 6)
      0: price = reference + band;
      1: price = reference + band + 1;
      2: price = reference - band;
      3: price = reference - band - 1;
      4: price = reference + 128'($signed(64'($urandom) - 64'h8000_0000));
      default: price = 128'($signed(rand64()));
    endcase
    if (price > 128'($signed(64'h7FFF_FFFF_FFFF_FFFF)) ||
        price < 128'($signed(64'h8000_0000_0000_0000))) begin
      price = 128'($signed(rand64()));
    end
    c_price_i = price[63:0];

    on = (c_mode_i == COLLAR_TICKS) || (c_mode_i == COLLAR_FRACTION);
    e.cycle = cycle + CheckLatency;
    e.fail = on && c_ref_i.valid && (c_side_i ? (price < reference - band) : (price > reference + band));
    e.no_ref = on && !c_ref_i.valid;
    if (c_valid_i) begin
      collar_q.push_back(e);
      if (on && c_ref_i.valid && (price == reference + band || price == reference - band)) begin
        collar_edge++;
      end
      if (e.fail && !c_side_i) collar_fail_buy++;
      if (e.fail && c_side_i) collar_fail_sell++;
      if (e.fail && c_mode_i == COLLAR_FRACTION && c_ref_i.price[63]) collar_neg_fraction++;
    end
  endtask

  // CHECKS
  task automatic check_outputs();
    if (n_valid_o) begin
      notional_t e;
      if (notional_q.size() == 0) begin
        fail("notional result without an operand");
      end else begin
        e = notional_q.pop_front();
        if (e.cycle != cycle) fail($sformatf("notional latency, due in cycle %0d", e.cycle));
        if (n_big_o != e.big) fail($sformatf("notional big %0b, expected %0b", n_big_o, e.big));
        if (!e.big && n_mag_o != e.mag) fail($sformatf("notional %h, expected %h", n_mag_o, e.mag));
        if (n_negative_o != e.negative) fail("notional sign");
      end
    end
    if (l_valid_o) begin
      lot_t e;
      if (lot_q.size() == 0) begin
        fail("lot result without an operand");
      end else begin
        e = lot_q.pop_front();
        if (e.cycle != cycle) fail($sformatf("lot latency, due in cycle %0d", e.cycle));
        if (l_fail_o != e.fail) fail($sformatf("lot fail %0b, expected %0b", l_fail_o, e.fail));
      end
    end
    if (c_valid_o) begin
      collar_t e;
      if (collar_q.size() == 0) begin
        fail("collar result without an operand");
      end else begin
        e = collar_q.pop_front();
        if (e.cycle != cycle) fail($sformatf("collar latency, due in cycle %0d", e.cycle));
        if (c_fail_o != e.fail) fail($sformatf("collar fail %0b, expected %0b", c_fail_o, e.fail));
        if (c_no_ref_o != e.no_ref) fail("collar no_ref");
      end
    end
  endtask

  task automatic need(input string what, input int count);
    if (count == 0) fail($sformatf("corner not reached: %s", what));
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    rst_ni = 1'b0;
    n_valid_i = 1'b0;
    l_valid_i = 1'b0;
    c_valid_i = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int i = 0; i < cycles; i++) begin
      @(negedge clk_i);
      cycle++;
      check_outputs();
      drive_notional();
      drive_lot();
      drive_collar();
    end
    repeat (int'(NotionalLatency) + 1) begin
      @(negedge clk_i);
      cycle++;
      check_outputs();
      n_valid_i = 1'b0;
      l_valid_i = 1'b0;
      c_valid_i = 1'b0;
    end

    if (notional_q.size() != 0 || lot_q.size() != 0 || collar_q.size() != 0) begin
      fail("results missing at the end");
    end
    need("notional at 2^63 - 1", at_limit_below);
    need("notional at 2^63", at_limit);
    need("positive saturation", saturated_pos);
    need("negative saturation", saturated_neg);
    need("lot pass", lot_pass);
    need("lot fail", lot_fail);
    need("lot multiple plus or minus one", lot_near_miss);
    need("price on the band edge", collar_edge);
    need("collar fail on a buy", collar_fail_buy);
    need("collar fail on a sell", collar_fail_sell);
    need("fraction collar fail on a negative reference", collar_neg_fraction);

    if (errors == 0) begin
      $display("TEST PASSED: seed %0d, %0d cycles, saturated %0d positive and %0d negative, %0d lot passes, %0d band edges",
               seed, cycles, saturated_pos, saturated_neg, lot_pass, collar_edge);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
