// ORDERING AND ACCOUNT RULE TESTS

// HELPERS
task automatic hold_session(int session, bit hold);
  sess[session].ready_pct = hold ? 0 : 100;
  sess[session].ready_run = 0;
  if (hold) sess[session].ready = 0;
endtask

function automatic bit left_lane(int port, longint seq);
  return egress_done_seen.exists(key_of(port, seq));
endfunction

function automatic bit reached_lane(int port, longint seq);
  return egress_first_seen.exists(key_of(port, seq));
endfunction

// Tight and loose limits for one account, with every side and order type allowed
task automatic account_limits(int account, longint credit);
  software.set_limits(account, credit, 64'd100_000_000, 64'd100_000_000, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
endtask

// Sends one filler message on a port to move the header arbiter pointer past it
task automatic arbiter_after(int port);
  void'(send_cancel(port, 0, 32'hFFFF_FF00 + port));
  drain();
endtask

// ONE SESSION HELD WHILE THE PORT STREAMS TO THE OTHERS
// The second order for session 3 goes last, because the first fills that queue.
task automatic test_session_held();
  longint held[2];
  longint others[$];
  int others_session[$];
  longint sent_at;
  directed_setup(4);
  hold_session(3, 1);
  repeat (4) @(negedge clk);
  sent_at = cycle;
  held[0] = send_new(0, 3, 0, 0, dir_token++, 100, 5, 10);
  for (int i = 0; i < 21; i++) begin
    int session;
    session = i % 7;
    if (session >= 3) session++;
    others_session.push_back(session);
    others.push_back(send_new(0, session, i % 2, 0, dir_token++, 100, 5, 10));
  end
  held[1] = send_new(0, 3, 1, 0, dir_token++, 100, 5, 10);
  while (cycle - sent_at < 400) @(negedge clk);

  foreach (others[i]) begin
    if (!left_lane(0, others[i]))
      error($sformatf("session held: message %0d to session %0d waits behind session 3", others[i],
                      others_session[i]));
    else if (egress_latency_seen[key_of(0, others[i])] > 8)
      error($sformatf("session held: message %0d to session %0d left %0d cycles after its first beat",
                      others[i], others_session[i], egress_latency_seen[key_of(0, others[i])]));
  end
  if (left_lane(0, held[0]) || left_lane(0, held[1]))
    error("session held: a message left session 3 while its tready was low");

  hold_session(3, 0);
  drain();
  foreach (held[i]) if (!left_lane(0, held[i])) error("session held: session 3 never drained");
  if (left_lane(0, held[0]) && left_lane(0, held[1]) &&
      egress_done_seen[key_of(0, held[1])] <= egress_done_seen[key_of(0, held[0])])
    error("session held: the two messages of session 3 left out of order");
  check_state(4);
  close_all();
  check_state(4);
endtask

// LANE 3 HELD: A LATER MESSAGE TO SESSION 5 LEAVES FIRST
// Port 1 holds lane 3 with a message whose tail stalls, and the stall cut is off. Port 0 then sends A1 to
// session 3, a rejected message and B1 to session 5, one with a bad session, a cancel of B1 and a
// rejected message to session 3, which waits since A1 fills that queue. Session 5 and the reject stream
// go on, session 3 keeps its order.
task automatic test_v2_lane_held();
  lpw_tb_msg_t msg;
  longint x, a1, r1, b1, a2, c1, b2;
  int unsigned token_b1;
  directed_setup(4);
  reg_write(RegStallLimit, 0);
  msg = make_order(MSG_NEW, 3, 0, 0, dir_token++, 100, 5, 10, client_of(1));
  msg.stall = 1;
  msg.stall_at = 5;
  x = send_msg(1, msg);
  while (!strat[1].stalled()) @(negedge clk);
  repeat (30) @(negedge clk);

  token_b1 = dir_token + 2;
  a1 = send_new(0, 3, 0, 0, dir_token++, 100, 5, 10);
  r1 = send_new(0, 5, 0, 0, dir_token++, 100, 0, 10);
  b1 = send_new(0, 5, 0, 0, dir_token++, 100, 5, 10);
  c1 = send_new(0, 9, 0, 0, dir_token++, 100, 5, 10);
  b2 = send_cancel(0, 5, token_b1);
  a2 = send_new(0, 3, 0, 0, dir_token++, 100, 0, 10);
  repeat (250) @(negedge clk);

  if (!left_lane(0, r1) || !left_lane(0, b1) || !left_lane(0, b2))
    error("lane held: port 0's messages to session 5 wait behind lane 3");
  if (reached_lane(0, a1) || reached_lane(0, a2)) error("lane held: session 3 started while held");
  if (rejects_seen < 2) error("lane held: port 0's rejects wait behind lane 3");

  strat[1].release_stall = 1;
  drain();
  if (!left_lane(0, a1) || !left_lane(0, a2) || !left_lane(1, x))
    error("lane held: session 3 never drained");
  else if (egress_first_seen[key_of(0, a1)] <= egress_first_seen[key_of(0, b1)])
    error("lane held: B1 did not leave before A1");
  expect_reason(1, x, RSN_ACCEPT, 1);
  expect_reason(0, a1, RSN_ACCEPT, 1);
  expect_reason(0, r1, RSN_QTY_ZERO, 0);
  expect_reason(0, b1, RSN_ACCEPT, 1);
  expect_reason(0, a2, RSN_QTY_ZERO, 0);
  expect_reason(0, c1, RSN_BAD_SESSION, 0);
  expect_reason(0, b2, RSN_ACCEPT, 1);
  reg_write(RegStallLimit, 256);
  check_state(4);
  close_all();
  check_state(4);
endtask

// SEVERAL CUTS OF ONE PORT WHILE ITS REJECT STREAM IS STALLED
// Port 2 starts five accepted orders on held sessions, each ending at beat 4, then fills its reject
// FIFO with six rejects to session 0. Once the sessions run, the five lanes cut at once. Ports 0 and 1
// then send to the same sessions, which must go on while port 2 still reads nothing.
task automatic test_v5_cuts_stalled();
  int cut_sessions[5] = '{1, 3, 5, 6, 7};
  lpw_tb_msg_t msg;
  longint cut[5];
  longint rejected[6];
  longint others[$];
  longint rejects_before, released_at;
  directed_setup(4);
  foreach (cut_sessions[i]) hold_session(cut_sessions[i], 1);
  rej_ready_pct[2] = 0;
  repeat (4) @(negedge clk);
  foreach (cut_sessions[i]) begin
    msg = make_order(MSG_NEW, 8'(cut_sessions[i]), 0, 0, dir_token++, 100, 5, 10, client_of(2));
    msg.last_at = 4;
    cut[i] = send_msg(2, msg);
  end
  foreach (rejected[i]) rejected[i] = send_new(2, 0, 0, 0, dir_token++, 100, 0, 10);
  repeat (300) @(negedge clk);
  foreach (rejected[i])
    if (!dut_reason.exists(key_of(2, rejected[i]))) error("cuts stalled: port 2 was not granted");

  rejects_before = rejects_seen;
  foreach (cut_sessions[i]) hold_session(cut_sessions[i], 0);
  released_at = cycle;
  repeat (6) @(negedge clk);
  for (int p = 0; p < 2; p++)
    foreach (cut_sessions[i]) others.push_back(send_new(p, cut_sessions[i], p, 0, dir_token++, 100, 5, 10));
  while (cycle - released_at < 400) @(negedge clk);

  foreach (cut[i]) if (!left_lane(2, cut[i])) error($sformatf("cuts stalled: cut message %0d never left", cut[i]));
  foreach (others[i]) begin
    if (!left_lane(i / 5, others[i]))
      error($sformatf("cuts stalled: port %0d message %0d to session %0d waits for port 2's rejects",
                      i / 5, others[i], cut_sessions[i % 5]));
  end
  if (rejects_seen != rejects_before) error("cuts stalled: port 2 read a reject while stalled");
  if (lpw_model_live_orders() != others.size())
    error($sformatf("cuts stalled: %0d orders live in the model, expected %0d once every cut is released",
                    lpw_model_live_orders(), others.size()));

  rej_ready_pct[2] = 100;
  drain();
  foreach (cut[i]) expect_reason(2, cut[i], RSN_ACCEPT, 1);
  foreach (rejected[i]) expect_reason(2, rejected[i], RSN_QTY_ZERO, 0);
  if (lpw_model_reject_count(RSN_LATE_ABORT) != 5) error("cuts stalled: expected five LATE_ABORT rejects");
  check_state(4);
  close_all();
  check_state(4);
endtask

// ACCOUNT OF A CANCEL OR REPLACE BEHIND A SAME-KEY NEW ORDER
// Session 2 names a different account on each port: port 0 account 1 (enforce, credit 1,000), port 1
// account 2 (monitor, credit 300) and port 2 account 3 (killed).
task automatic account_setup();
  directed_setup(4);
  software.set_session(0, 2, 1, 1);
  software.set_session(1, 2, 1, 2);
  software.set_session(2, 2, 1, 3);
  account_limits(1, 1_000);
  account_limits(2, 300);
  account_limits(3, 1_000_000);
  commit();
  set_mode_now(2, MODE_MONITOR);
  set_mode_now(3, MODE_KILLED);
endtask

function automatic bit cancel_reason_ok(int reason);
  return reason inside {RSN_ACCEPT, RSN_FAIL_CLOSED, RSN_UNKNOWN_TOKEN, RSN_NOT_OWNER, RSN_CANCEL_PENDING};
endfunction

task automatic account_wrapup(string name, int unsettled_seen, int settled_seen);
  $display("%s: %0d replaces unsettled, %0d checked against their record's account", name,
           unsettled_seen, settled_seen);
  if (unsettled_seen == 0) error($sformatf("%s: no replace found its account unsettled", name));
  if (settled_seen == 0) error($sformatf("%s: no replace was checked against its account", name));
  set_mode_now(2, MODE_ENFORCE);
  set_mode_now(3, MODE_ENFORCE);
  close_all();
  check_state(4);
endtask

// Ordering 1: two new orders of one key from ports 0 and 1 in consecutive slots, the first rejected on
// its credit limit and the second accepted in monitor mode, then a replace and a cancel of the key from
// port 1 zero to three slots later. The arbiter pointer is set so that port 1's new order waits behind
// the other ports' fillers, which lets its own replace follow it closely. Port 1's new order ends on
// beat 4, because a whole order would fill its queue of 8 beats for session 2 until its grant and
// hold the replace's header back by three slots. The replace's window holds the release of the cut
// until the replace has read the record.
task automatic test_account_new_ahead();
  int unsettled_seen, settled_seen;
  account_setup();
  unsettled_seen = 0;
  settled_seen = 0;
  for (int extra = 0; extra < 4; extra++) begin
    for (int use_cancel = 0; use_cancel < 2; use_cancel++) begin
      int unsigned token;
      longint n1, n2, r;
      lpw_tb_msg_t cut_new;
      token = dir_token++;
      arbiter_after(1);
      even_cycle();
      for (int p = 3; p < 8; p++) void'(send_cancel(p, 0, 32'hFFFF_FE00 + p));
      for (int e = 0; e < extra; e++) void'(send_cancel(3 + e, 0, 32'hFFFF_FD00 + e));
      n1 = send_new(0, 2, 0, 0, token, 100, 50, 30);
      cut_new = make_order(MSG_NEW, 2, 0, 0, token, 100, 5, 20, client_of(1));
      cut_new.last_at = 4;
      n2 = send_msg(1, cut_new);
      if (use_cancel) r = send_cancel(1, 2, token);
      else r = send_replace(1, 2, 0, token, 100, 40, 20);
      drain();
      expect_reason(0, n1, RSN_CREDIT_LIMIT, 0);
      expect_reason(1, n2, RSN_ACCEPT, 1);
      if (use_cancel) begin
        if (!cancel_reason_ok(dut_reason[key_of(1, r)]))
          error($sformatf("new ahead: cancel rejected with %0d", dut_reason[key_of(1, r)]));
      end else if (verdict_is(1, r, RSN_ACCOUNT_UNSETTLED)) begin
        unsettled_seen++;
      end else begin
        settled_seen++;
      end
      close_all();
      check_state(4);
    end
  end
  account_wrapup("new ahead", unsettled_seen, settled_seen);
endtask

// Ordering 2: port 0 owns a live order. Port 1 sends a new order for its key, which finds it live, a
// cancel ack closes it in a nearby report cycle, and port 0 sends a replace or a cancel of the key one
// or two slots behind the new order.
task automatic test_account_closed_behind();
  int unsettled_seen, settled_seen;
  account_setup();
  unsettled_seen = 0;
  settled_seen = 0;
  for (int gap = 0; gap <= 6; gap += 2) begin
    for (int delay = -6; delay <= 8; delay += 2) begin
      for (int use_cancel = 0; use_cancel < 2; use_cancel++) begin
        int unsigned token;
        longint o, n, r;
        token = dir_token++;
        o = send_new(0, 2, 0, 0, token, 100, 5, 20);
        drain();
        arbiter_after(0);
        even_cycle();
        if (delay < 0) begin
          report(2, RPT_CANCEL_ACK, 0, token, 0, 0);
          repeat (-delay) @(negedge clk);
        end else begin
          report(2, RPT_CANCEL_ACK, 0, token, 0, delay);
        end
        n = send_new(1, 2, 0, 0, token, 100, 5, 20);
        repeat (gap) @(negedge clk);
        if (use_cancel) r = send_cancel(0, 2, token);
        else r = send_replace(0, 2, 0, token, 100, 20, 30);
        drain();
        if (use_cancel) begin
          if (!cancel_reason_ok(dut_reason[key_of(0, r)]))
            error($sformatf("closed behind: cancel rejected with %0d", dut_reason[key_of(0, r)]));
        end else if (verdict_is(0, r, RSN_ACCOUNT_UNSETTLED)) begin
          unsettled_seen++;
        end else if (verdict_is(0, r, RSN_ACCEPT) || verdict_is(0, r, RSN_CREDIT_LIMIT)) begin
          settled_seen++;
        end
        close_all();
        check_state(4);
      end
    end
  end
  account_wrapup("closed behind", unsettled_seen, settled_seen);
endtask

// Ordering 3: as ordering 2, but port 1's entry for session 2 is disabled, so its new order is rejected
// with SESSION_DISABLED and leaves the account of port 0's replace or cancel settled. The cancel ack
// frees the record within a few slots of both, and the replace or cancel then finds no record.
task automatic test_account_disabled_behind();
  int unknown_seen, checked_seen;
  account_setup();
  software.set_session(1, 2, 0, 2);
  commit();
  unknown_seen = 0;
  checked_seen = 0;
  for (int gap = 0; gap <= 6; gap += 2) begin
    for (int delay = -6; delay <= 8; delay += 2) begin
      for (int use_cancel = 0; use_cancel < 2; use_cancel++) begin
        int unsigned token;
        longint o, n, r;
        token = dir_token++;
        o = send_new(0, 2, 0, 0, token, 100, 5, 20);
        drain();
        arbiter_after(0);
        even_cycle();
        if (delay < 0) begin
          report(2, RPT_CANCEL_ACK, 0, token, 0, 0);
          repeat (-delay) @(negedge clk);
        end else begin
          report(2, RPT_CANCEL_ACK, 0, token, 0, delay);
        end
        n = send_new(1, 2, 0, 0, token, 100, 5, 20);
        repeat (gap) @(negedge clk);
        if (use_cancel) r = send_cancel(0, 2, token);
        else r = send_replace(0, 2, 0, token, 100, 20, 30);
        drain();
        expect_reason(1, n, RSN_SESSION_DISABLED, 0);
        if (verdict_is(0, r, RSN_ACCOUNT_UNSETTLED))
          error($sformatf("disabled behind: port 0 message %0d found its account unsettled", r));
        if (verdict_is(0, r, RSN_UNKNOWN_TOKEN)) unknown_seen++;
        else checked_seen++;
        close_all();
        check_state(4);
      end
    end
  end
  $display("disabled behind: %0d found no record, %0d found the record of port 0", unknown_seen,
           checked_seen);
  if (unknown_seen == 0) error("disabled behind: no replace or cancel found the record freed");
  if (checked_seen == 0) error("disabled behind: no replace or cancel found the record of port 0");
  software.set_session(1, 2, 1, 2);
  commit();
  set_mode_now(2, MODE_ENFORCE);
  set_mode_now(3, MODE_ENFORCE);
  close_all();
  check_state(4);
endtask

// Ordering 4: port 0 cancels its live order, and a replace of the key that ends on beat 3 (FRAMING)
// follows from port 0 or port 1 zero to five slots later. The table takes no part for the replace and
// reads no record for it, while the cancel's write reaches its view at G + 6 when the cancel was
// granted two slots ahead.
task automatic test_framing_behind_cancel();
  int two_slots;
  account_setup();
  two_slots = 0;
  for (int gap = 0; gap <= 10; gap += 2) begin
    for (int port = 0; port < 2; port++) begin
      int unsigned token;
      longint o, c, r;
      lpw_tb_msg_t cut;
      token = dir_token++;
      o = send_new(0, 2, 0, 0, token, 100, 5, 20);
      drain();
      even_cycle();
      c = send_cancel(0, 2, token);
      repeat (gap) @(negedge clk);
      cut = make_order(MSG_REPLACE, 2, 0, 0, token, 100, 4, 20, client_of(port));
      cut.last_at = 3;
      r = send_msg(port, cut);
      drain();
      expect_reason(0, c, RSN_ACCEPT, 1);
      expect_reason(port, r, RSN_FRAMING, 0);
      if (grant_seen.exists(key_of(port, r)) && grant_seen.exists(key_of(0, c)) &&
          grant_seen[key_of(port, r)] == grant_seen[key_of(0, c)] + 4)
        two_slots++;
      close_all();
      check_state(4);
    end
  end
  $display("framing behind cancel: %0d replaces two slots behind the cancel", two_slots);
  if (two_slots == 0) error("framing behind cancel: no replace was granted two slots behind the cancel");
  set_mode_now(2, MODE_ENFORCE);
  set_mode_now(3, MODE_ENFORCE);
  close_all();
  check_state(4);
endtask

// RANDOM SAME-KEY RACE
// Ports 0 to 3 send new orders, replaces and cancels for a few keys on sessions 4 and 5 in bursts that
// land within two slots of each other, and race new orders against the owner's replace or cancel of a
// live key. The sessions answer quickly, so reports close orders between
// them, and commits move the ports between accounts with different limits and modes. The model's limit
// invariant stops the test on an accepted order past an enabled limit.
task automatic test_account_race();
  int unsigned pool[2][3];
  int owner[longint];
  int rounds;
  directed_setup(4);
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 1500;
  account_limits(0, 2_000);
  account_limits(1, 6_000);
  account_limits(2, 1_000_000);
  account_limits(3, 900);
  commit();
  set_mode_now(1, MODE_MONITOR);
  for (int s = 4; s < 6; s++) begin
    sess[s].answer = 1;
    sess[s].delay_max = 20;
    sess[s].fill_pct = 40;
    sess[s].reject_pct = 10;
    sess[s].unsol_pct = 10;
  end
  foreach (pool[s, i]) pool[s][i] = 32'h0C00_0000 + 16 * s + i;

  for (int round = 0; round < rounds; round++) begin
    int burst;
    // A remap is queued only once the last one has been written, so the control port never backs up.
    if (round % 6 == 0 && axil.idle()) begin
      for (int p = 0; p < 4; p++)
        for (int s = 4; s < 6; s++) software.set_session(p, s, 1, $urandom_range(3));
      software.commit_q();
    end
    if (round % 25 == 12 && axil.idle()) software.set_mode($urandom_range(3), $urandom_range(2));
    // A new order from one port for a key that another port owns, then the owner's replace or cancel
    // zero to two cycles later, so they land in consecutive slots or one apart.
    if ($urandom_range(9) < 6) begin
      int owner_port, other, session, side, instrument, qty, filled, pending;
      int unsigned token;
      owner_port = $urandom_range(3);
      other = (owner_port + 1 + $urandom_range(2)) % 4;
      if (lpw_model_live_token(owner_port, $urandom(), token, session, side, instrument, qty, filled,
                               pending) && session >= 4 && session < 6) begin
        void'(send_new(other, session, side, 0, token, 100, 1 + $urandom_range(60),
                       5 + $urandom_range(40)));
        repeat ($urandom_range(2)) @(negedge clk);
        if ($urandom_range(2) != 0)
          void'(send_replace(owner_port, session, side, token, instrument,
                             filled + 1 + $urandom_range(80), 5 + $urandom_range(40)));
        else void'(send_cancel(owner_port, session, token));
        repeat ($urandom_range(14)) @(negedge clk);
        continue;
      end
    end
    burst = 2 + $urandom_range(2);
    for (int i = 0; i < burst; i++) begin
      int s, port, pick;
      int unsigned token;
      longint key;
      s = $urandom_range(1);
      token = pool[s][$urandom_range(2)];
      key = (longint'(s) << 32) | token;
      pick = $urandom_range(99);
      port = $urandom_range(3);
      if (pick >= 40 && owner.exists(key) && $urandom_range(9) < 8) port = owner[key];
      if (pick < 40) begin
        void'(send_new(port, 4 + s, 0, 0, token, 100, 1 + $urandom_range(60), 5 + $urandom_range(40)));
        owner[key] = port;
      end else if (pick < 75) begin
        void'(send_replace(port, 4 + s, 0, token, 100, 1 + $urandom_range(80), 5 + $urandom_range(40)));
      end else begin
        void'(send_cancel(port, 4 + s, token));
      end
    end
    repeat ($urandom_range(14)) @(negedge clk);
    if (round % 300 == 299) begin
      drain();
      check_state(4);
    end
  end
  drain();
  check_state(4);
  $display("account race: %0d replaces with an unsettled account, %0d accepts",
           lpw_model_reject_count(RSN_ACCOUNT_UNSETTLED), lpw_model_reject_count(RSN_ACCEPT));
  if (lpw_model_reject_count(RSN_ACCOUNT_UNSETTLED) == 0)
    error("account race: no replace found its account unsettled");
  for (int s = 4; s < 6; s++) sess[s].answer = 0;
  for (int a = 0; a < 4; a++) software.set_mode(a, MODE_ENFORCE);
  axil_sync();
  close_all();
  check_state(4);
endtask

task automatic run_order_test(string name, output bit found);
  found = 1;
  case (name)
    "session_held": test_session_held();
    "v2_lane_held": test_v2_lane_held();
    "v5_cuts_stalled": test_v5_cuts_stalled();
    "account_new_ahead": test_account_new_ahead();
    "account_closed_behind": test_account_closed_behind();
    "account_disabled_behind": test_account_disabled_behind();
    "framing_behind_cancel": test_framing_behind_cancel();
    "account_race": test_account_race();
    default: found = 0;
  endcase
endtask
