// CASES OF THE RETIMED SCHEDULE REVIEW

// HELPERS
task automatic event_now(int event_code, output longint value);
  logic [31:0] data;
  reg_read(RegEventCount + 16'(4 * event_code), data);
  value = longint'(data);
endtask

// Waits for the audit record of one message, so that an expected reason is compared with the
// record of this message and not with one that an earlier run left under the same number.
task automatic wait_verdict(int port, longint seq, int limit = 400);
  for (int waited = 0; waited < limit && !dut_reason.exists(key_of(port, seq)); waited++)
    @(negedge clk);
endtask

// RESET WITH MESSAGES IN FLIGHT, THEN THE SAME MESSAGE NUMBERS
// Each pass sends port 0 orders cut on beat 4 to session 3, accepted and rejected in turn, with a
// port 1 order to the same session behind each, so the first-beat check of the port 1 order needs
// the late-abort cycle of the cut. The two passes swap which cuts are accepted. Every port then
// sends cancels of unknown tokens and the gate is reset while they are in flight. Message numbers
// start from 0 again after the reset, so the second pass reuses the numbers of the first.
task automatic test_reset_inflight_reuse();
  longint first_pass[$];
  for (int pass = 0; pass < 2; pass++) begin
    longint cut_seq, order_seq;
    int late_aborts;
    directed_setup(4);
    for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
    drain();
    late_aborts = 0;
    for (int round = 0; round < 12; round++) begin
      bit accepted;
      accepted = (round + pass) % 2 == 0;
      cut_seq = send_msg(0, tail_cut(0, 3, dir_token++, 4, accepted ? 5 : 0));
      repeat (2 + round / 2) @(negedge clk);
      order_seq = send_new(1, 3, round % 2, 0, dir_token++, 100, 5, 10);
      if (pass == 0) first_pass.push_back(cut_seq);
      else if (cut_seq != first_pass[round])
        error($sformatf("reset inflight reuse: port 0 message %0d after the reset, %0d before it",
                        cut_seq, first_pass[round]));
      wait_verdict(0, cut_seq);
      expect_reason(0, cut_seq, accepted ? RSN_ACCEPT : RSN_QTY_ZERO, accepted);
      wait_verdict(1, order_seq);
      expect_reason(1, order_seq, RSN_ACCEPT, 1);
      drain();
      late_aborts += accepted;
    end
    expect_late_aborts(late_aborts, "reset inflight reuse");
    check_state(4);

    // cancels in flight at the reset
    for (int p = 0; p < 8; p++)
      for (int i = 0; i < 3; i++) void'(send_cancel(p, p, 32'h0E00_0000 + 16 * p + i));
    repeat (14) @(negedge clk);
    if (lpw_model_idle()) error("reset inflight reuse: no message in flight at the reset");
    @(posedge clk);
    #0.3;
    apply_reset(5);
    wait_start();
  end
  directed_setup(4);
  drain();
  check_state(4);
endtask

// REPORT FOR THE TOKEN OF A NEW ORDER IN FLIGHT
// A new order for token T is granted in G and a full fill for T is placed in report cycle R, swept
// over R - G from -3 to 13. Under the exception in Serialization the fill is a report for a key that
// is not live when R - G is 7 or less, so it is counted as UNKNOWN_TOKEN and the order stays live.
// From R - G = 9 on it closes the order and frees its record.
task automatic test_report_before_insert();
  int hits[int];
  directed_setup(4);
  for (int d = -8; d <= 10; d++) begin
    int unsigned token;
    longint sn, grant, placed, offset, unknown0, unknown1, ended0, ended1;
    token = dir_token++;
    event_now(EVT_UNKNOWN_TOKEN, unknown0);
    event_now(EVT_ORDER_END, ended0);

    even_cycle();
    report_at(0, RPT_FILL, 0, token, 2, d);
    lead_wait();
    sn = send_new(0, 0, 0, 0, token, 100, 2, 10);
    drain();
    grant  = grant_of(0, sn);
    placed = report_cycle_of(report_end[0]);
    offset = placed - grant;
    hits[int'(offset)]++;
    expect_reason(0, sn, RSN_ACCEPT, 1);
    event_now(EVT_UNKNOWN_TOKEN, unknown1);
    event_now(EVT_ORDER_END, ended1);
    if (unknown1 - unknown0 != (offset <= 7 ? 1 : 0) || ended1 - ended0 != (offset <= 7 ? 0 : 1))
      error($sformatf(
            "report before insert: fill placed %0d cycles after the new order's grant, UNKNOWN_TOKEN +%0d and ORDER_END +%0d, expected +%0d and +%0d",
            offset, unknown1 - unknown0, ended1 - ended0, offset <= 7 ? 1 : 0, offset <= 7 ? 0 : 1));
    check_state(4);
    close_all();
  end
  $display("report before insert: report cycle - grant%s", hits_text(hits));
  require_hits("report before insert", hits, -3, 13, 2);
  check_event(EVT_UNKNOWN_TOKEN, "UNKNOWN_TOKEN");
  check_state(4);
endtask

longint report_ends[8][$];  // last beat of every report, by session

always @(negedge clk) begin
  if (!in_reset) begin
    for (int s = 0; s < 8; s++)
      if (rpt_tvalid[s] && rpt_tready[s] && rpt_tlast[s]) report_ends[s].push_back(cycle);
  end
end

// A FILL HELD AT A LOADED REPORT ARBITER
// Sessions 0 to 6 keep a report staged at every port. Port 7 owns order K on session 7, and its
// session sends fill F1 of K and then fill F2. A burst of replaces of K from every port, swept
// around F1, puts a replace in the order cycle after each grant of F1 in some runs, so F1 is
// replayed and must win the arbiter again. F1's last grant frees the staging register, and F2's
// last beats follow it. The wait is held to the restated bound: seven report cycles of round
// robin before each grant, and one replay, which lets F1 be granted again 12 cycles after its
// first grant at the earliest.
localparam int HoldRoundRobin = 14;  // seven other report ports, one report cycle each
localparam int HoldReplay = 12;
localparam int HoldNextBeats = 6;  // F2's last beat after F1's final grant, staging freed in A + 2

task automatic test_report_hold_ports();
  int held_runs, late_runs, waits[int];
  longint worst;
  directed_setup(4);
  held_runs = 0;
  late_runs = 0;
  worst = 0;
  for (int d = -10; d <= 30; d++) begin
    int unsigned token;
    longint first_end, next_end, staged, hold0, hold1, model_hold0, bound;
    longint replaces[$];
    token = dir_token++;
    void'(send_new(7, 7, 0, 0, token, 100, 40, 10));
    drain();
    event_now(EVT_REPORT_HOLD, hold0);
    model_hold0 = lpw_model_event_count(EVT_REPORT_HOLD);

    // loaders on sessions 0 to 6, then F1 and F2 on session 7
    for (int s = 0; s < 7; s++)
      for (int i = 0; i < 12; i++) report(s, RPT_FILL, 0, 32'h0D00_0000 + 64 * s + i, 1, 0);
    repeat (6) @(negedge clk);
    report_ends[7].delete();
    report(7, RPT_FILL, 0, token, 1, 0);
    report(7, RPT_FILL, 0, token, 1, 0);
    repeat (d + 10) @(negedge clk);
    for (int p = 0; p < 8; p++) replaces.push_back(send_replace(p, 7, 0, token, 100, 0, 10));
    drain();
    if (report_ends[7].size() != 2) begin
      error($sformatf("report hold ports: %0d reports taken on session 7, expected 2",
                      report_ends[7].size()));
      close_all();
      continue;
    end
    first_end = report_ends[7][0];
    next_end  = report_ends[7][1];
    event_now(EVT_REPORT_HOLD, hold1);
    if (hold1 != hold0) held_runs++;
    if (hold1 - hold0 != lpw_model_event_count(EVT_REPORT_HOLD) - model_hold0)
      error($sformatf("report hold ports: F2 ended %0d cycles after F1 could first be granted, REPORT_HOLD +%0d, expected +%0d",
                      next_end - staged, hold1 - hold0,
                      lpw_model_event_count(EVT_REPORT_HOLD) - model_hold0));

    staged = report_cycle_of(first_end) - 2;
    bound = staged + HoldRoundRobin + HoldReplay + HoldRoundRobin + HoldNextBeats;
    waits[int'(next_end - staged)]++;
    $display("report hold ports: burst %0d, F2 end - F1 first grant %0d, REPORT_HOLD +%0d", d,
             next_end - staged, hold1 - hold0);
    if (next_end - staged > worst) worst = next_end - staged;
    if (next_end - staged > 12 + HoldNextBeats) late_runs++;
    if (next_end > bound)
      error($sformatf(
            "report hold ports: F2 ended %0d cycles after F1 could first be granted, bound %0d",
            next_end - staged, bound - staged));
    check_state(4);
    close_all();
  end
  $display("report hold ports: F2 end - F1 first grant%s", hits_text(waits));
  $display("report hold ports: %0d runs with a held or replayed report, %0d past the one-port bound",
           held_runs, late_runs);
  if (held_runs == 0) error("report hold ports: no run held or replayed a report");
  if (late_runs == 0) error("report hold ports: no run waited past L + 12");
  check_event(EVT_REPORT_HOLD, "REPORT_HOLD");
  check_event(EVT_UNKNOWN_TOKEN, "UNKNOWN_TOKEN");
  check_state(4);
endtask

function automatic lpw_tb_msg_t replace_cut(int port, int session, int unsigned token,
                                            int unsigned qty, int last_at);
  lpw_tb_msg_t msg;
  msg = make_order(MSG_REPLACE, 8'(session), 0, 0, token, 100, qty, 10, client_of(port));
  msg.last_at = last_at;
  return msg;
endfunction

// RELEASE OF A CUT REPLACE, REPLACES OF ITS KEY AROUND EACH GRANT
// Port 0 owns key K, and its replace Y of K is accepted and cut on beat 4, so egress late-aborts it
// in A and queues an internal release. A burst of replaces of K, swept around A, comes from every
// port that does not share port 0's account, and port 0 sends three. The cycles of the release come from
// the rules in Report arbiter and report hold and the grants of the replaces. Its first grant is the
// first odd cycle c >= A + 1 outside every hold window. If c is inside a window, the release is held
// and its last grant is the first odd cycle after that window. If not, a replace granted in c + 1
// replays it, it is granted again in c + 12, and the later replaces find it held, so they open no
// window. The release takes effect in its last grant + 2. Every owner replace before that is
// REPLACE_PENDING, and the first one after it is accepted.
localparam int OtherPorts[6] = '{1, 2, 3, 5, 6, 7};  // port 4 shares account 0 with port 0

task automatic test_release_replay();
  int replayed_runs, held_runs, close_runs;
  longint worst;
  directed_setup(4);
  replayed_runs = 0;
  held_runs = 0;
  close_runs = 0;
  worst = 0;
  for (int d = -4; d <= 26; d++) begin
    int unsigned token;
    longint ys, abort_cycle, first_grant, last_grant, effect, blocked_by;
    longint hold0, hold1, model_hold0;
    string outcome;
    longint owner[$];
    longint others[$];
    longint grants[$];
    bit seen_after;
    token = dir_token++;
    void'(send_new(0, 0, 0, 0, token, 100, 2, 10));
    drain();
    event_now(EVT_REPORT_HOLD, hold0);
    model_hold0 = lpw_model_event_count(EVT_REPORT_HOLD);

    ys = send_msg(0, replace_cut(0, 0, token, 3, 4));
    repeat (d + 4) @(negedge clk);
    foreach (OtherPorts[i]) others.push_back(send_replace(OtherPorts[i], 0, 0, token, 100, 3, 10));
    for (int i = 0; i < 3; i++) owner.push_back(send_replace(0, 0, 0, token, 100, 3, 10));
    drain();
    expect_reason(0, ys, RSN_ACCEPT, 1);
    abort_cycle = abort_cycle_of(0, ys);
    if (abort_cycle < 0) begin
      error($sformatf("release replay: replace %0d was not late-aborted", ys));
      close_all();
      continue;
    end

    // grants of every replace of K, in grant order
    foreach (others[i]) grants.push_back(grant_of(OtherPorts[i], others[i]));
    foreach (owner[i]) grants.push_back(grant_of(0, owner[i]));
    grants.sort();

    // first grant, and the last one after a hold or a replay
    first_grant = abort_cycle + 1;
    if (((first_grant - start_cycle) & 1) == 0) first_grant++;
    blocked_by = -1;
    foreach (grants[i])
      if (grants[i] < first_grant && grants[i] + 9 >= first_grant) blocked_by = grants[i];
    if (blocked_by >= 0) begin
      last_grant = blocked_by + 11;
      held_runs++;
    end else begin
      last_grant = first_grant;
      foreach (grants[i]) if (grants[i] == first_grant + 1) last_grant = first_grant + HoldReplay;
      if (last_grant != first_grant) replayed_runs++;
    end
    effect = last_grant + 2;
    if (effect - abort_cycle > worst) worst = effect - abort_cycle;
    event_now(EVT_REPORT_HOLD, hold1);
    if (blocked_by >= 0) outcome = "held";
    else if (last_grant != first_grant) outcome = "replayed";
    else outcome = "granted at once";
    if (hold1 - hold0 != lpw_model_event_count(EVT_REPORT_HOLD) - model_hold0)
      error($sformatf(
            "release replay: release %s, first grant A + %0d, last grant A + %0d, REPORT_HOLD +%0d, expected +%0d",
            outcome, first_grant - abort_cycle, last_grant - abort_cycle, hold1 - hold0,
            lpw_model_event_count(EVT_REPORT_HOLD) - model_hold0));

    seen_after = 0;
    foreach (owner[i]) begin
      longint grant;
      grant = grant_of(0, owner[i]);
      if (grant < effect) begin
        expect_reason(0, owner[i], RSN_REPLACE_PENDING, 0);
      end else if (!seen_after) begin
        seen_after = 1;
        expect_reason(0, owner[i], RSN_ACCEPT, 1);
        if (grant <= effect + 8) close_runs++;
      end
    end
    foreach (others[i]) expect_reason(OtherPorts[i], others[i], RSN_NOT_OWNER, 0);
    check_state(4);
    if (seen_after) report(0, RPT_EXCH_REJECT, MSG_REPLACE, token, 0, 0);
    drain();
    close_all();
  end
  $display("release replay: %0d runs replayed, %0d held, %0d with an owner replace just after, effect at most A + %0d",
           replayed_runs, held_runs, close_runs, worst);
  if (replayed_runs == 0) error("release replay: no replace in the order cycle after a release grant");
  if (held_runs == 0) error("release replay: no release held by a window");
  if (close_runs == 0) error("release replay: no owner replace within 8 cycles after the release");
  check_event(EVT_RELEASE, "RELEASE");
  check_event(EVT_REPORT_HOLD, "REPORT_HOLD");
  check_state(4);
endtask

// FEED AND HOST WRITES AGAINST ORDERS IN EVERY SLOT
// Every port sends buys on instruments 300 and 301 without a gap, the feed sends an update every
// two cycles, and software writes the reference price of one of them or moves it to its other
// bucket, one command after another. Prices only rise, by 10 a write, and each buy is priced 0 to 5
// steps above the newest price sent when it is queued, so the collar of 4 ticks accepts it exactly
// when its order saw a price written after it was queued, or none for a step of 0. The cycle of every price write comes from the rules
// in Reference price feed and Indirect table access, from the feed's last beats and the command
// writes seen at the ports. An order granted in G uses the last price written before G.
localparam int FeedBand = 4;
localparam int FeedStep = 10;

typedef struct {
  longint cycle;
  int unsigned instrument;
  longint price;
} feed_event_t;

typedef struct {
  bit move;
  int unsigned instrument;
  longint price;
} host_command_t;

typedef struct {
  int port;
  longint seq;
  int unsigned instrument;
  longint price;
} feed_order_t;

bit feed_watch = 0;
logic [63:0] feed_beat0;
feed_event_t feed_arrivals[$];  // last beat of each update
longint command_writes[$];  // TBL_CMD writes

always @(negedge clk) begin
  if (feed_watch && !in_reset) begin
    if (ref_tvalid && ref_tready) begin
      if (!ref_tlast) feed_beat0 = ref_tdata;
      else feed_arrivals.push_back('{cycle, feed_beat0[63:32], longint'(ref_tdata)});
    end
    if (axil_awvalid && axil_wvalid && axil_awready && axil_wready && axil_awaddr == RegTblCmd)
      command_writes.push_back(cycle);
  end
end

function automatic bit is_odd(longint c);
  return ((c - start_cycle) & 1) == 1;
endfunction

// Price writes requested by the feed and by software, in the cycles that the rules give
function automatic void price_writes(host_command_t commands[$], ref feed_event_t writes[$],
                                     ref bit host_write[$]);
  longint lookups[$];
  longint first, last, step, finish;
  int next_feed, next_command;
  bit active;
  writes.delete();
  host_write.delete();
  if (feed_arrivals.size() == 0) return;
  first = feed_arrivals[0].cycle;
  if (command_writes.size() != 0 && command_writes[0] < first) first = command_writes[0];
  last = feed_arrivals[$].cycle;
  if (command_writes.size() != 0 && command_writes[$] > last) last = command_writes[$];
  next_feed = 0;
  next_command = 0;
  active = 0;
  step = -1;
  finish = -1;
  for (longint c = first; c <= last + 40; c++) begin
    bit busy;

    // a command takes its first step once no update is between its lookup and its price write
    if (!active && next_command < command_writes.size() && c == command_writes[next_command] + 2) begin
      bit clash;
      active = 1;
      step = is_odd(c) ? c : c + 1;
      do begin
        clash = 0;
        foreach (lookups[i]) clash |= lookups[i] == step - 2 || lookups[i] + 4 == step;
        if (clash) step += 2;
      end while (clash);
      finish = step + (commands[next_command].move ? 7 : 1);
      if (!commands[next_command].move) begin
        writes.push_back('{step, commands[next_command].instrument, commands[next_command].price});
        host_write.push_back(1);
      end
    end
    busy = active && c <= finish;

    // one lookup in an odd cycle without a command in progress
    if (is_odd(c) && !busy && next_feed < feed_arrivals.size() &&
        feed_arrivals[next_feed].cycle + 1 <= c) begin
      lookups.push_back(c);
      writes.push_back('{c + 4, feed_arrivals[next_feed].instrument, feed_arrivals[next_feed].price});
      host_write.push_back(0);
      next_feed++;
    end

    if (active && c >= finish) begin
      active = 0;
      next_command++;
    end
  end
endfunction

task automatic test_feed_phase_full_load();
  int unsigned ids[2] = '{300, 301};
  longint initial_price[2] = '{1000, 5000};
  longint newest[2];
  host_command_t commands[$];
  feed_order_t orders[$];
  feed_event_t writes[$];
  bit host_write[$];
  int feed_hits[int], host_hits[int];
  int accepted, rejected, other, mismatched, next_id, session_step;
  longint slots0, grants0, slots, grants;
  bit move_next;
  directed_setup(4);
  for (int i = 0; i < 2; i++) begin
    place_collar_instrument(ids[i], FeedBand, initial_price[i]);
    newest[i] = initial_price[i];
  end
  drain();
  feed_arrivals.delete();
  command_writes.delete();
  feed_watch = 1;
  slots0 = lpw_model_stat(2);
  grants0 = lpw_model_stat(0);

  next_id = 0;
  session_step = 0;
  move_next = 0;
  while (orders.size() < 480) begin
    @(negedge clk);

    // orders on both instruments from every port
    for (int p = 0; p < 8; p++) begin
      if (strat[p].queue.size() == 0) begin
        feed_order_t o;
        int which;
        which = $urandom_range(1);
        o.port = p;
        o.instrument = ids[which];
        o.price = newest[which] + FeedBand + FeedStep * $urandom_range(5);
        o.seq = send_new(p, (p + session_step) % 8, 0, 0, dir_token++, ids[which], 1, o.price);
        orders.push_back(o);
        session_step++;
      end
    end

    // an update every two cycles
    if (feed.queue.size() < 2) begin
      next_id = 1 - next_id;
      newest[next_id] += FeedStep;
      feed.push(make_update(ids[next_id], newest[next_id]));
    end

    // one command at a time, a price write and a move in turn
    if (axil.idle()) begin
      host_command_t command;
      int which, slot;
      which = $urandom_range(1);
      slot = slot_holding(ids[which]);
      command.instrument = ids[which];
      if (move_next && move_target(slot) >= 0) begin
        command.move = 1;
        command.price = 0;
        queue_move(slot, move_target(slot));
      end else begin
        logic [511:0] data;
        command.move = 0;
        newest[which] += FeedStep;
        command.price = newest[which];
        data = '0;
        data[63:0] = command.price;
        data[64] = 1'b1;
        software.tbl_write(TBL_REFPRICE, slot, data, 3);
      end
      commands.push_back(command);
      move_next = !move_next;
    end
  end
  slots = lpw_model_stat(2) - slots0;
  grants = lpw_model_stat(0) - grants0;
  axil_sync();
  drain();
  feed_watch = 0;
  if (command_writes.size() != commands.size())
    error($sformatf("feed phase: %0d command writes seen for %0d commands", command_writes.size(),
                    commands.size()));

  // price of each order from the writes requested before its grant
  price_writes(commands, writes, host_write);
  accepted = 0;
  rejected = 0;
  other = 0;
  mismatched = 0;
  foreach (orders[i]) begin
    longint grant, price;
    int which;
    bit expect_accept;
    grant = grant_of(orders[i].port, orders[i].seq);
    which = orders[i].instrument == ids[0] ? 0 : 1;
    price = initial_price[which];
    foreach (writes[w]) begin
      if (writes[w].instrument != orders[i].instrument) continue;
      if (writes[w].cycle < grant) price = writes[w].price;
      if (grant - writes[w].cycle >= -3 && grant - writes[w].cycle <= 3) begin
        if (host_write[w]) host_hits[int'(grant - writes[w].cycle)]++;
        else feed_hits[int'(grant - writes[w].cycle)]++;
      end
    end
    expect_accept = orders[i].price <= price + FeedBand;
    if (!dut_reason.exists(key_of(orders[i].port, orders[i].seq))) begin
      error($sformatf("feed phase: port %0d message %0d has no verdict", orders[i].port,
                      orders[i].seq));
    end else if (dut_reason[key_of(orders[i].port, orders[i].seq)] != RSN_ACCEPT &&
                 dut_reason[key_of(orders[i].port, orders[i].seq)] != RSN_COLLAR) begin
      other++;
      error($sformatf("feed phase: port %0d message %0d rejected with reason %0d", orders[i].port,
                      orders[i].seq, dut_reason[key_of(orders[i].port, orders[i].seq)]));
    end else begin
      bit seen_accept;
      seen_accept = dut_reason[key_of(orders[i].port, orders[i].seq)] == RSN_ACCEPT;
      if (seen_accept) accepted++;
      else rejected++;
      if (seen_accept != expect_accept) begin
        mismatched++;
        error($sformatf(
              "feed phase: port %0d message %0d on %0d granted in %0d, buy at %0d against price %0d, accept %0d, expected %0d",
              orders[i].port, orders[i].seq, orders[i].instrument, grant - start_cycle,
              orders[i].price, price, seen_accept, expect_accept));
      end
    end
  end
  $display("feed phase: %0d orders in %0d order slots with %0d grants, %0d accepted, %0d collar, %0d other, %0d not as the write cycles give",
           orders.size(), slots, grants, accepted, rejected, other, mismatched);
  $display("feed phase: %0d updates, %0d commands", feed_arrivals.size(), commands.size());
  $display("feed phase: grant - feed price write%s", hits_text(feed_hits));
  $display("feed phase: grant - host price write%s", hits_text(host_hits));
  require_hits("feed phase, feed writes", feed_hits, -3, 3, 2);
  require_hits("feed phase, host writes", host_hits, -1, 1, 2);
  if (grants * 10 < slots * 9)
    error($sformatf("feed phase: %0d grants in %0d order slots", grants, slots));
  if (accepted == 0 || rejected == 0) error("feed phase: the collar never told the prices apart");
  for (int i = 0; i < 2; i++) check_slot(slot_holding(ids[i]), "feed phase");
  check_feed_events();
  check_state(4);
  close_all();
  check_state(4);
endtask

// LATE-ABORT QUEUE AGAINST THE REJECT CREDIT
// Port 2 stops its reject stream and gets two accepted orders cut on beat 4 granted on every held
// session, A with its beats 0 to 2 taken by the session and B whole behind it, and then k rejects.
// Once the sessions run, every cut is late-aborted. An entry leaves the late-abort queue whenever
// the reject FIFO has room beyond the port's verdicts in flight, and nothing else drains that FIFO,
// so 8 - k entries leave and the queue must reach cuts - (8 - k).
// In the rounds with a third lane, that session runs instead, and port 2 sends its A, B and C back
// to back behind the rejects. A streams whole and waits for its verdict on the lane while B and the
// first three beats of C fill the lane's queue, so C is granted while A still holds the lane. That
// is the one lane with three messages that the bound of the specification counts. A and B are in
// flight at C's grant, so the credit rule lets at most 4 rejects in ahead of them, and the queue
// reaches 17 - (8 - k) = 9 + k.
task automatic late_abort_round(int rejects, int third_lane, output int deepest);
  longint a_seqs[8];
  longint b_seqs[8];
  longint c_seq;
  longint rejected[$];
  int cuts;
  rej_ready_pct[2] = 0;
  for (int s = 0; s < 8; s++) hold_session(s, s != third_lane);
  repeat (4) @(negedge clk);

  // A on each held lane with beats 0 to 2 taken, then B
  for (int s = 0; s < 8; s++) begin
    int waited;
    if (s == third_lane) continue;
    a_seqs[s] = send_msg(2, tail_cut(2, s, dir_token++, 4, 5));
    waited = 0;
    while (!sess_tvalid[s] && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    session_ready_next(s, 1);
    repeat (3) @(negedge clk);
    session_ready_next(s, 0);
    repeat (4) @(negedge clk);
    if (!(sess[s].rx_open && sess[s].rx_beats.size() == 3 && sess_tvalid[s]))
      error($sformatf("late abort bound: lane %0d does not hold beat 3 of port 2's order (%0d beats taken)",
                      s, sess[s].rx_beats.size()));
  end
  for (int s = 0; s < 8; s++)
    if (s != third_lane) b_seqs[s] = send_msg(2, tail_cut(2, s, dir_token++, 4, 5));
  for (int i = 0; i < rejects; i++) rejected.push_back(send_cancel(2, 9, dir_token++));

  // A, B and C on the running lane, queued back to back behind the rejects
  if (third_lane >= 0) begin
    a_seqs[third_lane] = send_msg(2, tail_cut(2, third_lane, dir_token++, 4, 5));
    b_seqs[third_lane] = send_msg(2, tail_cut(2, third_lane, dir_token++, 4, 5));
    c_seq = send_msg(2, tail_cut(2, third_lane, dir_token++, 4, 5));
  end
  repeat (300) @(negedge clk);
  for (int s = 0; s < 8; s++)
    if (!grant_seen.exists(key_of(2, b_seqs[s])))
      error($sformatf("late abort bound: port 2's second order to session %0d was not granted", s));
  foreach (rejected[i])
    if (!dut_reason.exists(key_of(2, rejected[i])))
      error($sformatf("late abort bound: reject %0d of %0d has no verdict", i, rejects));
  if (third_lane >= 0) begin
    longint first_abort;
    first_abort = abort_cycle_of(2, a_seqs[third_lane]);
    if (!grant_seen.exists(key_of(2, c_seq)) || first_abort < 0)
      error($sformatf("late abort bound: lane %0d did not late-abort A and grant C", third_lane));
    else if (grant_seen[key_of(2, c_seq)] >= first_abort)
      error($sformatf("late abort bound: C granted in %0d, after A left lane %0d in %0d",
                      grant_seen[key_of(2, c_seq)] - start_cycle, third_lane,
                      first_abort - start_cycle));
  end
  if (third_lane < 0 && lpw_model_abort_level(2) != 0)
    error("late abort bound: a late abort before the sessions ran");

  // every cut late-aborted into the stopped reject stream
  deepest = 0;
  for (int s = 0; s < 8; s++) hold_session(s, 0);
  repeat (600) begin
    @(negedge clk);
    if (lpw_model_abort_level(2) > deepest) deepest = lpw_model_abort_level(2);
  end
  for (int s = 0; s < 8; s++)
    if (!left_lane(2, a_seqs[s]) || !left_lane(2, b_seqs[s]))
      error($sformatf("late abort bound: a cut order of port 2 on session %0d never left", s));
  if (third_lane >= 0 && !left_lane(2, c_seq))
    error($sformatf("late abort bound: C on session %0d never left", third_lane));

  // every LATE_ABORT reject and release arrives once the stream runs
  rej_ready_pct[2] = 100;
  drain();
  cuts = 16;
  for (int s = 0; s < 8; s++) begin
    expect_reason(2, a_seqs[s], RSN_ACCEPT, 1);
    expect_reason(2, b_seqs[s], RSN_ACCEPT, 1);
  end
  if (third_lane >= 0) begin
    expect_reason(2, c_seq, RSN_ACCEPT, 1);
    cuts = 17;
  end
  foreach (rejected[i]) expect_reason(2, rejected[i], RSN_BAD_SESSION, 0);
  if (lpw_model_abort_level(2) != 0) error("late abort bound: late-abort queue not empty at the end");
  if (deepest != cuts - (8 - rejects))
    error($sformatf("late abort bound: %0d cuts, %0d rejects ahead, deepest late-abort queue %0d, expected %0d",
                    cuts, rejects, deepest, cuts - (8 - rejects)));
endtask

task automatic test_late_abort_bound();
  int deepest;
  longint late_aborts;
  string line;
  directed_setup(4);
  egress_monitor_start();
  late_aborts = 0;

  // two cuts on every lane, up to the 7 rejects that the credit rule lets in
  line = "";
  for (int k = 0; k <= 7; k++) begin
    late_abort_round(k, -1, deepest);
    late_aborts += 16;
    line = {line, $sformatf(" %0d:%0d", k, deepest)};
    expect_late_aborts(late_aborts, "late abort bound");
    check_state(4);
  end
  $display("late abort bound: two cuts a lane, rejects ahead and deepest late-abort queue%s", line);

  // a third cut on one lane, up to the 4 rejects that A and B in flight leave room for
  line = "";
  for (int k = 0; k <= 4; k++) begin
    late_abort_round(k, (3 * k + 1) % 8, deepest);
    late_aborts += 17;
    line = {line, $sformatf(" %0d:%0d", k, deepest)};
    expect_late_aborts(late_aborts, "late abort bound");
    check_state(4);
  end
  $display("late abort bound: three cuts on one lane, rejects ahead and deepest late-abort queue%s (specified depth 17)",
           line);
  close_all();
  check_state(4);
endtask

// REPORT PASSED OVER UP TO THE PASS LIMIT
// Port 3 owns key K on session 0 and stops its reject stream behind seven rejects, so its replace
// of K stays staged without reject credit and counts at the report arbiter. A fill of K then waits
// at report port 0 while sessions 1 to 7 keep reports of keys that are not live staged, and the
// arbiter passes the fill over each time its pointer comes round to port 0, until the seventh
// pass. The replace goes to a quantity below the fill, so it is REPLACE_BELOW_FILLED only when the
// fill was applied ahead of it. The reject stream runs again while the other reports still come,
// so an arbiter that kept deferring the fill would grant the replace first and accept it.
localparam int PassLoaders = 40;  // reports of keys that are not live on each of sessions 1 to 7

// Reads credit used, firm used and one position and compares them with the model.
task automatic check_exposure(int account, int position, string where);
  logic [511:0] data;
  longint long_q, short_q;
  int live, owner_account, instrument;
  axil.results.delete();
  software.tbl_read_q(TBL_ACCOUNT_ST, account, 2);
  software.tbl_read_q(TBL_FIRM_ST, 0, 2);
  software.tbl_read_q(TBL_POSITION, position, 5);
  axil_sync();
  data = software.pop_words(2);
  if (data[62:0] != 63'(lpw_model_credit(account)))
    error($sformatf("%s: account %0d credit used %0d, expected %0d", where, account, data[62:0],
                    lpw_model_credit(account)));
  data = software.pop_words(2);
  if (data[62:0] != 63'(lpw_model_firm()))
    error($sformatf("%s: firm used %0d, expected %0d", where, data[62:0], lpw_model_firm()));
  data = software.pop_words(5);
  if (!lpw_model_position(position, long_q, short_q, live, owner_account, instrument))
    error($sformatf("%s: position %0d is free in the model", where, position));
  else if (data[63:0] != long_q || data[127:64] != short_q || data[143:128] != 16'(live))
    error($sformatf("%s: position %0d long %0d short %0d live %0d, expected %0d %0d %0d", where,
                    position, $signed(data[63:0]), $signed(data[127:64]), data[143:128], long_q,
                    short_q, live));
endtask

task automatic test_pass_limit();
  int unsigned token;
  int position;
  longint order_seq, replace_seq, limit0, fills0, waited;
  longint rejects[$];
  bit loaders_busy;
  directed_setup(4);
  token = dir_token++;
  order_seq = send_new(3, 0, 0, 0, token, 100, 50, 10);
  drain();
  expect_reason(3, order_seq, RSN_ACCEPT, 1);
  position = lpw_model_find_position(3, 100);
  check_state(4);

  // seven rejects take port 3's reject credit, and its replace of K stays staged
  rej_ready_pct[3] = 0;
  for (int i = 0; i < 7; i++) rejects.push_back(send_cancel(3, 9, dir_token++));
  foreach (rejects[i]) begin
    wait_verdict(3, rejects[i]);
    expect_reason(3, rejects[i], RSN_BAD_SESSION, 0);
  end
  replace_seq = send_replace(3, 0, 0, token, 100, 30, 10);
  repeat (60) @(negedge clk);
  if (grant_seen.exists(key_of(3, replace_seq)))
    error("pass limit: the replace was granted with the reject stream stopped");
  check_exposure(3, position, "pass limit, replace staged");

  // fill of K behind the other sessions' reports
  limit0 = lpw_model_stat(4);
  fills0 = lpw_model_event_count(EVT_FILL);
  for (int s = 1; s < 8; s++)
    for (int i = 0; i < PassLoaders; i++)
      report(s, RPT_FILL, 0, 32'h0C00_0000 + 256 * s + i, 1, 0);
  repeat (16) @(negedge clk);
  report(0, RPT_FILL, 0, token, 40, 0);
  waited = 0;
  while (lpw_model_stat(4) == limit0 && waited < 2000) begin
    @(negedge clk);
    waited++;
  end
  if (lpw_model_stat(4) == limit0) error("pass limit: the model never reached the pass limit");
  repeat (8) @(negedge clk);
  if (lpw_model_event_count(EVT_FILL) == fills0)
    error("pass limit: the fill was not applied at the pass limit");
  check_exposure(3, position, "pass limit, fill applied");

  // the replace is granted behind the fill while the other reports still come
  rej_ready_pct[3] = 100;
  wait_verdict(3, replace_seq, 600);
  loaders_busy = 0;
  for (int s = 1; s < 8; s++) loaders_busy |= sess[s].busy();
  if (!loaders_busy) error("pass limit: the other sessions ran dry before the replace was granted");
  drain();
  expect_reason(3, replace_seq, RSN_REPLACE_BELOW_FILLED, 0);
  $display("pass limit: %0d report cycles with a report at the pass limit, the first %0d cycles after the fill was sent",
           lpw_model_stat(4) - limit0, waited);
  check_event(EVT_FILL, "FILL");
  check_event(EVT_UNKNOWN_TOKEN, "UNKNOWN_TOKEN");
  check_event(EVT_REPORT_HOLD, "REPORT_HOLD");
  check_state(4);
  close_all();
  check_state(4);
endtask

task automatic run_review_test(string name, output bit found);
  found = 1;
  case (name)
    "reset_inflight_reuse": test_reset_inflight_reuse();
    "report_before_insert": test_report_before_insert();
    "report_hold_ports": test_report_hold_ports();
    "release_replay": test_release_replay();
    "feed_phase_full_load": test_feed_phase_full_load();
    "late_abort_bound": test_late_abort_bound();
    "pass_limit": test_pass_limit();
    default: found = 0;
  endcase
endtask
