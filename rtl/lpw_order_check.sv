// Order checks from grant to the serializer: static checks, kill, mode and deltas.
`include "lpw_assert.svh"

module lpw_order_check #(
  parameter int unsigned NumAccounts = lpw_pkg::NumAccounts
) (
  input logic clk_i,
  input logic rst_ni,
  input logic init_i,
  // order op (G+1)
  input logic op_valid_i,
  input lpw_pkg::op_t op_i,
  // session configuration (request in G+2, data in G+3)
  output logic cfg_req_o,
  output logic cfg_bank_o,
  output logic [5:0] cfg_index_o,
  input lpw_pkg::session_cfg_t cfg_i,
  // lookup (G+4, position set in G+5)
  input logic inst_found_i,
  input lpw_pkg::inst_entry_t inst_i,
  input lpw_pkg::refprice_entry_t ref_i,
  input logic [lpw_pkg::PosSetW-1:0] pos_set_i,
  // order table
  output logic ord_cfg_ok_o,
  input logic [lpw_pkg::AccountW-1:0] ord_account_i,
  input logic [lpw_pkg::PosSetW-1:0] ord_pos_set_i,
  input logic [lpw_pkg::PosWayW-1:0] ord_pos_way_i,
  input logic ord_hit_i,
  input lpw_pkg::otab_view_t ord_view_i,
  input lpw_pkg::reason_e ord_struct_reason_i,
  input logic fail_closed_i,
  // account limits and mode (request in G+4, limits in G+5)
  output logic lim_req_o,
  output logic lim_bank_o,
  output logic [lpw_pkg::AccountW-1:0] lim_account_o,
  input lpw_pkg::account_limits_t lim_i,
  input lpw_pkg::mode_e mode_i,
  input logic [1:0][lpw_pkg::WordW-1:0] firm_limit_i,
  // serializer, state read (G+6)
  output logic ser_rd_valid_o,
  output logic ser_rd_new_o,
  output logic ser_rd_pos_o,
  output logic [lpw_pkg::PosSetW-1:0] ser_rd_set_o,
  output logic [lpw_pkg::PosWayW-1:0] ser_rd_way_o,
  output lpw_pkg::position_tag_t ser_rd_tag_o,
  output logic ser_rd_acct_o,
  output logic [lpw_pkg::AccountW-1:0] ser_rd_account_o,
  // serializer cycle 1 (G+7)
  output logic ser_acct_o,
  output logic ser_apply_o,
  output logic ser_side_o,
  output logic [lpw_pkg::QtyW-1:0] ser_dq_o,
  output logic [31:0] ser_dn_lo_o,
  output logic [31:0] ser_own_lim_lo_o,
  output logic [31:0] ser_credit_lim_lo_o,
  output logic [31:0] ser_firm_lim_lo_o,
  // serializer cycle 2 (G+8)
  output logic [31:0] ser_dn_hi_o,
  output logic ser_use_d0_o,
  output logic [31:0] ser_own_lim_hi_o,
  output logic [31:0] ser_credit_lim_hi_o,
  output logic [31:0] ser_firm_lim_hi_o,
  output logic ser_pass_o,
  output logic ser_waive_o,
  // verdict (G+9)
  output logic vd_valid_o,
  output lpw_pkg::op_t vd_op_o,
  output lpw_pkg::reason_e vd_nonwaivable_o,
  output lpw_pkg::reason_e vd_waivable_o,
  output logic vd_monitor_o,
  output logic vd_acct_void_o,
  output logic [lpw_pkg::AccountW-1:0] vd_account_o,
  output logic [lpw_pkg::WordW-2:0] vd_notional_o
);

  import lpw_pkg::*;

  localparam logic [WordW-2:0] NotionalMax = '1;

  typedef struct packed {
    logic valid;
    op_t op;
    logic is_new;
    logic is_replace;
    logic is_cancel;
    logic side;
    logic unsettled;  // a new order of the same key one or two slots ahead
    logic qty_zero;
    logic side_bad;
    logic type_bad;
    logic cfg_ok;
    logic [AccountW-1:0] account;
    logic acct_known;
    logic acct_ok;
    mode_e mode;
    logic inst_found;
    logic restricted;
    logic [PosSetW-1:0] pos_set;
    logic [PosSetW-1:0] rec_set;  // position of the record, from G+5
    logic [PosWayW-1:0] rec_way;
    logic qty_max_fail;
    logic side_perm_fail;
    logic type_perm_fail;
    logic signed [WordW-1:0] long_limit;
    logic signed [WordW-1:0] short_limit;
    logic signed [WordW-1:0] credit_limit;
    logic signed [WordW-1:0] firm_limit;
    logic signed [WordW-1:0] max_notional;
    logic signed [WordW-1:0] min_notional;
    logic [WordW-2:0] notional;
    logic [WordW-2:0] rec_notional;
    logic [QtyW-1:0] dq;
    logic [31:0] dn_lo;
    logic dn_borrow;
    logic dn_lo_nonzero;
    logic [31:0] dn_hi;
    logic use_d0;
    logic [2:0][33:0] gt_hi;  // notional above maximum, upper rows
    logic [1:0] gt_carry;
    logic [2:0][33:0] lt_hi;  // notional below minimum, upper rows
    logic [1:0] lt_carry;
    logic notional_fail;
    reason_e nonwaivable;
    reason_e nonwaivable_void;  // the same without the account checks
    reason_e static_early;
    reason_e static_void;
    logic fail_closed;
    reason_e struct_reason;
  } stage_t;

  stage_t p2_q, p3_q, p4_q, p5_q, p6_q, p7_q, p8_q, p9_q;
  stage_t p2_d, p3_d, p4_d, p5_d, p6_d, p7_d, p8_d, p9_d;

  // G+1 HEADER DECODE
  always_comb begin
    p2_d            = '0;
    p2_d.valid      = op_valid_i && !init_i;
    p2_d.op         = op_i;
    p2_d.is_new     = op_i.kind == KIND_NEW;
    p2_d.is_replace = op_i.kind == KIND_REPLACE;
    p2_d.is_cancel  = op_i.kind == KIND_CANCEL;
    p2_d.side       = op_i.hdr.side[0];
    p2_d.qty_zero   = op_i.hdr.quantity == '0;
    p2_d.side_bad   = op_i.hdr.side > 8'd1;
    p2_d.type_bad   = op_i.hdr.order_type >= 8'(NumOrderTypes);
  end

  // G+2 SESSION CONFIGURATION READ
  assign cfg_req_o   = p2_q.valid;
  assign cfg_bank_o  = p2_q.op.bank;
  assign cfg_index_o = {p2_q.op.port, p2_q.op.hdr.session[SessionW-1:0]};

  // G+3 ACCOUNT OF A NEW ORDER
  // A configured account beyond the table is treated as a disabled session.
  // The helper reads a few fields of each stage
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic new_with_key(stage_t ahead, stage_t op);
    return ahead.valid && ahead.is_new && ahead.cfg_ok && ahead.op.framing_reason == RSN_ACCEPT &&
           ahead.op.hdr.session[SessionW-1:0] == op.op.hdr.session[SessionW-1:0] &&
           ahead.op.hdr.token == op.op.hdr.token;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The record of a new order one or two slots ahead is written after the
  // account below is read, and which order owns the key is not known yet, so
  // the account of a cancel or replace behind it stays unknown.
  always_comb begin
    p3_d = p3_q;
    p3_d.cfg_ok  = cfg_i.enable && 32'(cfg_i.account) < NumAccounts &&
                   p3_q.op.hdr.session < 8'(NumSessions);
    p3_d.account = cfg_i.account;
    p3_d.unsettled = p3_q.valid && (p3_q.is_replace || p3_q.is_cancel) &&
                     (new_with_key(p5_q, p3_q) || new_with_key(p7_q, p3_q));
  end

  // G+4 ACCOUNT LIMITS AND MODE
  // A cancel or replace uses the account of its record, so a changed session
  // configuration never moves an order to another account.
  // The order table takes no part for an op with a framing reason and reads
  // no record for it, so its position at G+5 is not the record's. Such a
  // cancel or replace is rejected in any case and is given no account.
  always_comb begin
    p4_d = p4_q;
    if (!p4_q.is_new) p4_d.account = ord_account_i;
    p4_d.acct_known = p4_q.is_new ? p4_q.cfg_ok :
                      (p4_q.is_replace || p4_q.is_cancel) && !p4_q.unsettled && ord_hit_i &&
                      p4_q.op.framing_reason == RSN_ACCEPT && 32'(ord_account_i) < NumAccounts;
    if (!p4_d.acct_known) p4_d.account = '0;
    p4_d.mode       = mode_i;
    p4_d.inst_found = inst_found_i;
    p4_d.restricted = inst_i.restricted;
    p4_d.firm_limit = firm_limit_i[p4_q.op.bank];
  end

  assign ord_cfg_ok_o  = p4_q.cfg_ok;
  assign lim_req_o     = p4_q.valid;
  assign lim_bank_o    = p4_q.op.bank;
  assign lim_account_o = p4_d.account;

  // G+5 LIMIT CHECKS ON THE HEADER
  always_comb begin
    p5_d                = p5_q;
    p5_d.pos_set        = pos_set_i;
    p5_d.rec_set        = ord_pos_set_i;
    p5_d.rec_way        = ord_pos_way_i;
    p5_d.qty_max_fail   = p5_q.op.hdr.quantity > lim_i.max_qty;
    p5_d.side_perm_fail = p5_q.side ? !lim_i.sell_allow : !lim_i.buy_allow;
    p5_d.type_perm_fail = !lim_i.type_allow[p5_q.op.hdr.order_type[2:0]];
    p5_d.long_limit     = lim_i.long_limit;
    p5_d.short_limit    = lim_i.short_limit;
    p5_d.credit_limit   = lim_i.credit_limit;
    p5_d.max_notional   = lim_i.max_notional;
    p5_d.min_notional   = lim_i.min_notional;
  end

  // NOTIONAL, LOT AND COLLAR UNITS
  logic [63:0] mag;
  logic        mag_big;
  logic        negative;
  logic        lot_fail;
  logic        collar_fail;
  logic        no_ref;

  lpw_notional u_notional (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .price_i   (op_i.hdr.price),
    .qty_i     (op_i.hdr.quantity),
    .mag_o     (mag),
    .mag_big_o (mag_big),
    .negative_o(negative)
  );

  lpw_lot_check u_lot (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .qty_i      (p4_q.op.hdr.quantity),
    .lot_shift_i(inst_i.lot_shift),
    .lot_inv_i  (inst_i.lot_inv),
    .lot_max_i  (inst_i.lot_max),
    .fail_o     (lot_fail)
  );

  lpw_collar u_collar (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .side_i  (p4_q.side),
    .price_i (p4_q.op.hdr.price),
    .ref_i   (ref_i),
    .mode_i  (inst_i.collar_mode),
    .ticks_i (inst_i.collar_ticks),
    .frac_i  (inst_i.collar_frac),
    .fail_o  (collar_fail),
    .no_ref_o(no_ref)
  );

  // G+6 DELTAS, LOW HALF, AND STATE READ
  logic [WordW-1:0] mag_pos;  // saturated magnitude of a positive notional
  logic [WordW-1:0] mag_neg;  // saturated magnitude of a negative notional
  logic [65:0] gt_row0, gt_row1, gt_row2;
  logic [65:0] lt_row0, lt_row1, lt_row2;
  logic [33:0] gt_lo, lt_lo;
  logic [32:0] dn_lo_full;

  always_comb begin
    p6_d = p6_q;
    p6_d.acct_ok = p6_q.acct_known && (p6_q.is_new || ord_view_i.hit);
    p6_d.notional = mag_big ? NotionalMax : mag[WordW-2:0];
    p6_d.rec_notional = p6_q.is_replace ? ord_view_i.rec.notional_res : '0;

    mag_pos = mag_big ? {1'b0, NotionalMax} : mag;
    mag_neg = mag_big ? {1'b1, {(WordW - 1) {1'b0}}} : mag;

    // own quantity delta, never negative
    p6_d.dq = p6_q.op.hdr.quantity;
    if (p6_q.is_replace) begin
      p6_d.dq = (p6_q.op.hdr.quantity > ord_view_i.rec.qty) ?
                p6_q.op.hdr.quantity - ord_view_i.rec.qty : '0;
    end

    // credit delta, low half
    dn_lo_full = {1'b0, p6_d.notional[31:0]} - {1'b0, p6_d.rec_notional[31:0]};
    p6_d.dn_lo = dn_lo_full[31:0];
    p6_d.dn_borrow = dn_lo_full[32];
    p6_d.dn_lo_nonzero = dn_lo_full[31:0] != '0;

    // notional above maximum: SN + ~max >= 0
    gt_row0 = negative ? ~{2'b00, mag_neg} : {2'b00, mag_pos};
    gt_row1 = ~{{2{p6_q.max_notional[WordW-1]}}, p6_q.max_notional};
    gt_row2 = 66'(negative);
    // notional below minimum: min + ~SN >= 0
    lt_row0 = {{2{p6_q.min_notional[WordW-1]}}, p6_q.min_notional};
    lt_row1 = negative ? {2'b00, mag_neg} : ~{2'b00, mag_pos};
    lt_row2 = negative ? '1 : '0;
    gt_lo = {2'b00, gt_row0[31:0]} + {2'b00, gt_row1[31:0]} + {2'b00, gt_row2[31:0]};
    lt_lo = {2'b00, lt_row0[31:0]} + {2'b00, lt_row1[31:0]} + {2'b00, lt_row2[31:0]};
    p6_d.gt_hi = {gt_row2[65:32], gt_row1[65:32], gt_row0[65:32]};
    p6_d.gt_carry = gt_lo[33:32];
    p6_d.lt_hi = {lt_row2[65:32], lt_row1[65:32], lt_row0[65:32]};
    p6_d.lt_carry = lt_lo[33:32];
  end

  // The state read is addressed from registers only. The position and account
  // of a record are fixed when it is written, and the copies taken at G+4 and
  // G+5 are final unless the account is unsettled. Whether the key is still
  // live at G+6 masks the op in serializer cycle 1 through ser_acct_o.
  assign ser_rd_valid_o   = p6_q.valid;
  assign ser_rd_new_o     = p6_q.is_new;
  assign ser_rd_pos_o     = p6_q.acct_known && (p6_q.is_new || p6_q.is_replace);
  assign ser_rd_set_o     = p6_q.is_new ? p6_q.pos_set : p6_q.rec_set;
  assign ser_rd_way_o     = p6_q.rec_way;
  assign ser_rd_tag_o     = '{account: p6_q.account, instrument: p6_q.op.hdr.instrument};
  assign ser_rd_acct_o    = p6_q.acct_known;
  assign ser_rd_account_o = p6_q.account;

  // G+7 DELTAS, HIGH HALF, AND HEADER REASONS
  // Each reason is also formed without the account checks, for a cancel or
  // replace whose record turns out to be freed at the serialization point.
  logic [33:0] gt_hi_sum, lt_hi_sum;
  logic drain_hit;
  logic acct_ok;
  logic [WordW-2:0] base_notional;  // low half taken at G+6
  logic base_borrow;
  logic dn_lo_nonzero;

  assign acct_ok = p7_q.acct_ok;
  assign dn_lo_nonzero = p7_q.dn_lo_nonzero;

  always_comb begin
    p7_d = p7_q;
    base_notional = p7_q.is_replace ? p7_q.rec_notional : '0;
    base_borrow = p7_q.is_replace && p7_q.dn_borrow;
    p7_d.dn_hi = {1'b0, p7_q.notional[WordW-2:32]} - {1'b0, base_notional[WordW-2:32]} -
                 32'(base_borrow);
    p7_d.use_d0 = p7_q.is_replace && p7_d.dn_hi[31];

    gt_hi_sum = p7_q.gt_hi[0] + p7_q.gt_hi[1] + p7_q.gt_hi[2] + 34'(p7_q.gt_carry);
    lt_hi_sum = p7_q.lt_hi[0] + p7_q.lt_hi[1] + p7_q.lt_hi[2] + 34'(p7_q.lt_carry);
    p7_d.notional_fail = acct_ok && (!gt_hi_sum[33] || !lt_hi_sum[33]);

    // drain rejects new orders and replaces that add any exposure
    drain_hit = p7_q.is_new ||
                (p7_q.dq != '0) ||
                (!p7_d.dn_hi[31] && (p7_d.dn_hi != '0 || dn_lo_nonzero));

    // cancels pass a disabled session configuration, the kills and the mode
    p7_d.nonwaivable_void = RSN_ACCEPT;
    if (p7_q.op.framing_reason != RSN_ACCEPT) begin
      p7_d.nonwaivable_void = p7_q.op.framing_reason;
    end else if (p7_q.op.kind == KIND_INVALID) begin
      p7_d.nonwaivable_void = RSN_BAD_TYPE;
    end else if (!p7_q.is_cancel) begin
      if (!p7_q.cfg_ok) p7_d.nonwaivable_void = RSN_SESSION_DISABLED;
      else if (p7_q.op.kill_global) p7_d.nonwaivable_void = RSN_KILL_GLOBAL;
      else if (p7_q.op.kill_session) p7_d.nonwaivable_void = RSN_KILL_SESSION;
      else if (!p7_q.inst_found) p7_d.nonwaivable_void = RSN_UNKNOWN_INSTRUMENT;
    end

    p7_d.nonwaivable = p7_d.nonwaivable_void;
    if (acct_ok && !p7_q.is_cancel && (p7_d.nonwaivable_void == RSN_ACCEPT ||
                                       p7_d.nonwaivable_void == RSN_UNKNOWN_INSTRUMENT)) begin
      if (p7_q.mode == MODE_KILLED) p7_d.nonwaivable = RSN_KILL_ACCOUNT;
      else if (p7_q.mode == MODE_DRAIN && drain_hit) p7_d.nonwaivable = RSN_DRAIN;
    end

    // static reasons that come before the lot check
    p7_d.static_void  = (!p7_q.is_cancel && p7_q.qty_zero) ? RSN_QTY_ZERO : RSN_ACCEPT;
    p7_d.static_early = p7_d.static_void;
    if (!p7_q.is_cancel && !p7_q.qty_zero && acct_ok && p7_q.qty_max_fail) begin
      p7_d.static_early = RSN_QTY_MAX;
    end
  end

  assign ser_acct_o          = acct_ok;
  assign ser_apply_o         = acct_ok && (p7_q.is_new || p7_q.is_replace);
  assign ser_side_o          = p7_q.side;
  assign ser_dq_o            = p7_q.dq;
  assign ser_dn_lo_o         = p7_q.dn_lo;
  assign ser_own_lim_lo_o    = p7_q.side ? p7_q.short_limit[31:0] : p7_q.long_limit[31:0];
  assign ser_credit_lim_lo_o = p7_q.credit_limit[31:0];
  assign ser_firm_lim_lo_o   = p7_q.firm_limit[31:0];

  // G+8 SERIALIZER CYCLE 2, STATIC REASONS COMPLETE
  // The table reason is exact here. A cancel or replace whose key is no longer
  // live drops every account check, so its reason and credit used are those
  // of an op without an account.
  reason_e waivable;
  reason_e waivable_void;
  logic    void_late;
  logic    monitor;

  // The helper reads a few fields of the stage
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic reason_e static_reason(stage_t st, logic with_account, logic lot_bad,
                                            logic collar_bad, logic ref_missing);
    reason_e r;
    r = with_account ? st.static_early : st.static_void;
    if (!st.is_cancel && st.op.kind != KIND_INVALID && r == RSN_ACCEPT) begin
      if (st.inst_found && lot_bad) r = RSN_LOT_SIZE;
      else if (with_account && st.notional_fail) r = RSN_NOTIONAL;
      else if (st.inst_found && collar_bad && !st.side_bad) r = RSN_COLLAR;
      else if (st.inst_found && ref_missing) r = RSN_NO_REF_PRICE;
      else if (st.inst_found && st.restricted) r = RSN_RESTRICTED;
      else if (st.side_bad || (with_account && st.side_perm_fail)) r = RSN_SIDE_NOT_PERMITTED;
      else if (st.type_bad || (with_account && st.type_perm_fail)) r = RSN_TYPE_NOT_PERMITTED;
    end
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign void_late = !p8_q.is_new && ord_struct_reason_i == RSN_UNKNOWN_TOKEN;

  always_comb begin
    waivable           = static_reason(p8_q, p8_q.acct_ok, lot_fail, collar_fail, no_ref);
    waivable_void      = static_reason(p8_q, 1'b0, lot_fail, collar_fail, no_ref);
    monitor            = p8_q.acct_ok && p8_q.mode == MODE_MONITOR && !p8_q.is_cancel;

    p8_d               = p8_q;
    p8_d.acct_ok       = p8_q.acct_ok && !void_late;
    p8_d.static_early  = void_late ? waivable_void : waivable;
    p8_d.nonwaivable   = void_late ? p8_q.nonwaivable_void : p8_q.nonwaivable;
    p8_d.fail_closed   = fail_closed_i;
    p8_d.struct_reason = ord_struct_reason_i;
    if (ord_struct_reason_i == RSN_ACCEPT && p8_q.unsettled && p8_q.is_replace) begin
      p8_d.struct_reason = RSN_ACCOUNT_UNSETTLED;
    end
  end

  assign ser_dn_hi_o = p8_q.dn_hi;
  assign ser_use_d0_o = p8_q.use_d0;
  assign ser_own_lim_hi_o = p8_q.side ? p8_q.short_limit[63:32] : p8_q.long_limit[63:32];
  assign ser_credit_lim_hi_o = p8_q.credit_limit[63:32];
  assign ser_firm_lim_hi_o = p8_q.firm_limit[63:32];
  assign ser_pass_o          = p8_q.nonwaivable == RSN_ACCEPT && !fail_closed_i &&
                               ord_struct_reason_i == RSN_ACCEPT &&
                               !(p8_q.unsettled && p8_q.is_replace) &&
                               (monitor || waivable == RSN_ACCEPT);
  assign ser_waive_o = monitor;

  // G+9 TO THE VERDICT
  always_comb begin
    p9_d = p8_d;
    p9_d.mode = (monitor && !void_late) ? MODE_MONITOR : MODE_ENFORCE;
  end

  assign vd_valid_o = p9_q.valid;
  assign vd_op_o = p9_q.op;
  assign vd_nonwaivable_o = (p9_q.fail_closed && (p9_q.nonwaivable == RSN_ACCEPT ||
                                                  p9_q.nonwaivable > RSN_FAIL_CLOSED)) ?
                            RSN_FAIL_CLOSED :
                            (p9_q.nonwaivable != RSN_ACCEPT ? p9_q.nonwaivable : p9_q.struct_reason);
  assign vd_waivable_o = p9_q.static_early;
  assign vd_monitor_o = p9_q.mode == MODE_MONITOR;
  assign vd_acct_void_o = !p9_q.acct_ok;
  assign vd_account_o = p9_q.account;
  assign vd_notional_o = p9_q.notional;

  // PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_q <= '0;
      p3_q <= '0;
      p4_q <= '0;
      p5_q <= '0;
      p6_q <= '0;
      p7_q <= '0;
      p8_q <= '0;
      p9_q <= '0;
    end else begin
      p2_q <= p2_d;
      p3_q <= p2_q;
      p4_q <= p3_d;
      p5_q <= p4_d;
      p6_q <= p5_d;
      p7_q <= p6_d;
      p8_q <= p7_d;
      p9_q <= p9_d;
    end
  end

  // UNUSED INPUTS
  // Only the risk fields of the table entries are read here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{inst_i, ord_view_i, lim_i, p9_q, gt_lo, lt_lo, gt_hi_sum, lt_hi_sum,
                          base_notional[31:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `LPW_ASSERT(
    RecordAccountMatches_A,
    !(p6_q.valid && p6_q.acct_known && !p6_q.is_new && ord_view_i.hit) || ord_view_i.rec.account == p6_q.account)
  `LPW_ASSERT(
    RecordPositionMatches_A,
    !(p6_q.valid && p6_q.acct_known && !p6_q.is_new && ord_view_i.hit) || (ord_view_i.rec.pos_set == p6_q.rec_set && ord_view_i.rec.pos_way == p6_q.rec_way))
  `LPW_ASSERT(UnsettledNeverAccepted_A,
              !(p9_q.valid && p9_q.unsettled && p9_q.is_replace) || vd_nonwaivable_o != RSN_ACCEPT)
  `LPW_COVER(UnsettledReplace_C, p9_q.valid && p9_q.unsettled && p9_q.is_replace)
  `LPW_COVER(UnsettledCancel_C, p9_q.valid && p9_q.unsettled && p9_q.is_cancel)
  `LPW_COVER(VoidLate_C, p8_q.valid && void_late && p8_q.acct_ok)
  `LPW_ASSERT_KNOWN(VerdictValidKnown_A, vd_valid_o)

endmodule
