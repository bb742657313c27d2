// Verdict and reason from the order checks and the serializer result.
`include "lpw_assert.svh"

module lpw_verdict (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // order checks and serializer cycle 2 (G+9)
    input  logic                                          vd_valid_i,
    input  lpw_pkg::op_t                                  vd_op_i,
    input  lpw_pkg::reason_e                              vd_nonwaivable_i,
    input  lpw_pkg::reason_e                              vd_waivable_i,
    input  logic                                          vd_monitor_i,
    input  logic                                          vd_acct_void_i,
    input  logic                  [lpw_pkg::AccountW-1:0] vd_account_i,
    input  logic                  [   lpw_pkg::WordW-2:0] vd_notional_i,
    input  logic                                          ser_valid_i,
    input  logic                                          ser_accept_i,
    input  logic                                          ser_set_full_i,
    input  logic                                          ser_overflow_i,
    input  logic                                          ser_pos_limit_i,
    input  logic                                          ser_credit_limit_i,
    input  logic                                          ser_firm_limit_i,
    input  logic                                          ser_rate_session_i,
    input  logic                                          ser_rate_account_i,
    input  logic                  [ lpw_pkg::PosSetW-1:0] ser_pos_set_i,
    input  logic                  [ lpw_pkg::PosWayW-1:0] ser_pos_way_i,
    input  logic                  [   lpw_pkg::WordW-2:0] ser_credit_used_i,
    // order table commit (G+10)
    output logic                                          ord_commit_valid_o,
    output lpw_pkg::otab_commit_t                         ord_commit_o,
    // verdict (V)
    output logic                                          verdict_valid_o,
    output lpw_pkg::verdict_t                             verdict_o
);

  import lpw_pkg::*;

  // REASON
  // A reject in monitor mode gives the first reason that was not waived, and
  // an accept gives the first waived one. An op without an account takes no
  // reason from the serializer, since ACCOUNT_UNSETTLED ranks ahead of them.
  logic ser_checked;
  logic framing_reject;

  assign ser_checked = !vd_acct_void_i;

  // A framing-group reject reports no account, also for a replace whose record names one
  assign framing_reject = vd_nonwaivable_i inside {RSN_FRAMING, RSN_BAD_TYPE, RSN_BAD_SESSION,
                                                   RSN_SESSION_DISABLED};

  reason_e nonwaivable;
  reason_e waivable;
  reason_e reason;

  always_comb begin
    nonwaivable = vd_nonwaivable_i;
    if (nonwaivable == RSN_ACCEPT && ser_checked) begin
      if (ser_set_full_i) nonwaivable = RSN_POSITION_SET_FULL;
      else if (ser_overflow_i) nonwaivable = RSN_OVERFLOW;
      else if (ser_rate_session_i) nonwaivable = RSN_RATE_SESSION;
    end
    waivable = vd_waivable_i;
    if (waivable == RSN_ACCEPT && ser_checked) begin
      if (ser_pos_limit_i) waivable = RSN_POSITION_LIMIT;
      else if (ser_credit_limit_i) waivable = RSN_CREDIT_LIMIT;
      else if (ser_firm_limit_i) waivable = RSN_FIRM_LIMIT;
      else if (ser_rate_account_i) waivable = RSN_RATE_ACCOUNT;
    end
    if (vd_monitor_i) begin
      reason = ser_accept_i ? waivable : nonwaivable;
    end else if (nonwaivable == RSN_ACCEPT) begin
      reason = waivable;
    end else if (waivable == RSN_ACCEPT) begin
      reason = nonwaivable;
    end else begin
      reason = (nonwaivable < waivable) ? nonwaivable : waivable;
    end
  end

  // COMMIT
  otab_commit_t commit_d;

  always_comb begin
    commit_d              = '0;
    commit_d.accept       = ser_accept_i;
    commit_d.kind         = vd_op_i.kind;
    commit_d.account      = vd_account_i;
    commit_d.pos_set      = ser_pos_set_i;
    commit_d.pos_way      = ser_pos_way_i;
    commit_d.notional_res = vd_notional_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_commit_valid_o <= 1'b0;
      ord_commit_o       <= '0;
    end else begin
      ord_commit_valid_o <= vd_valid_i;
      ord_commit_o       <= commit_d;
    end
  end

  // VERDICT, HELD ONE CYCLE WHEN THE HEADER CAME ON THE OTHER PHASE
  logic     early_valid_q;
  verdict_t early_q;
  logic     early_hold_q;
  logic     held_valid_q;
  verdict_t held_q;
  verdict_t verdict_d;

  always_comb begin
    verdict_d             = '0;
    verdict_d.port        = vd_op_i.port;
    verdict_d.accept      = ser_accept_i;
    verdict_d.reason      = reason;
    verdict_d.kind        = vd_op_i.kind;
    verdict_d.fail_closed = reason == RSN_FAIL_CLOSED;
    verdict_d.session     = vd_op_i.hdr.session;
    verdict_d.msg_type    = vd_op_i.hdr.msg_type;
    verdict_d.token       = vd_op_i.hdr.token;
    verdict_d.credit_used = (ser_checked && !framing_reject) ? ser_credit_used_i : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_valid_q <= 1'b0;
      early_hold_q  <= 1'b0;
      early_q       <= '0;
      held_valid_q  <= 1'b0;
      held_q        <= '0;
    end else begin
      early_valid_q <= vd_valid_i;
      early_hold_q  <= vd_op_i.hold;
      early_q       <= verdict_d;
      held_valid_q  <= early_valid_q && early_hold_q;
      held_q        <= early_q;
    end
  end

  assign verdict_valid_o = (early_valid_q && !early_hold_q) || held_valid_q;
  assign verdict_o = held_valid_q ? held_q : early_q;

  // UNUSED INPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{vd_op_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `LPW_ASSERT(SerializerAligned_A, vd_valid_i == ser_valid_i)
  `LPW_ASSERT(OneVerdictPerCycle_A, !(early_valid_q && !early_hold_q && held_valid_q))
  `LPW_ASSERT(
      AcceptHasNoBlockingReason_A,
      !(vd_valid_i && ser_accept_i) || (nonwaivable == RSN_ACCEPT && (vd_monitor_i || waivable == RSN_ACCEPT)))
  `LPW_ASSERT(RejectHasReason_A, !(vd_valid_i && !ser_accept_i) || reason != RSN_ACCEPT)

endmodule
