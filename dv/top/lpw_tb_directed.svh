// MESSAGE HELPERS
int unsigned dir_token = 32'h0100_0000;

function automatic longint send_new(int port, int session, int side, int order_type,
                                    int unsigned token, int unsigned instrument, int unsigned qty,
                                    longint price);
  longint seq;
  seq = seq_next(port);
  send(
      port, make_order(
      MSG_NEW, 8'(session), 8'(side), 8'(order_type), token, instrument, qty, price, client_of(port)
      ));
  return seq;
endfunction

function automatic longint send_replace(int port, int session, int side, int unsigned token,
                                        int unsigned instrument, int unsigned qty, longint price);
  longint seq;
  seq = seq_next(port);
  send(port, make_order(
       MSG_REPLACE, 8'(session), 8'(side), 0, token, instrument, qty, price, client_of(port)));
  return seq;
endfunction

function automatic longint send_cancel(int port, int session, int unsigned token);
  longint seq;
  seq = seq_next(port);
  send(port, make_order(MSG_CANCEL, 8'(session), 0, 0, token, 0, 0, 0, client_of(port)));
  return seq;
endfunction

function automatic longint send_msg(int port, lpw_tb_msg_t msg);
  longint seq;
  seq = seq_next(port);
  send(port, msg);
  return seq;
endfunction

function automatic void report(int session, logic [7:0] rpt_type, logic [7:0] rejected_type,
                               int unsigned token, int unsigned qty, int delay);
  sess[session].push_report(cycle + delay, rpt_type, rejected_type, token, qty);
endfunction

task automatic set_mode_now(int account, int mode);
  software.set_mode(account, mode);
  axil_sync();
endtask

task automatic directed_setup(int instruments);
  setup_default(instruments);
  for (int s = 0; s < 8; s++) sess[s].answer = 0;
endtask

task automatic generous_limits(int account);
  software.set_limits(account, 64'd1_000_000_000_000, 64'd100_000_000, 64'd100_000_000,
                      64'sd1 <<< 60, -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
endtask

// Every order the test left behind is answered by its session: a pending replace is rejected,
// then the order is cancelled.
task automatic close_all();
  int token, session, side, instrument, qty, filled, pending;
  for (int p = 0; p < 8; p++) begin
    while (lpw_model_live_token(
        p, 0, token, session, side, instrument, qty, filled, pending
    )) begin
      if (pending[0]) report(session, RPT_EXCH_REJECT, MSG_REPLACE, token, 0, 0);
      else report(session, RPT_CANCEL_ACK, 0, token, 0, 0);
      drain();
    end
  end
endtask

function automatic int count_reason(int reason);
  int count;
  count = 0;
  foreach (dut_reason[k]) if (dut_reason[k] == reason) count++;
  return count;
endfunction

// REASON CODES
task automatic test_reasons();
  longint seq[string];
  lpw_tb_msg_t msg;
  lpw_tb_inst_t inst;
  int unsigned t1, t2;
  logic [31:0] status;
  directed_setup(4);
  inst.id = 200;
  inst.lot = 1;
  inst.restricted = 0;
  inst.collar_mode = COLLAR_TICKS;
  inst.collar_ticks = 10;
  inst.collar_frac = 0;
  inst.ref_valid = 0;
  inst.ref_price = 0;
  software.place_instrument(inst);
  inst.id = 207;
  inst.collar_mode = COLLAR_OFF;
  inst.restricted = 1;
  software.place_instrument(inst);
  software.set_session(1, 5, 0, 1);
  software.set_limits(3, 64'd1_000_000_000_000, 64'd100_000_000, 64'd100_000_000, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 1_000_000, 1, 0, 8'h7F);
  software.set_limits(1, 64'd1_000_000_000_000, 64'd50, 64'd100_000_000, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
  software.set_limits(2, 64'd1000, 64'd100_000_000, 64'd100_000_000, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
  commit();

  // framing group
  msg = make_order(MSG_NEW, 0, 0, 0, dir_token++, 100, 5, 10, client_of(0));
  msg.last_at = 1;
  seq["framing_short"] = send_msg(0, msg);
  msg = make_order(MSG_CANCEL, 0, 0, 0, dir_token++, 0, 0, 0, client_of(0));
  msg.beats.push_back(64'h1);
  msg.gaps.push_back(0);
  msg.last_at = 4;
  seq["framing_long_cancel"] = send_msg(0, msg);
  seq["bad_type"] = send_msg(0, make_order(8'h09, 0, 0, 0, dir_token++, 100, 5, 10, client_of(0)));
  seq["bad_session"] = send_new(0, 9, 0, 0, dir_token++, 100, 5, 10);
  seq["session_disabled"] = send_new(1, 5, 0, 0, dir_token++, 100, 5, 10);

  // static checks
  seq["qty_zero"] = send_new(0, 0, 0, 0, dir_token++, 100, 0, 10);
  seq["qty_max"] = send_new(0, 0, 0, 0, dir_token++, 100, 2_000_000, 10);
  seq["lot"] = send_new(0, 0, 0, 0, dir_token++, 114, 15, 10);
  seq["notional"] = send_new(0, 0, 0, 0, dir_token++, 100, 1000, 64'sd1 <<< 60);
  seq["collar_buy"] = send_new(0, 0, 0, 0, dir_token++, 107, 5, 1200);
  seq["collar_sell"] = send_new(0, 0, 1, 0, dir_token++, 107, 5, -200);
  seq["collar_fraction"] = send_new(0, 0, 0, 0, dir_token++, 121, 5, 751);
  seq["collar_fraction_edge"] = send_new(0, 0, 0, 0, dir_token++, 121, 5, 750);
  seq["no_ref"] = send_new(0, 0, 0, 0, dir_token++, 200, 5, 10);
  seq["restricted"] = send_new(0, 0, 0, 0, dir_token++, 207, 5, 10);
  seq["side_byte"] = send_new(0, 0, 2, 0, dir_token++, 100, 5, 10);
  seq["side_sell"] = send_new(3, 0, 1, 0, dir_token++, 100, 5, 10);
  seq["type"] = send_new(0, 0, 0, 7, dir_token++, 100, 5, 10);
  seq["unknown_inst"] = send_new(0, 0, 0, 0, dir_token++, 999, 5, 10);
  seq["position_limit"] = send_new(1, 0, 0, 0, dir_token++, 100, 60, 10);
  seq["credit_limit"] = send_new(2, 0, 0, 0, dir_token++, 100, 20, 100);
  drain();
  expect_reason(0, seq["framing_short"], RSN_FRAMING, 0);
  expect_reason(0, seq["framing_long_cancel"], RSN_FRAMING, 0);
  expect_reason(0, seq["bad_type"], RSN_BAD_TYPE, 0);
  expect_reason(0, seq["bad_session"], RSN_BAD_SESSION, 0);
  expect_reason(1, seq["session_disabled"], RSN_SESSION_DISABLED, 0);
  expect_reason(0, seq["qty_zero"], RSN_QTY_ZERO, 0);
  expect_reason(0, seq["qty_max"], RSN_QTY_MAX, 0);
  expect_reason(0, seq["lot"], RSN_LOT_SIZE, 0);
  expect_reason(0, seq["notional"], RSN_NOTIONAL, 0);
  expect_reason(0, seq["collar_buy"], RSN_COLLAR, 0);
  expect_reason(0, seq["collar_sell"], RSN_COLLAR, 0);
  expect_reason(0, seq["collar_fraction"], RSN_COLLAR, 0);
  expect_reason(0, seq["collar_fraction_edge"], RSN_ACCEPT, 1);
  expect_reason(0, seq["no_ref"], RSN_NO_REF_PRICE, 0);
  expect_reason(0, seq["restricted"], RSN_RESTRICTED, 0);
  expect_reason(0, seq["side_byte"], RSN_SIDE_NOT_PERMITTED, 0);
  expect_reason(3, seq["side_sell"], RSN_SIDE_NOT_PERMITTED, 0);
  expect_reason(0, seq["type"], RSN_TYPE_NOT_PERMITTED, 0);
  expect_reason(0, seq["unknown_inst"], RSN_UNKNOWN_INSTRUMENT, 0);
  expect_reason(1, seq["position_limit"], RSN_POSITION_LIMIT, 0);
  expect_reason(2, seq["credit_limit"], RSN_CREDIT_LIMIT, 0);

  // order table checks
  t1 = dir_token++;
  t2 = dir_token++;
  seq["live"] = send_new(0, 0, 0, 0, t1, 100, 10, 100);
  drain();
  seq["dup"] = send_new(2, 0, 0, 0, t1, 100, 10, 100);
  seq["unknown_token"] = send_cancel(0, 0, 32'h0BAD_0BAD);
  seq["not_owner"] = send_cancel(1, 0, t1);
  drain();
  seq["mismatch"] = send_replace(0, 0, 1, t1, 100, 12, 100);
  seq["replace"] = send_replace(0, 0, 0, t1, 100, 20, 100);
  seq["replace_pending"] = send_replace(0, 0, 0, t1, 100, 25, 100);
  seq["cancel"] = send_cancel(0, 0, t1);
  seq["cancel_pending"] = send_cancel(0, 0, t1);
  seq["filled"] = send_new(0, 1, 0, 0, t2, 100, 10, 100);
  drain();
  report(1, RPT_FILL, 0, t2, 6, 0);
  drain();
  seq["below_filled"] = send_replace(0, 1, 0, t2, 100, 6, 100);
  drain();
  expect_reason(0, seq["live"], RSN_ACCEPT, 1);
  expect_reason(2, seq["dup"], RSN_DUP_TOKEN, 0);
  expect_reason(0, seq["unknown_token"], RSN_UNKNOWN_TOKEN, 0);
  expect_reason(1, seq["not_owner"], RSN_NOT_OWNER, 0);
  expect_reason(0, seq["mismatch"], RSN_REPLACE_MISMATCH, 0);
  expect_reason(0, seq["replace"], RSN_ACCEPT, 1);
  expect_reason(0, seq["replace_pending"], RSN_REPLACE_PENDING, 0);
  expect_reason(0, seq["cancel"], RSN_ACCEPT, 1);
  expect_reason(0, seq["cancel_pending"], RSN_CANCEL_PENDING, 0);
  expect_reason(0, seq["below_filled"], RSN_REPLACE_BELOW_FILLED, 0);

  // kill and mode
  // The cancel goes first, so it reaches its decision before the walker, which
  // would otherwise set the cancel pending of t2 itself.
  reg_write(RegKillGlobal, 1);
  seq["kill_global_cancel"] = send_cancel(0, 1, t2);
  seq["kill_global"] = send_new(0, 0, 0, 0, dir_token++, 100, 5, 10);
  drain();
  reg_read(RegStatus, status);
  if (!status[3]) error("STATUS global kill bit clear while the kill register is set");
  reg_write(RegKillGlobal, 0);
  reg_write(RegKillSession, 8'h08);
  seq["kill_session"] = send_new(0, 3, 0, 0, dir_token++, 100, 5, 10);
  seq["kill_other_session"] = send_new(0, 4, 0, 0, dir_token++, 100, 5, 10);
  drain();
  reg_write(RegKillSession, 0);
  set_mode_now(0, MODE_KILLED);
  seq["kill_account"] = send_new(0, 0, 0, 0, dir_token++, 100, 5, 10);
  drain();
  set_mode_now(0, MODE_DRAIN);
  seq["drain"] = send_new(0, 0, 0, 0, dir_token++, 100, 5, 10);
  drain();
  set_mode_now(0, MODE_ENFORCE);
  set_mode_now(1, MODE_MONITOR);
  seq["monitor"] = send_new(1, 0, 0, 0, dir_token++, 100, 60, 10);
  drain();
  set_mode_now(1, MODE_ENFORCE);
  expect_reason(0, seq["kill_global"], RSN_KILL_GLOBAL, 0);
  // The walker may set the order's cancel pending first. Either way the cancel passes the kill.
  if (dut_reason[key_of(0, seq["kill_global_cancel"])] != RSN_CANCEL_PENDING)
    expect_reason(0, seq["kill_global_cancel"], RSN_ACCEPT, 1);
  expect_reason(0, seq["kill_session"], RSN_KILL_SESSION, 0);
  expect_reason(0, seq["kill_other_session"], RSN_ACCEPT, 1);
  expect_reason(0, seq["kill_account"], RSN_KILL_ACCOUNT, 0);
  expect_reason(0, seq["drain"], RSN_DRAIN, 0);
  expect_reason(1, seq["monitor"], RSN_POSITION_LIMIT, 1);

  // firm limit last, since it holds for every account
  software.set_firm_limit(lpw_model_firm() + 500);
  commit();
  seq["firm"] = send_new(0, 0, 0, 0, dir_token++, 100, 10, 100);
  drain();
  expect_reason(0, seq["firm"], RSN_FIRM_LIMIT, 0);
  close_all();
  check_state(4);
endtask

// NOTIONAL AT BOTH 64-BIT LIMITS
task automatic test_notional();
  longint s1, s2, s3, s4, s5;
  directed_setup(4);
  software.set_limits(0, 64'h7FFF_FFFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF_FFFF,
                      64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000, 32'hFFFF_FFFF, 1, 1, 8'hFF);
  software.set_limits(1, 64'h7FFF_FFFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF_FFFF,
                      64'h7FFF_FFFF_FFFF_FFFE, 64'h8000_0000_0000_0001, 32'hFFFF_FFFF, 1, 1, 8'hFF);
  software.set_firm_limit(64'h7FFF_FFFF_FFFF_FFFF);
  commit();
  s1 = send_new(0, 0, 0, 0, dir_token++, 100, 4, 64'sh4000_0000_0000_0000);
  drain();
  s2 = send_new(0, 0, 1, 0, dir_token++, 100, 4, -64'sh4000_0000_0000_0000);
  drain();
  set_mode_now(0, MODE_MONITOR);
  s3 = send_new(0, 0, 1, 0, dir_token++, 100, 4, -64'sh4000_0000_0000_0000);
  drain();
  set_mode_now(0, MODE_ENFORCE);
  s4 = send_new(1, 0, 0, 0, dir_token++, 100, 4, 64'sh4000_0000_0000_0000);
  s5 = send_new(1, 0, 1, 0, dir_token++, 100, 4, -64'sh4000_0000_0000_0000);
  drain();
  expect_reason(0, s1, RSN_ACCEPT, 1);
  expect_reason(0, s2, RSN_OVERFLOW, 0);
  expect_reason(0, s3, RSN_OVERFLOW, 0);
  expect_reason(1, s4, RSN_NOTIONAL, 0);
  expect_reason(1, s5, RSN_NOTIONAL, 0);
  check_state(4);
  close_all();
  check_state(4);
endtask

// LATE FRAMING AFTER ACCEPT
task automatic test_late_framing();
  lpw_tb_msg_t msg;
  longint s[5];
  int unsigned token;
  directed_setup(4);
  reg_write(RegStallLimit, 40);

  // tail ends at beat 4
  msg = make_order(MSG_NEW, 0, 0, 0, dir_token++, 100, 10, 50, client_of(0));
  msg.last_at = 4;
  s[0] = send_msg(0, msg);
  drain();

  // no tlast on beat 7
  msg = make_order(MSG_NEW, 1, 0, 0, dir_token++, 100, 10, 50, client_of(0));
  msg.beats.push_back(64'hEE);
  msg.beats.push_back(64'hEF);
  msg.gaps.push_back(0);
  msg.gaps.push_back(0);
  msg.last_at = 9;
  s[1] = send_msg(0, msg);
  drain();

  // replace whose tail ends at beat 5 settles to its old terms
  token = dir_token++;
  s[2]  = send_new(1, 2, 0, 0, token, 100, 10, 50);
  drain();
  msg = make_order(MSG_REPLACE, 2, 0, 0, token, 100, 30, 50, client_of(1));
  msg.last_at = 5;
  s[3] = send_msg(1, msg);
  drain();

  // tail stalled past the stall limit
  msg = make_order(MSG_NEW, 3, 0, 0, dir_token++, 100, 10, 50, client_of(2));
  msg.stall = 1;
  msg.stall_at = 5;
  s[4] = send_msg(2, msg);
  while (!strat[2].stalled()) @(negedge clk);
  lpw_model_mark_stalled(2);
  repeat (300) @(negedge clk);
  strat[2].release_stall = 1;
  drain();
  expect_reason(0, s[0], RSN_ACCEPT, 1);
  expect_reason(0, s[1], RSN_ACCEPT, 1);
  expect_reason(1, s[3], RSN_ACCEPT, 1);
  expect_reason(2, s[4], RSN_ACCEPT, 1);
  check_state(4);
  if (lpw_model_live_orders() != 1) error("late framing: cut orders still live in the model");
  close_all();
  check_state(4);
endtask

// AUDIT SINK STALLED UNDER FULL LOAD
task automatic test_audit_stall();
  setup_default(4);
  set_mode_now(1, MODE_MONITOR);
  pct_error  = 0;
  gen_budget = gen_count + 3000;
  set_traffic(1);
  repeat (500) @(negedge clk);
  aud_ready_pct = 0;
  watchdog = 6000;
  repeat (3000) @(negedge clk);
  aud_ready_pct = 35;
  repeat (2000) @(negedge clk);
  aud_ready_pct = 100;
  while (gen_count < gen_budget) @(negedge clk);
  set_traffic(0);
  drain();
  check_state(4);
  if (count_reason(RSN_FAIL_CLOSED) == 0) error("audit stall: no FAIL_CLOSED verdict seen");
endtask

// AUDIT SINK STOPPED UNDER FULL LOAD
// Every port sends at full rate while the audit sink takes nothing, long enough for the FIFO to fill,
// the gate to fail closed and the grants to stop. Once the sink runs again every grant must have
// its record, in order, and the model's admission must have held the grants back.
task automatic test_audit_full_stop();
  longint grants0, records0, grants_stopped;
  setup_default(4);
  pct_new = 50;
  pct_cancel = 25;
  pct_error = 0;
  gap_pct = 0;
  fill_bg_pct = 150;
  watchdog = 8000;
  for (int p = 0; p < 8; p++) begin
    sess[p].delay_max = 8;
    sess[p].fill_pct  = 90;
  end
  grants0 = lpw_model_stat(0);
  records0 = verdicts_seen;
  gen_budget = gen_count + 6000;
  set_traffic(1);
  repeat (1000) @(negedge clk);

  // sink stopped
  aud_ready_pct = 0;
  repeat (1000) @(negedge clk);
  grants_stopped = lpw_model_stat(0);
  repeat (2000) @(negedge clk);
  if (lpw_model_stat(0) != grants_stopped)
    error($sformatf("audit full stop: %0d grants with the audit sink stopped and the FIFO full",
                    lpw_model_stat(0) - grants_stopped));

  // sink released
  aud_ready_pct = 100;
  repeat (500) @(negedge clk);
  if (lpw_model_stat(0) == grants_stopped) error("audit full stop: grants did not resume");
  while (gen_count < gen_budget) @(negedge clk);
  set_traffic(0);
  drain();
  if (verdicts_seen - records0 != lpw_model_stat(0) - grants0)
    error($sformatf("audit full stop: %0d verdict records for %0d grants", verdicts_seen - records0,
                    lpw_model_stat(0) - grants0));
  if (count_reason(RSN_FAIL_CLOSED) == 0) error("audit full stop: no FAIL_CLOSED verdict seen");
  check_state(4);
endtask

// SIDE BYTE OF A REPLACE
// The side is bit 0 of the side byte, and account 1 in monitor mode lets a side byte of 3 through
// as a sell, with SIDE_NOT_PERMITTED waived in its audit record. A replace matches its order on
// that bit, and with a cancel pending it gets CANCEL_PENDING.
task automatic test_replace_side_byte();
  longint s[5];
  directed_setup(4);
  set_mode_now(1, MODE_MONITOR);

  // order and replace with side byte 3
  s[0] = send_new(1, 0, 3, 0, 32'h0D00_0001, 100, 5, 10);
  drain();
  s[1] = send_replace(1, 0, 3, 32'h0D00_0001, 100, 6, 10);
  drain();
  expect_reason(1, s[0], RSN_SIDE_NOT_PERMITTED, 1);
  expect_reason(1, s[1], RSN_SIDE_NOT_PERMITTED, 1);
  report(0, RPT_REPLACE_ACK, 0, 32'h0D00_0001, 0, 0);
  drain();

  // side byte 2 is a buy
  s[2] = send_replace(1, 0, 2, 32'h0D00_0001, 100, 7, 10);
  drain();
  expect_reason(1, s[2], RSN_REPLACE_MISMATCH, 0);

  // cancel pending ahead of a replace with side byte 3
  s[3] = send_cancel(1, 0, 32'h0D00_0001);
  drain();
  s[4] = send_replace(1, 0, 3, 32'h0D00_0001, 100, 2, 10);
  drain();
  expect_reason(1, s[3], RSN_ACCEPT, 1);
  expect_reason(1, s[4], RSN_CANCEL_PENDING, 0);
  close_all();
  check_state(4);
endtask

// SIDE BIT OF A REPLACE AGAINST ANOTHER SIDE BYTE
// A sell order with side byte 3 replaced with side byte 1, and a sell with side byte 1 replaced with
// side byte 3: both keep the side, so neither is a mismatch.
task automatic test_replace_side_bit();
  longint s[4];
  directed_setup(4);
  set_mode_now(1, MODE_MONITOR);
  s[0] = send_new(1, 0, 3, 0, 32'h0D00_0011, 100, 5, 10);
  s[1] = send_new(1, 0, 1, 0, 32'h0D00_0012, 100, 5, 10);
  drain();
  s[2] = send_replace(1, 0, 1, 32'h0D00_0011, 100, 6, 10);
  s[3] = send_replace(1, 0, 3, 32'h0D00_0012, 100, 6, 10);
  drain();
  expect_reason(1, s[0], RSN_SIDE_NOT_PERMITTED, 1);
  expect_reason(1, s[1], RSN_ACCEPT, 1);
  expect_reason(1, s[2], RSN_ACCEPT, 1);
  expect_reason(1, s[3], RSN_SIDE_NOT_PERMITTED, 1);
  close_all();
  check_state(4);
endtask

// ONE STRATEGY STALLS ITS REJECT STREAM
task automatic test_reject_stall();
  setup_default(4);
  rej_ready_pct[4] = 0;
  pct_error = 0;
  gen_budget = gen_count + 2000;
  for (int p = 0; p < 8; p++) if (p != 4) gen_on[p] = 1;
  for (int i = 0; i < 40; i++) void'(send_new(4, 0, 0, 0, dir_token++, 999, 5, 10));
  repeat (3000) @(negedge clk);
  for (int p = 0; p < 8; p++) begin
    int waited;
    waited = max_staged_wait[p];
    if (p != 4 && waited > 7)
      error($sformatf("reject stall: port %0d waited %0d slots once staged", p, waited));
  end
  rej_ready_pct[4] = 100;
  while (gen_count < gen_budget) @(negedge clk);
  set_traffic(0);
  drain();
  check_state(4);
endtask

// FILL BETWEEN TWO ORDERS ON ONE POSITION
// Slots from the slot rule: an order's header ending in H is granted in the first even cycle after
// H. A report ending in H_r is granted in the first odd cycle from H_r + 2 and placed in the report
// cycle two cycles after that grant, so it is ahead of an order exactly when its report cycle is
// earlier than the order's grant.
function automatic longint order_grant_of(longint header);
  return (((header + 1 - start_cycle) & 1) == 0) ? header + 1 : header + 2;
endfunction

function automatic longint report_cycle_of(longint last);
  return (((last + 2 - start_cycle) & 1) == 1) ? last + 4 : last + 5;
endfunction

task automatic even_cycle();
  while (((cycle - start_cycle) & 1) != 0) @(negedge clk);
endtask

task automatic test_fill_between();
  int ahead, behind;
  directed_setup(4);
  software.set_limits(0, 64'd1_000_000_000_000, 64'd20, 64'd100_000_000, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
  commit();
  ahead  = 0;
  behind = 0;
  for (int offset = -8; offset <= 8; offset++) begin
    int unsigned ts, ta, tb, tn;
    longint sb, grant, fill_cycle;
    bit fill_ahead;
    ts = dir_token++;
    ta = dir_token++;
    tb = dir_token++;
    tn = dir_token++;
    void'(send_new(0, 0, 1, 0, ts, 100, 10, 50));
    void'(send_new(0, 0, 0, 0, ta, 100, 15, 50));
    drain();

    // the sell fill moves long from 15 to 5, so the second buy of 12 passes the limit of 20 only
    // when the fill is ahead of it
    even_cycle();
    if (offset < 0) begin
      report(0, RPT_FILL, 0, ts, 10, 0);
      repeat (-offset) @(negedge clk);
      sb = send_new(0, 0, 0, 0, tb, 100, 12, 50);
    end else begin
      sb = send_new(0, 0, 0, 0, tb, 100, 12, 50);
      report(0, RPT_FILL, 0, ts, 10, offset);
    end
    drain();
    grant = order_grant_of(header_end[0]);
    fill_cycle = report_cycle_of(report_end[0]);
    fill_ahead = fill_cycle < grant;
    if (fill_ahead) ahead++;
    else behind++;
    expect_reason(0, sb, fill_ahead ? RSN_ACCEPT : RSN_POSITION_LIMIT, fill_ahead);

    report(0, RPT_CANCEL_ACK, 0, ta, 0, 0);
    report(0, RPT_CANCEL_ACK, 0, tb, 0, 0);
    drain();
    void'(send_new(0, 0, 0, 0, tn, 100, 10, 50));
    drain();
    report(0, RPT_FILL, 0, tn, 10, 0);
    drain();
  end
  $display("fill between: fill ahead of the second order %0d times, behind %0d times", ahead,
           behind);
  if (ahead == 0 || behind == 0) error("fill between: the sweep did not reach both orders");
  check_state(4);
endtask

// REPLACE BELOW FILLED RACING A FILL, AND FILLS AGAINST REPLACES AND CANCELS
task automatic test_replace_race();
  int below, settled;
  directed_setup(4);
  below   = 0;
  settled = 0;
  for (int offset = -8; offset <= 8; offset++) begin
    int unsigned token;
    longint sr, grant, fill_cycle;
    bit fill_ahead;
    token = dir_token++;
    void'(send_new(0, 0, 0, 0, token, 100, 20, 50));
    drain();

    // a fill of 10 ahead of the replace to 8 makes it REPLACE_BELOW_FILLED
    even_cycle();
    if (offset < 0) begin
      report(0, RPT_FILL, 0, token, 10, 0);
      repeat (-offset) @(negedge clk);
      sr = send_replace(0, 0, 0, token, 100, 8, 50);
    end else begin
      sr = send_replace(0, 0, 0, token, 100, 8, 50);
      report(0, RPT_FILL, 0, token, 10, offset);
    end
    drain();
    grant = order_grant_of(header_end[0]);
    fill_cycle = report_cycle_of(report_end[0]);
    fill_ahead = fill_cycle < grant;
    expect_reason(0, sr, fill_ahead ? RSN_REPLACE_BELOW_FILLED : RSN_ACCEPT, !fill_ahead);
    if (fill_ahead) below++;
    if (dut_accept[key_of(0, sr)]) begin
      settled++;
      report(0, (offset % 2) ? RPT_REPLACE_ACK : RPT_EXCH_REJECT, (offset % 2) ? 0 : MSG_REPLACE,
             token, 0, 0);
      drain();
    end
    close_all();
  end
  $display("replace race: below filled %0d, accepted then settled %0d", below, settled);
  if (below == 0 || settled == 0) error("replace race: the sweep did not reach both orders");

  // fill against a cancel in flight
  for (int d = 0; d < 16; d++) begin
    int unsigned token;
    token = dir_token++;
    void'(send_new(0, 1, 1, 0, token, 107, 20, 50));
    drain();
    void'(send_cancel(0, 1, token));
    report(1, RPT_FILL, 0, token, 5, d);
    drain();
    report(1, RPT_CANCEL_ACK, 0, token, 0, 0);
    drain();
  end
  check_state(4);
endtask

// NEW ORDER AND ITS OWN CANCEL RIGHT BEHIND IT
task automatic test_new_cancel();
  longint s[4];
  int unsigned token;
  directed_setup(4);
  token = dir_token++;
  s[0]  = send_new(0, 2, 0, 0, token, 100, 10, 50);
  s[1]  = send_cancel(0, 2, token);
  token = dir_token++;
  s[2]  = send_new(0, 2, 0, 0, token, 100, 0, 50);
  s[3]  = send_cancel(0, 2, token);
  drain();
  expect_reason(0, s[0], RSN_ACCEPT, 1);
  expect_reason(0, s[1], RSN_ACCEPT, 1);
  expect_reason(0, s[2], RSN_QTY_ZERO, 0);
  expect_reason(0, s[3], RSN_UNKNOWN_TOKEN, 0);
  close_all();
  check_state(4);
endtask

// LIMIT COMMIT BETWEEN TWO ORDERS OF ONE PORT, AND BACK-TO-BACK COMMITS
task automatic test_commit();
  int old_seen, new_seen;
  logic [31:0] status;
  longint sa, sb;
  directed_setup(4);
  old_seen = 0;
  new_seen = 0;
  for (int d = 0; d < 24; d++) begin
    software.set_limits(0, 64'd1500, 64'd100_000_000, 64'd100_000_000, 64'sd1 <<< 60,
                        -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
    axil_sync();
    sa = send_new(0, 0, 0, 0, dir_token++, 100, 10, 100);
    sb = send_new(0, 0, 0, 0, dir_token++, 100, 10, 100);
    repeat (d) @(negedge clk);
    reg_write(RegCtrl, 1);
    drain();
    if (dut_accept[key_of(0, sb)]) old_seen++;
    else new_seen++;
    commit_wait();
    generous_limits(0);
    commit();
    close_all();
  end
  $display("commit between orders: old limits %0d, new limits %0d", old_seen, new_seen);
  if (old_seen == 0 || new_seen == 0) error("commit: the sweep did not reach both sides");

  // two commits back to back
  reg_read(RegStatus, status);
  software.set_limits(0, 64'd500, 64'd100_000_000, 64'd100_000_000, 64'sd1 <<< 60, -(64'sd1 <<< 60),
                      1_000_000, 1, 1, 8'h7F);
  axil_sync();
  reg_write(RegCtrl, 1);
  reg_write(RegCtrl, 1);
  commit_wait();
  sa = send_new(0, 0, 0, 0, dir_token++, 100, 10, 100);
  drain();
  expect_reason(0, sa, RSN_CREDIT_LIMIT, 0);
  generous_limits(0);
  commit();
  check_state(4);
endtask

task automatic commit_wait();
  logic [31:0] status;
  int polls;
  polls = 0;
  do begin
    reg_read(RegStatus, status);
    polls++;
  end while (status[1] && polls < 2000);
  if (status[1]) error("commit busy never clears");
endtask

// A REPLACE IS CHECKED AGAINST THE ORDER'S OWN ACCOUNT
task automatic test_account_move();
  longint s[4];
  int unsigned token;
  directed_setup(4);
  software.set_limits(2, 64'd1_000_000, 64'd100_000_000, 64'd100_000_000, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
  software.set_limits(3, 64'd10_000_000, 64'd100_000_000, 64'd100_000_000, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
  commit();
  token = dir_token++;
  s[0]  = send_new(2, 0, 0, 0, token, 100, 1000, 900);
  drain();
  software.set_session(2, 0, 1, 3);
  commit();
  s[1] = send_replace(2, 0, 0, token, 100, 1500, 900);
  drain();
  set_mode_now(2, MODE_KILLED);
  s[2] = send_replace(2, 0, 0, token, 100, 1001, 900);
  s[3] = send_new(2, 0, 0, 0, dir_token++, 100, 10, 900);
  drain();
  expect_reason(2, s[0], RSN_ACCEPT, 1);
  expect_reason(2, s[1], RSN_CREDIT_LIMIT, 0);
  expect_reason(2, s[2], RSN_KILL_ACCOUNT, 0);
  expect_reason(2, s[3], RSN_ACCEPT, 1);
  set_mode_now(2, MODE_ENFORCE);
  close_all();
  check_state(4);
endtask

// REPORT HOLD: CANCEL STREAMS NEVER HOLD A REPORT, REPLACES HOLD FOR ONE WINDOW
task automatic test_report_hold();
  int unsigned token;
  longint earlier, sent_at, limit_cycle;
  int held;
  directed_setup(4);
  token = dir_token++;
  void'(send_new(0, 0, 0, 0, token, 100, 50, 50));
  drain();
  for (int i = 0; i < 60; i++) void'(send_cancel(0, 0, token));
  repeat (12) @(negedge clk);
  earlier = sess[0].reports_sent;
  report(0, RPT_FILL, 0, token, 5, 0);
  sent_at = cycle;
  while (sess[0].reports_sent == earlier && cycle - sent_at < 400) @(negedge clk);
  if (sess[0].reports_sent == earlier)
    error("report hold: a fill waited 400 cycles behind a stream of cancels");
  else if (!strat[0].busy())
    error("report hold: the cancel stream ended before the fill was taken");
  drain();
  report(0, RPT_CANCEL_ACK, 0, token, 0, 0);
  drain();

  // replace with a fill in the same slot, then a second replace while the fill is held
  held = 0;
  for (int d = 0; d < 12; d++) begin
    longint s1, s2;
    token = dir_token++;
    void'(send_new(0, 0, 0, 0, token, 100, 50, 50));
    drain();
    // The first replace is rejected, so the second one is not REPLACE_PENDING, but it still holds
    // the fill for its window.
    s1 = send_replace(0, 0, 0, token, 100, 0, 50);
    s2 = send_replace(0, 0, 0, token, 100, 70, 50);
    report(0, RPT_FILL, 0, token, 5, d);
    drain();
    if (dut_reason[key_of(0, s2)] == RSN_REPLACE_HELD) held++;
    report(0, RPT_CANCEL_ACK, 0, token, 0, 0);
    drain();
  end
  $display("report hold: REPLACE_HELD seen %0d times", held);
  if (held == 0) error("report hold: no REPLACE_HELD seen");
  check_state(4);
  close_all();
  check_state(4);
endtask

// POSITION SET FULL, INDEX FULL AND RECORDS FULL
task automatic test_tables();
  int unsigned ids[$];
  int target;
  lpw_tb_inst_t inst;
  longint s[6];
  int unsigned tokens[$];
  int unsigned pair;
  directed_setup(2);

  // five instruments of account 0 in one position set
  target = -1;
  for (int unsigned id = 5000; ids.size() < 5; id++) begin
    int set;
    set = lpw_model_pos_hash(id, 0) & (PosSets - 1);
    if (target < 0) target = set;
    if (set == target) ids.push_back(id);
  end
  inst.lot = 1;
  inst.restricted = 0;
  inst.collar_mode = 0;
  inst.collar_ticks = 0;
  inst.collar_frac = 0;
  inst.ref_valid = 1;
  inst.ref_price = 10;
  foreach (ids[i]) begin
    inst.id = ids[i];
    software.place_instrument(inst);
  end
  axil_sync();
  for (int i = 0; i < 5; i++) s[i] = send_new(0, 0, 0, 0, 32'h0200_0000 + i, ids[i], 5, 10);
  drain();
  for (int i = 0; i < 4; i++) expect_reason(0, s[i], RSN_ACCEPT, 1);
  expect_reason(0, s[4], RSN_POSITION_SET_FULL, 0);

  // a free landing next to the order that needs the way
  for (int d = 0; d < 10; d++) begin
    longint sn;
    report(0, RPT_CANCEL_ACK, 0, 32'h0200_0000, 0, d);
    sn = send_new(0, 0, 0, 0, 32'h0300_0000 + d, ids[4], 5, 10);
    drain();
    if (dut_accept[key_of(0, sn)]) begin
      report(0, RPT_CANCEL_ACK, 0, 32'h0300_0000 + d, 0, 0);
      drain();
    end
    void'(send_new(0, 0, 0, 0, 32'h0200_0000, ids[0], 5, 10));
    drain();
  end
  close_all();
  check_state(4);

  // seventeen tokens of session 0 with the same pair of index buckets
  pair = '1;
  for (int unsigned t = 1; tokens.size() < 17; t++) begin
    int unsigned h, p;
    h = lpw_model_token_hash(t, 0);
    p = ((h[27:16] & (IdxBuckets - 1)) << 16) | (h[11:0] & (IdxBuckets - 1));
    if (pair == '1) pair = p;
    if (p == pair) tokens.push_back(t);
  end
  foreach (tokens[i]) void'(send_new(i % 8, 0, 0, 0, tokens[i], 100, 1, 10));
  drain();
  if (count_reason(RSN_INDEX_FULL) != 1) error("tables: INDEX_FULL not seen exactly once");
  close_all();
  check_state(4);

  // more orders than records
  for (int i = 0; i < NumRecords + 8; i++)
    void'(send_new(i % 8, (i / 8) % 8, 0, 0, 32'h0400_0000 + i, 100, 1, 10));
  drain(200000);
  if (count_reason(RSN_RECORDS_FULL) == 0) error("tables: RECORDS_FULL not seen");
  check_state(4);
  close_all();
  check_state(4);
endtask

// KILL PINS, WITH A MONITOR ACCOUNT
task automatic test_kill();
  int earlier, later;
  directed_setup(4);
  set_mode_now(1, MODE_MONITOR);
  earlier = 0;
  later   = 0;
  for (int d = 0; d < 16; d++) begin
    longint s1;
    s1 = send_new(1, 0, 0, 0, dir_token++, 100, 5, 10);
    repeat (d) @(negedge clk);
    kill_global_next = 1;
    drain();
    if (dut_reason[key_of(1, s1)] == RSN_KILL_GLOBAL) later++;
    else earlier++;
    void'(send_new(1, 0, 0, 0, dir_token++, 100, 5, 10));
    drain();
    kill_global_next = 0;
    repeat (4) @(negedge clk);
    close_all();
  end
  $display("kill pin: order before the kill %0d, after %0d", earlier, later);
  if (earlier == 0 || later == 0) error("kill pin: the sweep did not reach both sides");
  kill_session_next = 8'h04;
  repeat (4) @(negedge clk);
  for (int s = 0; s < 8; s++) void'(send_new(0, s, 0, 0, dir_token++, 100, 5, 10));
  drain();
  kill_session_next = 0;
  repeat (4) @(negedge clk);
  close_all();
  check_state(4);
  begin
    logic [31:0] value;
    reg_read(RegWalkerStatus, value);
    if (value[0]) error("WALKER_STATUS busy after the sweeps");
    reg_read(RegWalkerCancels, value);
    if (value != 32'(walker_cancels))
      error($sformatf("WALKER_CANCELS %0d, %0d walker cancels seen", value, walker_cancels));
    reg_read(RegWalkerPasses, value);
    if (value == 0) error("WALKER_PASSES 0 after the kills");
  end
endtask

// FEED PORT UNDER RANDOM ORDER TRAFFIC
task automatic test_feed_port();
  setup_default(4);
  run_feed_port();
endtask

// MODEL-CHECKING COUNTEREXAMPLES
task automatic expect_records_in_use(int count, string where);
  logic [31:0] live_reg;
  reg_read(RegLiveOrders, live_reg);
  if (live_reg[15:0] != 16'(count))
    error($sformatf("%s: LIVE_ORDERS %0d, expected %0d", where, live_reg[15:0], count));
endtask

function automatic bit verdict_is(int port, longint seq, int reason);
  return dut_reason.exists(key_of(port, seq)) && dut_reason[key_of(port, seq)] == reason;
endfunction

// Two new orders for one key in consecutive slots
task automatic test_dup_next_slot();
  longint s0, s1;
  bit one_each;
  directed_setup(4);
  even_cycle();
  s0 = send_new(0, 0, 0, 0, 32'h40, 100, 5, 10);
  s1 = send_new(1, 0, 0, 0, 32'h40, 100, 5, 10);
  drain();
  one_each = verdict_is(0, s0, RSN_ACCEPT) && verdict_is(1, s1, RSN_DUP_TOKEN);
  one_each |= verdict_is(0, s0, RSN_DUP_TOKEN) && verdict_is(1, s1, RSN_ACCEPT);
  if (!one_each) error("dup token: expected one accept and one DUP_TOKEN");
  expect_records_in_use(1, "dup token");
  check_state(4);
  close_all();
  check_state(4);
endtask

// A fill frees a key and a new order for it is granted in the next order cycle
task automatic test_reuse_after_free();
  int next_slot;
  directed_setup(4);
  next_slot = 0;
  for (int lead = 1; lead <= 8; lead++) begin
    longint s1, grant, fill_cycle;
    void'(send_new(0, 0, 0, 0, 32'h60, 100, 1, 10));
    drain();
    even_cycle();
    report(0, RPT_FILL, 0, 32'h60, 1, 0);
    repeat (lead) @(negedge clk);
    s1 = send_new(0, 0, 0, 0, 32'h60, 100, 1, 10);
    drain();
    grant = order_grant_of(header_end[0]);
    fill_cycle = report_cycle_of(report_end[0]);
    if (grant == fill_cycle + 1) next_slot++;
    if (fill_cycle < grant) expect_reason(0, s1, RSN_ACCEPT, 1);
    report(0, RPT_CANCEL_ACK, 0, 32'h60, 0, 0);
    drain();
  end
  if (next_slot == 0) error("reuse after free: no order granted in the cycle after the fill");
  check_state(4);
endtask

// A full fill in the report cycle of a cancel's slot, or of the next slot. The fill goes out
// two cycles ahead of the cancel or with it.
task automatic test_fill_races_cancel();
  int same_slot, next_slot;
  directed_setup(4);
  same_slot = 0;
  next_slot = 0;
  for (int lead = 2; lead >= 0; lead -= 2) begin
    longint sc, sn1, sn2, grant, fill_cycle;
    void'(send_new(0, 0, 0, 0, 32'h50, 100, 1, 10));
    drain();
    even_cycle();
    report(0, RPT_FILL, 0, 32'h50, 1, 0);
    repeat (lead) @(negedge clk);
    sc = send_cancel(0, 0, 32'h50);
    @(negedge clk);
    grant = -1;
    while (strat[0].busy()) @(negedge clk);
    grant = order_grant_of(header_end[0]);
    sn1   = send_new(0, 0, 0, 0, 32'h50, 100, 1, 10);
    drain();
    fill_cycle = report_cycle_of(report_end[0]);
    if (fill_cycle == grant + 1) same_slot++;
    if (fill_cycle == grant + 3) next_slot++;
    expect_reason(0, sc, RSN_ACCEPT, 1);
    expect_reason(0, sn1, RSN_DUP_TOKEN, 0);
    expect_records_in_use(1, "fill races cancel, cancel unanswered");
    check_state(4);
    report(0, RPT_EXCH_REJECT, MSG_CANCEL, 32'h50, 0, 0);
    drain();
    expect_records_in_use(0, "fill races cancel, cancel rejected");
    sn2 = send_new(0, 0, 0, 0, 32'h50, 100, 1, 10);
    drain();
    expect_reason(0, sn2, RSN_ACCEPT, 1);
    report(0, RPT_CANCEL_ACK, 0, 32'h50, 0, 0);
    drain();
  end
  $display("fill races cancel: fill in the same slot %0d times, next slot %0d times", same_slot,
           next_slot);
  if (same_slot == 0 || next_slot == 0) error("fill races cancel: the sweep missed a slot");
  check_state(4);
endtask

// Two accounts miss one position set that has one free way
task automatic test_two_misses_one_set();
  int unsigned first_id, second_id, filler[$];
  int set;
  lpw_tb_inst_t inst;
  longint s0, s1;
  bit one_each;
  directed_setup(2);

  // The position hash of one instrument differs between two accounts by a constant, so account 1
  // trades a second instrument that falls in the same set.
  first_id = 7000;
  set = lpw_model_pos_hash(first_id, 0) & (PosSets - 1);
  second_id = 0;
  for (int unsigned id = 7001; second_id == 0; id++) begin
    if ((lpw_model_pos_hash(id, 1) & (PosSets - 1)) == set) second_id = id;
  end
  for (int unsigned id = 8000; filler.size() < 3; id++) begin
    if ((lpw_model_pos_hash(id, 0) & (PosSets - 1)) == set) filler.push_back(id);
  end
  inst.lot = 1;
  inst.restricted = 0;
  inst.collar_mode = 0;
  inst.collar_ticks = 0;
  inst.collar_frac = 0;
  inst.ref_valid = 1;
  inst.ref_price = 10;
  inst.id = first_id;
  software.place_instrument(inst);
  inst.id = second_id;
  software.place_instrument(inst);
  foreach (filler[i]) begin
    inst.id = filler[i];
    software.place_instrument(inst);
  end
  axil_sync();
  foreach (filler[i]) void'(send_new(0, 0, 0, 0, 32'h0500_0000 + i, filler[i], 5, 10));
  drain();
  even_cycle();
  s0 = send_new(0, 1, 0, 0, 32'h0510_0000, first_id, 5, 10);
  s1 = send_new(1, 1, 0, 0, 32'h0510_0001, second_id, 5, 10);
  drain();
  one_each = verdict_is(0, s0, RSN_ACCEPT) && verdict_is(1, s1, RSN_POSITION_SET_FULL);
  one_each |= verdict_is(0, s0, RSN_POSITION_SET_FULL) && verdict_is(1, s1, RSN_ACCEPT);
  if (!one_each) error("two misses: expected one accept and one POSITION_SET_FULL");
  check_state(4);
  close_all();
  check_state(4);
endtask

// A fill held by a stream of cancels and replaces of its key is granted within one window
task automatic test_hold_bound();
  longint fill_end, next_end, sent;
  int held;
  directed_setup(4);
  void'(send_new(0, 0, 0, 0, 32'h70, 100, 3, 10));
  void'(send_new(4, 0, 1, 0, 32'h71, 100, 10, 10));
  drain();
  report(0, RPT_FILL, 0, 32'h70, 1, 0);
  drain();

  // Port 0 replaces to 1, at the filled quantity, so its replaces fail only REPLACE_BELOW_FILLED
  // (26) and show REPLACE_HELD (25) while a report is held. The other ports are not the owner.
  for (int i = 0; i < 40; i++) begin
    for (int p = 0; p < 4; p++) begin
      if (p == 0) void'(send_replace(0, 0, 0, 32'h70, 100, 1, 10));
      else if ((i + p) % 2 == 0) void'(send_cancel(p, 0, 32'h70));
      else void'(send_replace(p, 0, 0, 32'h70, 100, 3, 10));
    end
  end
  // All replaces of the key share lane 0, so only the owner's first two are granted eight cycles
  // apart. The fill comes right away, to be held between them and meet the second.
  repeat (2) @(negedge clk);
  sent = sess[0].reports_sent;
  report(0, RPT_FILL, 0, 32'h70, 1, 0);
  for (int i = 0; i < 3; i++) report(0, RPT_FILL, 0, 32'h71, 1, 0);
  while (sess[0].reports_sent < sent + 1) @(negedge clk);
  fill_end = report_end[0];
  while (sess[0].reports_sent < sent + 2) @(negedge clk);
  next_end = report_end[0];
  if (!strat[0].busy()) error("hold bound: the order stream ended before the fills were taken");

  // The next report can finish only after the held one's last grant is final, at most twelve
  // cycles after it could first be granted and two more for its lookup.
  if (next_end > fill_end + 2 + 12 + 2 + 8)
    error($sformatf("hold bound: next report %0d cycles after the fill", next_end - fill_end));
  drain();
  held = count_reason(RSN_REPLACE_HELD);
  $display("hold bound: next report %0d cycles after the fill, REPLACE_HELD %0d",
           next_end - fill_end, held);
  if (held == 0) error("hold bound: no REPLACE_HELD seen");
  check_state(4);
  close_all();
  check_state(4);
endtask

// An exchange reject of a new order with a replace pending closes it but keeps the key
task automatic test_reject_new_replace_pending();
  longint s[4];
  logic [31:0] free_before, free_after;
  directed_setup(4);
  reg_read(RegFreePointers, free_before);
  s[0] = send_new(0, 0, 0, 0, 32'h20, 100, 2, 10);
  s[1] = send_replace(0, 0, 0, 32'h20, 100, 1, 10);
  drain();
  expect_reason(0, s[0], RSN_ACCEPT, 1);
  expect_reason(0, s[1], RSN_ACCEPT, 1);
  report(0, RPT_EXCH_REJECT, MSG_NEW, 32'h20, 0, 0);
  drain();
  if (lpw_model_open_orders() != 0 || lpw_model_credit(0) != 0)
    error("reject of new: the model still holds the order open");
  expect_records_in_use(1, "reject of new with a replace pending");
  check_state(4);
  s[2] = send_new(0, 0, 0, 0, 32'h20, 100, 1, 10);
  s[3] = send_replace(0, 0, 0, 32'h20, 100, 2, 10);
  drain();
  expect_reason(0, s[2], RSN_DUP_TOKEN, 0);
  expect_reason(0, s[3], RSN_REPLACE_PENDING, 0);
  report(0, RPT_EXCH_REJECT, MSG_REPLACE, 32'h20, 0, 0);
  drain();
  expect_records_in_use(0, "replace answered");
  reg_read(RegFreePointers, free_after);
  if (free_after != free_before)
    error($sformatf("reject of new: FREE_POINTERS %0d, expected %0d", free_after, free_before));
  report(0, RPT_REPLACE_ACK, 0, 32'h20, 0, 0);
  drain();
  check_state(4);
endtask

// A replace answer that leaves no leaves closes the order even with a cancel pending
task automatic test_settle_close();
  longint s[3];
  directed_setup(4);

  // exchange reject of the replace, old terms at or below the filled quantity
  s[0] = send_new(0, 0, 0, 0, 32'h80, 100, 2, 330);
  s[1] = send_replace(0, 0, 0, 32'h80, 100, 21, 330);
  s[2] = send_cancel(0, 0, 32'h80);
  drain();
  foreach (s[i]) expect_reason(0, s[i], RSN_ACCEPT, 1);
  report(0, RPT_FILL, 0, 32'h80, 2, 0);
  drain();
  report(0, RPT_EXCH_REJECT, MSG_REPLACE, 32'h80, 0, 0);
  drain();
  if (lpw_model_open_orders() != 0 || lpw_model_credit(0) != 0)
    error("settle close: the model holds the order open after the replace reject");
  expect_records_in_use(1, "replace rejected, cancel pending");
  check_state(4);
  report(0, RPT_EXCH_REJECT, MSG_CANCEL, 32'h80, 0, 0);
  drain();
  expect_records_in_use(0, "cancel rejected");
  check_state(4);

  // replace ack with new terms at or below the filled quantity
  s[0] = send_new(0, 0, 0, 0, 32'h81, 100, 5, 330);
  s[1] = send_replace(0, 0, 0, 32'h81, 100, 3, 330);
  s[2] = send_cancel(0, 0, 32'h81);
  drain();
  foreach (s[i]) expect_reason(0, s[i], RSN_ACCEPT, 1);
  report(0, RPT_FILL, 0, 32'h81, 4, 0);
  drain();
  report(0, RPT_REPLACE_ACK, 0, 32'h81, 0, 0);
  drain();
  expect_records_in_use(1, "replace acked, cancel pending");
  check_state(4);
  report(0, RPT_CANCEL_ACK, 0, 32'h81, 0, 0);
  drain();
  expect_records_in_use(0, "cancel acked");
  check_state(4);
endtask

// Orders freed by reports in consecutive report cycles
task automatic test_frees_back_to_back();
  directed_setup(4);
  for (int round = 0; round < 3; round++) begin
    int unsigned base;
    base = 32'h0900_0000 + 16 * round;
    for (int s = 0; s < 8; s++) void'(send_new(s, s, 0, 0, base + s, 100, 4, 10));
    drain();
    for (int s = 0; s < 8; s++) begin
      case (round)
        0: report(s, RPT_FILL, 0, base + s, 4, 0);
        1: report(s, RPT_CANCEL_ACK, 0, base + s, 0, 0);
        default: report(s, (s % 2) ? RPT_UNSOL_CANCEL : RPT_FILL, 0, base + s, 4, 0);
      endcase
    end
    drain();
    expect_records_in_use(0, $sformatf("back-to-back frees, round %0d", round));
    check_state(4);
  end
endtask

// A cancel uses its order's account even right behind a new order for the same key from
// another port
task automatic test_cancel_account();
  directed_setup(4);
  void'(send_new(3, 1, 0, 0, 32'h0A00_0001, 100, 7, 100));
  void'(send_new(0, 1, 0, 0, 32'h0A00_0000, 100, 5, 10));
  drain();
  for (int gap = 0; gap <= 6; gap += 2) begin
    longint sn, sc;
    even_cycle();
    sn = send_new(3, 1, 0, 0, 32'h0A00_0000, 100, 5, 10);
    repeat (gap) @(negedge clk);
    sc = send_cancel(0, 1, 32'h0A00_0000);
    drain();
    expect_reason(3, sn, RSN_DUP_TOKEN, 0);
    expect_reason(0, sc, gap == 0 ? RSN_ACCEPT : RSN_CANCEL_PENDING, gap == 0);
  end
  close_all();
  check_state(4);
endtask

// The first order after reset takes record pointer 0, and RECORD reads it back
task automatic test_record_read();
  logic [511:0] data;
  bit match;
  directed_setup(4);
  void'(send_new(2, 5, 1, 3, 32'h0B00_0001, 107, 9, 40));
  drain();
  axil.results.delete();
  software.tbl_read_q(TBL_RECORD, 0, 12);
  axil_sync();
  data = software.pop_words(12);
  $display("record 0: %h", data[365:0]);
  match = data[322:321] == 1 && data[318:316] == 2 && data[315:313] == 5;
  match &= data[312:281] == 32'h0B00_0001 && data[280:272] == 2 && data[257:226] == 107;
  match &= data[225] == 1 && data[221:190] == 9 && data[189:127] == 360 && data[31:0] == 0;
  if (!match) error("record read: RECORD 0 does not hold the order just accepted");
  if (data[365] != 1 || data[363:361] != 5 || data[360:352] != 2)
    error("record read: the walker entry of RECORD 0 is wrong");
  close_all();
  check_state(4);
endtask

// Partial and completing fills back to back on each session port
task automatic test_session_fills();
  directed_setup(4);
  for (int s = 0; s < 8; s++) begin
    int unsigned first, second;
    first  = 32'h0C00_0000 + 2 * s;
    second = first + 1;
    void'(send_new(s, s, 0, 0, first, 100, 10, 10));
    void'(send_new((s + 3) % 8, s, 1, 0, second, 100, 19, 10));
    drain();
    report(s, RPT_FILL, 0, first, 4, 0);
    drain();
    report(s, RPT_FILL, 0, first, 6, 0);
    report(s, RPT_FILL, 0, second, 19, 0);
    drain();
    expect_records_in_use(0, $sformatf("session %0d fills", s));
    check_state(4);
  end
endtask

task automatic run_directed(string name);
  case (name)
    "reasons": test_reasons();
    "notional": test_notional();
    "late_framing": test_late_framing();
    "audit_stall": test_audit_stall();
    "reject_stall": test_reject_stall();
    "fill_between": test_fill_between();
    "replace_race": test_replace_race();
    "new_cancel": test_new_cancel();
    "commit": test_commit();
    "account_move": test_account_move();
    "report_hold": test_report_hold();
    "tables": test_tables();
    "kill": test_kill();
    "feed_port": test_feed_port();
    "dup_next_slot": test_dup_next_slot();
    "reuse_after_free": test_reuse_after_free();
    "fill_races_cancel": test_fill_races_cancel();
    "two_misses_one_set": test_two_misses_one_set();
    "hold_bound": test_hold_bound();
    "reject_new_replace_pending": test_reject_new_replace_pending();
    "settle_close": test_settle_close();
    "frees_back_to_back": test_frees_back_to_back();
    "cancel_account": test_cancel_account();
    "record_read": test_record_read();
    "session_fills": test_session_fills();
    "audit_full_stop": test_audit_full_stop();
    "replace_side_byte": test_replace_side_byte();
    "replace_side_bit": test_replace_side_bit();
    default: begin
      bit found;
      run_walker_test(name, found);
      if (!found) run_ring_test(name, found);
      if (!found) run_order_test(name, found);
      if (!found) run_egress_test(name, found);
      if (!found) run_cover_test(name, found);
      if (!found) run_slot_test(name, found);
      if (!found) error($sformatf("unknown test %s", name));
    end
  endcase
endtask
