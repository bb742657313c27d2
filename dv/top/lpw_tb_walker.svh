// KILL AND MASS CANCEL TESTS

import "DPI-C" function int lpw_model_walker_doubt_pop(
  output int port,
  output longint seq,
  output int token,
  output longint audit0,
  output longint alt_audit0,
  output longint alt_audit1,
  output longint reject0,
  output longint alt_reject0
);
import "DPI-C" function void lpw_model_walker_doubt_settle(
  int port,
  longint seq,
  int session,
  int token,
  int freed
);
import "DPI-C" function int lpw_model_walker_settle_idle();

// WALKER CANCEL BOOKKEEPING
longint walker_total = 0;  // walker cancels seen on every lane
longint walker_last_beat = -1;  // cycle of the last beat of the latest walker cancel
bit lane_orders[longint];  // new orders seen on their lane, by session and token
longint cancel_start[8][$];  // start cycles of recent walker cancels, by lane
longint cancel_kill[8][$];  // latest kill event up to each of those starts
longint race_seq[longint];  // strategy cancels that may meet the walker, by port and token
bit race_rejects[longint];  // their CANCEL_PENDING reject is seen
bit race_audit_rejected[longint];  // their audit record says CANCEL_PENDING
bit race_done[longint];  // settled verdict by port and sequence number, 1 when rejected
int race_accepted = 0;
int race_rejected = 0;

// Cancels and replaces of a record in doubt, by port and token, with the verdict each gets if the
// gate freed the record at its close
typedef struct {
  longint seq;
  logic [63:0] audit0;
  logic [63:0] alt_audit0;
  logic [63:0] alt_audit1;
  logic [63:0] reject0;
  logic [63:0] alt_reject0;
  bit audit_seen;
  bit audit_alt;
  bit reject_seen;
  bit reject_alt;
} walker_doubt_t;
walker_doubt_t doubt_q[longint][$];
int doubt_kept = 0;  // verdicts that found the record kept by the walker's set
int doubt_freed = 0;  // verdicts that found it freed at its close
bit doubt_user_seen[longint];  // abort flag of a new order in doubt that left before its audit record

function automatic longint lane_key(int lane, logic [31:0] token);
  return (longint'(lane) << 32) | longint'(token);
endfunction

// Set by a test whose random strategies leave killed orders to the walker
bit avoid_killed = 0;

function automatic bit walker_avoid(int session, int token);
  return avoid_killed && lpw_model_walker_target(session, token);
endfunction

function automatic void walker_tb_reset();
  walker_last_beat = -1;
  lane_orders.delete();
  for (int l = 0; l < 8; l++) begin
    cancel_start[l].delete();
    cancel_kill[l].delete();
  end
  race_seq.delete();
  race_rejects.delete();
  race_audit_rejected.delete();
  race_done.delete();
  doubt_q.delete();
  doubt_user_seen.delete();
  kill_global_next = 0;
  kill_session_next = 0;
endfunction

// A lane sees a kill event k from k + 2, and from then on a walker cancel must not be followed on
// its lane by a message granted before k + 2. A lane message starts one or two cycles before its
// beat 0, so the earlier cycle is taken and a start that may precede k + 2 is not checked.
function automatic bit walker_barrier_holds(longint start, longint kill_event_cycle);
  return kill_event_cycle >= 0 && start >= kill_event_cycle + 2;
endfunction

function automatic void walker_note_order(int lane, lpw_egress_exp e);
  longint start;
  start = sess[lane].rx_first_valid - 2;
  while (cancel_start[lane].size() != 0 && cancel_start[lane][0] < start - 5000) begin
    void'(cancel_start[lane].pop_front());
    void'(cancel_kill[lane].pop_front());
  end
  foreach (cancel_start[lane][i]) begin
    if (walker_barrier_holds(cancel_start[lane][i], cancel_kill[lane][i]) &&
        cancel_start[lane][i] < start && e.grant_cycle < cancel_kill[lane][i] + 2)
      error($sformatf(
            "session %0d: port %0d message %0d granted in %0d started in %0d, after a walker cancel started in %0d from the kill in %0d",
            lane, e.port, e.seq, e.grant_cycle, start, cancel_start[lane][i], cancel_kill[lane][i]));
  end
  if (e.beats[0][7:0] == MSG_NEW) lane_orders[lane_key(lane, e.beats[0][63:32])] = 1;
endfunction

// A cancel on a lane that no strategy message explains is taken as a walker cancel.
function automatic bit walker_lane_message(int lane);
  logic [63:0] beats[4];
  string text;
  int count;
  longint kill_event_cycle;
  count = sess[lane].rx_beats.size();
  if (count == 0 || sess[lane].rx_beats[0][7:0] != MSG_CANCEL) return 0;
  for (int b = 0; b < 4; b++) beats[b] = b < count ? sess[lane].rx_beats[b] : 64'h0;
  text = lpw_model_walker_cancel(lane, count, beats[0], beats[1], beats[2], beats[3]);
  if (text != "") error($sformatf("session %0d: %s", lane, text));
  if (sess[lane].rx_user)
    error($sformatf("session %0d: walker cancel of token %h aborted", lane, beats[0][63:32]));
  if (!lane_orders.exists(lane_key(lane, beats[0][63:32])))
    error($sformatf(
          "session %0d: walker cancel of token %h before its order on the lane", lane,
          beats[0][63:32]));
  // A cancel started once its lane sees a kill event must follow every message granted before the
  // lane saw it.
  kill_event_cycle = lpw_model_kill_event();
  if (walker_barrier_holds(sess[lane].rx_first_valid - 2, kill_event_cycle)) begin
    for (int p = 0; p < 8; p++) begin
      if (egress_q[lane][p].size() != 0 && egress_q[lane][p][0].grant_cycle < kill_event_cycle + 2)
        error($sformatf(
              "session %0d: walker cancel of token %h ahead of port %0d message %0d granted in %0d, before the kill in %0d + 2",
              lane, beats[0][63:32], p, egress_q[lane][p][0].seq, egress_q[lane][p][0].grant_cycle,
              kill_event_cycle));
    end
  end
  if (walker_barrier_holds(sess[lane].rx_first_valid - 2, kill_event_cycle)) begin
    cancel_start[lane].push_back(sess[lane].rx_first_valid - 2);
    cancel_kill[lane].push_back(kill_event_cycle);
  end
  if (lane_log_on) begin
    lane_entry_t entry;
    entry.walker = 1;
    entry.port = -1;
    entry.seq = -1;
    entry.token = beats[0][63:32];
    entry.grant_cycle = -1;
    entry.verdict_cycle = -1;
    entry.cut = 0;
    entry.first_valid = sess[lane].rx_first_valid;
    entry.last_valid = sess[lane].rx_last_valid;
    entry.done = cycle;
    lane_log[lane].push_back(entry);
  end
  lane_prev_end[lane] = cycle;
  walker_last_beat = cycle;
  walker_total++;
  walker_cancels++;
  sess[lane].on_walker_cancel(beats[0][63:32], cycle);
  return 1;
endfunction

// STRATEGY CANCEL AGAINST A WALKER CANCEL
// The walker may set the cancel pending of a killed order before or after a strategy cancel of
// it is checked. The model takes the accept, and the verdict the gate gave settles it.
function automatic void walker_pull_races();
  int port, token;
  longint seq;
  string text;
  walker_doubt_t doubt;
  while (lpw_model_walker_race_pop(port, seq, token)) race_seq[lane_key(port, token)] = seq;
  while (lpw_model_walker_doubt_pop(
      port,
      doubt.seq,
      token,
      doubt.audit0,
      doubt.alt_audit0,
      doubt.alt_audit1,
      doubt.reject0,
      doubt.alt_reject0
  )) begin
    doubt.audit_seen = 0;
    doubt.audit_alt = 0;
    doubt.reject_seen = 0;
    doubt.reject_alt = 0;
    doubt_q[lane_key(port, token)].push_back(doubt);
  end
  text = lpw_model_walker_error();
  while (text != "") begin
    error($sformatf("walker: %s", text));
    text = lpw_model_walker_error();
  end
endfunction

// Drops a doubt entry once its audit record and its reject have both been seen.
function automatic void doubt_retire(longint key, int index);
  walker_doubt_t d;
  d = doubt_q[key][index];
  if (!d.audit_seen || !d.reject_seen) return;
  if (d.reject0 != d.alt_reject0 && d.audit_alt != d.reject_alt)
    error($sformatf("walker: reject and audit record of port %0d message %0d disagree on the walker's set",
                    key >> 32, d.seq));
  doubt_q[key].delete(index);
  if (doubt_q[key].size() == 0) doubt_q.delete(key);
endfunction

// The reject of a cancel or replace of a record in doubt. One that carries the reason of a freed
// record is checked against the model's reject with that reason.
function automatic bit walker_doubt_reject(int port);
  logic [63:0] beat0;
  longint key, want0, want1, valid_cycle;
  int loose, index;
  beat0 = rej_rx[port][0];
  key = lane_key(port, beat0[63:32]);
  if (!doubt_q.exists(key)) return 0;
  index = -1;
  foreach (doubt_q[key][i]) begin
    if (index < 0 && !doubt_q[key][i].reject_seen &&
        (beat0 == doubt_q[key][i].reject0 || beat0 == doubt_q[key][i].alt_reject0))
      index = i;
  end
  if (index < 0) return 0;
  doubt_q[key][index].reject_seen = 1;
  doubt_q[key][index].reject_alt = beat0 != doubt_q[key][index].reject0;
  if (!doubt_q[key][index].reject_alt) begin
    doubt_retire(key, index);
    return 0;
  end
  if (!lpw_model_rej_pop(port, want0, want1, valid_cycle, loose)) begin
    error($sformatf("reject port %0d: no reject expected, seen %h", port, beat0));
  end else if (want0 != doubt_q[key][index].reject0 || rej_rx[port][1] != want1 ||
               rej_first[port] != valid_cycle) begin
    error($sformatf("reject port %0d: expected %h (or reason %0d) %h from cycle %0d, seen %h %h from cycle %0d",
                    port, want0, doubt_q[key][index].alt_reject0[21:16], want1, valid_cycle, beat0,
                    rej_rx[port][1], rej_first[port]));
  end
  doubt_retire(key, index);
  return 1;
endfunction

function automatic bit walker_race_reject(int port);
  logic [63:0] beat0;
  longint key;
  if (rej_rx[port].size() != 2) return 0;
  if (walker_doubt_reject(port)) return 1;
  beat0 = rej_rx[port][0];
  if (beat0[21:16] != RSN_CANCEL_PENDING || beat0[31:24] != MSG_CANCEL) return 0;
  key = lane_key(port, beat0[63:32]);
  if (!race_seq.exists(key) || race_rejects.exists(key)) return 0;
  if (race_audit_rejected.exists(key)) begin
    race_audit_rejected.delete(key);
    race_seq.delete(key);
  end else begin
    race_rejects[key] = 1;
  end
  return 1;
endfunction

function automatic void walker_race_audit(inout longint beat0, inout longint beat1);
  logic [63:0] want0, want1, alt0, alt1;
  longint key, seq;
  int port;
  want0 = beat0;
  want1 = beat1;

  // a cancel or replace of a record in doubt settles it
  key = lane_key(int'(want0[20:18]), want0[63:32]);
  if (want0[17:16] == 2'd1 && doubt_q.exists(key)) begin
    int index;
    index = -1;
    foreach (doubt_q[key][i])
      if (index < 0 && !doubt_q[key][i].audit_seen && doubt_q[key][i].audit0 == want0) index = i;
    if (index >= 0) begin
      walker_doubt_t d;
      bit freed;
      d = doubt_q[key][index];
      freed = aud_rx.size() == 2 && aud_rx[0] == d.alt_audit0 && aud_rx[1] == d.alt_audit1;
      if (freed) begin
        beat0 = d.alt_audit0;
        beat1 = d.alt_audit1;
        doubt_freed++;
      end else begin
        doubt_kept++;
      end
      lpw_model_walker_doubt_settle(int'(want0[20:18]), d.seq, int'(want0[23:21]),
                                    int'(want0[63:32]), freed);
      if (want0[31:30] == 2'd1) doubt_new_settle(int'(want0[20:18]), int'(want0[23:21]), d, freed);
      doubt_q[key][index].audit_seen = 1;
      doubt_q[key][index].audit_alt = freed;
      if (freed && d.alt_reject0 == 0) begin
        doubt_q[key][index].reject_seen = 1;
        doubt_q[key][index].reject_alt  = 1;
      end
      doubt_retire(key, index);
      return;
    end
  end

  if (want0[17:16] != 2'd1 || want0[31:30] != 2'd3 || !want1[63]) return;
  port = int'(want0[20:18]);
  key = lane_key(port, want0[63:32]);
  if (!race_seq.exists(key)) return;
  seq = race_seq[key];
  alt0 = want0;
  alt0[29:24] = RSN_CANCEL_PENDING;
  alt1 = want1;
  alt1[63] = 1'b0;
  if (aud_rx.size() == 2 && aud_rx[0] == alt0 && aud_rx[1] == alt1) begin
    beat0 = alt0;
    beat1 = alt1;
    lpw_model_walker_race_settle(port, seq, int'(want0[23:21]), int'(want0[63:32]), 1);
    race_done[key_of(port, seq)] = 1;
    race_rejected++;
    if (race_rejects.exists(key)) begin
      race_rejects.delete(key);
      race_seq.delete(key);
    end else begin
      race_audit_rejected[key] = 1;
    end
  end else begin
    lpw_model_walker_race_settle(port, seq, int'(want0[23:21]), int'(want0[63:32]), 0);
    race_done[key_of(port, seq)] = 0;
    race_accepted++;
    if (race_rejects.exists(key))
      error($sformatf("port %0d message %0d: reject seen for an accepted cancel", port, seq));
    race_rejects.delete(key);
    race_seq.delete(key);
  end
endfunction

// A new order in doubt is accepted in the freed branch, so its abort flag is known only once its
// audit record has picked the branch. One that leaves earlier is checked then.
function automatic void doubt_new_settle(int port, int session, walker_doubt_t d, bit freed);
  bit abort;
  longint key;
  abort = freed ? !d.alt_audit1[63] : 1'b1;
  key = key_of(port, d.seq);
  if (doubt_user_seen.exists(key)) begin
    if (doubt_user_seen[key] != abort)
      error($sformatf("session %0d, port %0d message %0d: abort %0d, expected %0d", session, port,
                      d.seq, doubt_user_seen[key], abort));
    doubt_user_seen.delete(key);
    return;
  end
  foreach (egress_q[session][port][i])
    if (egress_q[session][port][i].seq == d.seq) egress_q[session][port][i].abort = abort;
endfunction

function automatic bit walker_doubt_abort(lpw_egress_exp e, bit user);
  longint key;
  if (e.beats[0][7:0] != MSG_NEW) return 0;
  key = lane_key(e.port, e.beats[0][63:32]);
  if (!doubt_q.exists(key)) return 0;
  foreach (doubt_q[key][i]) begin
    if (doubt_q[key][i].seq == e.seq && !doubt_q[key][i].audit_seen) begin
      doubt_user_seen[key_of(e.port, e.seq)] = user;
      return 1;
    end
  end
  return 0;
endfunction

function automatic bit walker_race_abort(lpw_egress_exp e, bit user);
  longint key;
  if (e.beats[0][7:0] != MSG_CANCEL) return 0;
  key = key_of(e.port, e.seq);
  if (race_done.exists(key)) return race_done[key] == user;
  key = lane_key(e.port, e.beats[0][63:32]);
  return race_seq.exists(key) && race_seq[key] == e.seq;
endfunction

// TABLE LAYOUTS
// Session of the order that takes record pointer index in a table of total orders.
function automatic int layout_session(int layout, int index, int total);
  case (layout)
    0: return index % 8;
    1: return index / (total / 8);
    default: return (index / (total / 64)) % 8;
  endcase
endfunction

function automatic string layout_name(int layout);
  case (layout)
    0: return "sessions interleaved";
    1: return "sessions in blocks";
    default: return "runs per session repeated";
  endcase
endfunction

// Token of the order at index. CRC-32C is linear, so tokens that step with the layout's session
// pattern would crowd into a few index buckets. An odd multiplier spreads them.
function automatic int unsigned fill_token(int unsigned token_base, int index);
  return token_base ^ (32'(index) * 32'h9E37_79B1);
endfunction

// With every port backlogged the header arbiter grants the ports in turn, so message j of port p
// is accepted as order 8j + p and takes that record pointer. Where all ports send to one session,
// the ports drift apart behind the one lane, so those layouts are sent a run at a time and the
// next run waits for the grants of the last.
task automatic fill_table(int total, int layout, int unsigned token_base);
  int mismatches, group;
  longint granted;
  group = layout == 0 ? total : total / 64;
  granted = lpw_model_stat(0);
  for (int first = 0; first < total; first += group) begin
    for (int index = first; index < first + group; index++) begin
      send(index % 8, make_order(MSG_NEW, 8'(layout_session(layout, index, total)), 0, 0,
                                 fill_token(token_base, index), 100, 1, 10, client_of(index % 8)));
    end
    while (lpw_model_stat(0) < granted + first + group) @(negedge clk);
  end
  drain(40 * total + 20000);
  if (lpw_model_live_orders() != total) begin
    int reasons[int];
    foreach (dut_reason[k]) reasons[dut_reason[k]]++;
    error($sformatf("fill: %0d orders live, expected %0d", lpw_model_live_orders(), total));
    foreach (reasons[r]) $display("fill: %0d verdicts with reason %0d", reasons[r], r);
  end
  mismatches = 0;
  for (int index = 0; index < total; index++)
    if (lpw_model_record_session(index) != layout_session(layout, index, total)) mismatches++;
  if (mismatches != 0)
    error($sformatf("fill: %0d record pointers off the %s layout", mismatches, layout_name(layout)));
  $display("fill: %0d orders live, %s", lpw_model_live_orders(), layout_name(layout));
endtask

// KILLS
// kind 0 global register, 1 session register, 2 account mode, 3 global pin, 4 session pin
task automatic walker_kill(int kind, int target, output longint at);
  case (kind)
    0: reg_write(RegKillGlobal, 1);
    1: reg_write(RegKillSession, 32'(1) << target);
    2: reg_write(RegMode + 16'(4 * target), MODE_KILLED);
    3: begin
      @(negedge clk);
      kill_global_next = 1;
    end
    default: begin
      @(negedge clk);
      kill_session_next = 8'(1) << target;
    end
  endcase
  at = kind < 3 ? last_write_cycle : cycle + 1;
endtask

task automatic walker_unkill();
  kill_global_next  = 0;
  kill_session_next = 0;
  reg_write(RegKillGlobal, 0);
  reg_write(RegKillSession, 0);
  for (int a = 0; a < NumAccounts && a < 8; a++) reg_write(RegMode + 16'(4 * a), MODE_ENFORCE);
endtask

// Waits until every open order of a killed target has had its walker cancel.
task automatic walker_wait(longint limit);
  longint start;
  int open;
  start = cycle;
  open  = lpw_model_walker_open();
  while (open != 0 && cycle - start < limit) begin
    repeat (32) @(negedge clk);
    open = lpw_model_walker_open();
  end
  if (open != 0)
    error($sformatf(
          "walker: %0d open orders of a killed target without a cancel %0d cycles on", open,
          cycle - start));
endtask

// Walker registers of the control port
localparam logic [15:0] WalkerStatusAddr = 16'h0028;
localparam logic [15:0] WalkerPassesAddr = 16'h002C;
localparam logic [15:0] WalkerCancelsAddr = 16'h0030;

task automatic walker_finish();
  string text;
  logic [31:0] status, passes, cancels;
  reg_read(WalkerStatusAddr, status);
  reg_read(WalkerPassesAddr, passes);
  reg_read(WalkerCancelsAddr, cancels);
  if (status[0]) error($sformatf("WALKER_STATUS %h, busy once the sweep has settled", status));
  if (lpw_model_walker_settle_idle() != 0 || lpw_model_walker_stat(3) != 0 || doubt_kept + doubt_freed != 0)
    $display("walker: records closed with the set in doubt, %0d kept by the set, %0d freed at their close; verdicts beside them %0d kept, %0d freed",
             lpw_model_walker_stat(3), lpw_model_walker_stat(4), doubt_kept, doubt_freed);
  if (cancels != 32'(lpw_model_walker_stat(0)))
    error($sformatf("WALKER_CANCELS %0d, expected %0d", cancels, lpw_model_walker_stat(0)));
  if (lpw_model_walker_stat(0) != 0 && passes == 0) error("WALKER_PASSES 0 after a sweep");
  text = lpw_model_walker_done();
  if (text != "") error($sformatf("walker: %s", text));
  if (race_seq.size() != 0)
    error($sformatf("walker: %0d strategy cancels met the walker and were never settled",
                    race_seq.size()));
  $display("walker: %0d cancels, %0d for orders closed after their read, %0d beside a strategy cancel",
           lpw_model_walker_stat(0), lpw_model_walker_stat(1), lpw_model_walker_stat(2));
endtask

// FULL TABLE SWEEP
// A full table is killed with every session ready and acking each walker cancel as it arrives.
// The figure is taken from the kill cycle to the last beat of the last walker cancel.
task automatic walker_sweep_test(int layout, int kind, int target);
  longint kill_at, cycles, first_count, limit;
  int expected, accounts;
  string make_target;
  logic [31:0] status;
  directed_setup(4);
  for (int s = 0; s < 8; s++) begin
    sess[s].ready_pct = 100;
    sess[s].walker_answer = 1;
    sess[s].walker_reject_pct = 0;
  end
  fill_table(NumRecords, layout, 32'h2000_0000);
  expected = 0;
  for (int index = 0; index < NumRecords; index++) begin
    case (kind)
      0: expected++;
      1: expected += layout_session(layout, index, NumRecords) == target;
      default: expected += (index % 8) % NumAccounts == target;
    endcase
  end
  first_count = walker_total;
  walker_kill(kind, target, kill_at);
  repeat (40) @(negedge clk);
  reg_read(WalkerStatusAddr, status);
  if (!status[0]) error($sformatf("WALKER_STATUS %h, idle 40 cycles after the kill", status));
  walker_wait(4 * 36000);
  drain(8 * NumRecords + 20000);
  walker_finish();
  cycles = walker_last_beat - kill_at;
  limit = longint'(36000) * NumRecords / 32768;
  make_target = NumRecords == 32768 ? "make soak" : "make test";
  $display("walker sweep: %s, %0d records, kill %0d, %0d cancels, %0d cycles from the kill to the last cancel beat, limit %0d (%s, %s)",
           layout_name(layout), NumRecords, kind, walker_total - first_count, cycles, limit, test_name,
           make_target);
  if (walker_total - first_count != expected)
    error($sformatf("walker sweep: %0d cancels, expected %0d", walker_total - first_count, expected));
  if (cycles > limit)
    error($sformatf("walker sweep: %0d cycles from the kill to the last cancel beat, over %0d",
                    cycles, limit));
  accounts = NumAccounts < 8 ? NumAccounts : 8;
  check_state(accounts);
endtask

// RANDOM TRAFFIC WITH KILLS
task automatic walker_traffic_setup();
  setup_default(6);
  avoid_killed = 0;
  pct_new = 70;
  pct_cancel = 10;
  pct_error = 0;
  fill_bg_pct = 0;
  for (int s = 0; s < 8; s++) begin
    sess[s].delay_max = 30;
    sess[s].fill_pct = 30;
    sess[s].walker_answer = 1;
  end
  gen_budget = gen_count + NumRecords / 2;
  set_traffic(1);
  while (gen_count < gen_budget) @(negedge clk);
  set_traffic(0);
  drain();
  $display("traffic: %0d orders live before the kills", lpw_model_live_orders());
endtask

task automatic walker_traffic_end();
  set_traffic(0);
  walker_wait(40000);
  fill_bg_pct = 0;
  drain(60000);
  walker_finish();
  walker_unkill();
  drain();
  check_state(NumAccounts < 8 ? NumAccounts : 8);
endtask

// Kills that join a running sweep: a second account, the same account again, then a session.
task automatic test_walker_join();
  longint at;
  walker_traffic_setup();
  fill_bg_pct = 20;
  gen_budget = gen_count + 1500;
  set_traffic(1);
  repeat (200) @(negedge clk);
  walker_kill(2, 1, at);
  repeat (60) @(negedge clk);
  walker_kill(2, 2, at);
  repeat (60) @(negedge clk);
  walker_kill(2, 1, at);
  repeat (100) @(negedge clk);
  walker_kill(1, 5, at);
  while (gen_count < gen_budget) @(negedge clk);
  walker_traffic_end();
endtask

// Exchange rejects of walker cancels leave their orders open for a further pass.
task automatic test_walker_second_pass();
  longint at, first_count;
  walker_traffic_setup();
  for (int s = 0; s < 8; s++) sess[s].walker_reject_pct = 40;
  first_count = walker_total;
  fill_bg_pct = 20;
  gen_budget = gen_count + 800;
  set_traffic(1);
  repeat (100) @(negedge clk);
  walker_kill(0, 0, at);
  while (gen_count < gen_budget) @(negedge clk);
  walker_traffic_end();
  $display("second pass: %0d walker cancels, %0d exchange rejects of them", walker_total - first_count,
           lpw_model_event_count(3));
  if (lpw_model_walker_stat(0) <= lpw_model_live_orders())
    error("second pass: no walker cancel was sent twice");
endtask

// Fills, acks, unsolicited cancels and strategy cancels landing on orders being swept.
task automatic test_walker_reports();
  longint at;
  walker_traffic_setup();
  pct_cancel = 25;
  fill_bg_pct = 200;
  for (int s = 0; s < 8; s++) begin
    sess[s].fill_pct = 80;
    sess[s].unsol_pct = 10;
    sess[s].delay_max = 8;
  end
  gen_budget = gen_count + 1200;
  set_traffic(1);
  repeat (150) @(negedge clk);
  walker_kill(2, 0, at);
  repeat (150) @(negedge clk);
  walker_kill(2, 3, at);
  while (gen_count < gen_budget) @(negedge clk);
  walker_traffic_end();
endtask

// Orders whose strategy cancel is pending are skipped. The exchange then rejects those cancels,
// and the walker must come back for the orders.
task automatic test_walker_cancel_reject();
  longint at, seq[$];
  directed_setup(4);
  for (int i = 0; i < 96; i++) void'(send_new(i % 8, (i / 8) % 8, 0, 0, 32'h7000_0000 + i, 100, 2, 10));
  drain();
  for (int i = 0; i < 96; i += 4) seq.push_back(send_cancel(i % 8, (i / 8) % 8, 32'h7000_0000 + i));
  drain();
  foreach (seq[k]) expect_reason(4 * k % 8, seq[k], RSN_ACCEPT, 1);
  walker_kill(0, 0, at);
  walker_wait(20000);
  drain();
  if (walker_total != 72) error($sformatf("cancel reject: %0d walker cancels before the rejects, expected 72", walker_total));
  for (int i = 0; i < 96; i += 4) report((i / 8) % 8, RPT_EXCH_REJECT, MSG_CANCEL, 32'h7000_0000 + i, 0, 0);
  walker_wait(20000);
  drain();
  if (walker_total != 96) error($sformatf("cancel reject: %0d walker cancels in all, expected 96", walker_total));
  walker_finish();
  walker_unkill();
  drain();
  check_state(4);
endtask

// Kill by pin and by register, each cleared before the next.
task automatic test_walker_pins();
  longint at;
  walker_traffic_setup();
  fill_bg_pct = 20;
  for (int kind = 0; kind < 5; kind++) begin
    gen_budget = gen_count + 400;
    set_traffic(1);
    repeat (100) @(negedge clk);
    walker_kill(kind, kind == 2 ? 1 : 2 + kind, at);
    while (gen_count < gen_budget) @(negedge clk);
    walker_traffic_end();
  end
endtask

// A strategy cancel of each order while the walker sweeps the same orders.
task automatic test_walker_race();
  longint at;
  int total;
  directed_setup(4);
  total = NumRecords / 2;
  fill_table(total, 0, 32'h3000_0000);
  // Each port cancels its own orders in pointer order, and the kill lands while they flow,
  // so the walker overtakes them part way.
  for (int j = 0; j < total / 8; j++) begin
    for (int p = 0; p < 8; p++)
      void'(send_cancel(p, (8 * j + p) % 8, fill_token(32'h3000_0000, 8 * j + p)));
  end
  repeat (total / 4) @(negedge clk);
  walker_kill(0, 0, at);
  walker_wait(20000);
  drain(40000);
  walker_finish();
  $display("race: %0d strategy cancels met the walker, %0d accepted and %0d rejected",
           race_accepted + race_rejected, race_accepted, race_rejected);
  if (race_accepted + race_rejected == 0) error("race: no strategy cancel met the walker");
  walker_unkill();
  close_all();
  check_state(4);
endtask

// Cursor 2 waits on a stalled lane while fills close its orders and other sessions reuse the
// pointers. Every new order must still be cancelled by its own strategy.
task automatic test_walker_stalled_lane();
  longint at;
  int unsigned tokens[$];
  directed_setup(4);
  for (int i = 0; i < 160; i++) void'(send_new(i % 8, 2, 0, 0, 32'h4000_0000 + i, 100, 3, 10));
  for (int i = 0; i < 64; i++) void'(send_new(i % 8, 3, 0, 0, 32'h4100_0000 + i, 100, 3, 10));
  drain();
  sess[2].ready_pct = 0;
  sess[2].ready_run = 0;
  sess[2].ready = 0;
  repeat (20) @(negedge clk);
  for (int i = 160; i < 176; i++) void'(send_new(i % 8, 2, 0, 0, 32'h4000_0000 + i, 100, 3, 10));
  repeat (60) @(negedge clk);
  walker_kill(1, 2, at);
  repeat (300) @(negedge clk);
  for (int i = 0; i < 176; i++) report(2, RPT_FILL, 0, 32'h4000_0000 + i, 3, 0);
  repeat (800) @(negedge clk);
  for (int i = 0; i < 160; i++) begin
    void'(send_new(i % 8, i % 2 ? 4 : 5, 0, 0, 32'h4200_0000 + i, 100, 3, 10));
  end
  repeat (600) @(negedge clk);
  for (int i = 0; i < 160; i++) void'(send_cancel(i % 8, i % 2 ? 4 : 5, 32'h4200_0000 + i));
  repeat (600) @(negedge clk);
  sess[2].ready_pct = 100;
  walker_wait(20000);
  drain(40000);
  walker_finish();
  if (count_reason(RSN_CANCEL_PENDING) != 0)
    error($sformatf("stalled lane: %0d strategy cancels rejected with CANCEL_PENDING",
                    count_reason(RSN_CANCEL_PENDING)));
  walker_unkill();
  close_all();
  check_state(4);
endtask

// Orders of account 2 accepted in the slots just before its kill, while the walker is held on
// the stalled lanes of account 1.
task automatic test_walker_join_slots();
  longint at;
  int accepted, rejected;
  directed_setup(4);
  for (int i = 0; i < 128; i++) void'(send_new(i % 2 ? 5 : 1, i % 4, 0, 0, 32'h5000_0000 + i, 100, 1, 10));
  drain();
  for (int s = 0; s < 4; s++) begin
    sess[s].ready_pct = 0;
    sess[s].ready_run = 0;
    sess[s].ready = 0;
  end
  walker_kill(2, 1, at);
  repeat (200) @(negedge clk);
  accepted = 0;
  rejected = 0;
  for (int d = 0; d < 24; d++) begin
    longint seq;
    reg_write(RegMode + 16'(4 * 2), MODE_ENFORCE);
    seq = send_new(d % 2 ? 6 : 2, 4 + d % 4, 0, 0, 32'h5100_0000 + d, 100, 1, 10);
    repeat (d) @(negedge clk);
    walker_kill(2, 2, at);
    repeat (120) @(negedge clk);
    if (!dut_reason.exists(key_of(d % 2 ? 6 : 2, seq))) error("join slots: no verdict");
    else if (dut_reason[key_of(d % 2 ? 6 : 2, seq)] == RSN_ACCEPT) accepted++;
    else rejected++;
  end
  $display("join slots: %0d orders accepted before the kill, %0d rejected after it", accepted,
           rejected);
  if (accepted == 0 || rejected == 0) error("join slots: the kill did not fall between the orders");
  for (int s = 0; s < 4; s++) sess[s].ready_pct = 100;
  walker_wait(20000);
  drain(40000);
  walker_finish();
  walker_unkill();
  close_all();
  check_state(4);
endtask

// Reset in the middle of a sweep, then a whole sweep after it.
task automatic test_walker_reset();
  longint at;
  directed_setup(4);
  fill_table(NumRecords, 2, 32'h6000_0000);
  walker_kill(0, 0, at);
  repeat (NumRecords / 4) @(negedge clk);
  if (walker_total == 0) error("reset: no walker cancel before the reset");
  @(posedge clk);
  #0.3;
  apply_reset(5);
  wait_start();
  directed_setup(4);
  fill_table(NumRecords / 2, 0, 32'h6100_0000);
  walker_kill(3, 0, at);
  walker_wait(20000);
  drain(40000);
  walker_finish();
  walker_unkill();
  drain();
  check_state(4);
endtask

// Strategy cancels and replaces of killed orders in random traffic with fills, unsolicited cancels
// and exchange rejects, through an account kill, a session kill and a second account kill.
task automatic test_walker_strategy_random();
  longint at;
  walker_traffic_setup();
  pct_new = 55;
  pct_cancel = 25;
  fill_bg_pct = 120;
  for (int s = 0; s < 8; s++) begin
    sess[s].fill_pct = 60;
    sess[s].unsol_pct = 8;
    sess[s].delay_max = 12;
    sess[s].ready_pct = 70;
  end
  gen_budget = gen_count + 2400;
  set_traffic(1);
  repeat (150) @(negedge clk);
  walker_kill(2, 0, at);
  repeat (200) @(negedge clk);
  walker_kill(1, 3, at);
  repeat (200) @(negedge clk);
  walker_kill(2, 2, at);
  while (gen_count < gen_budget) @(negedge clk);
  walker_traffic_end();
  $display("strategy random: %0d cancels and %0d replaces of killed orders, %0d strategy cancels met the walker (%0d accepted, %0d rejected), %0d verdicts beside a record in doubt",
           lpw_model_walker_stat(5), lpw_model_walker_stat(6), race_accepted + race_rejected,
           race_accepted, race_rejected, doubt_kept + doubt_freed);
  if (lpw_model_walker_stat(5) == 0 || lpw_model_walker_stat(6) == 0)
    error("strategy random: no cancel or no replace of a killed order was sent");
  if (race_accepted + race_rejected == 0) error("strategy random: no strategy cancel met the walker");
  if (count_reason(RSN_KILL_ACCOUNT) + count_reason(RSN_KILL_SESSION) == 0)
    error("strategy random: no replace or new order was rejected for a kill");
  if (lpw_model_walker_stat(3) + lpw_model_walker_stat(4) == 0)
    error("strategy random: no killed order closed with the walker's set in doubt");
endtask

// Session 3's lane is held after its 48 orders have left, so the walker sets the cancel pending of
// the orders its queues have room for and waits. Fills close every order. Each port then cancels
// two of its orders, one early and one late in pointer order, which is all its queue for the held
// lane takes. An order whose set came first is kept closed and its cancel gets CANCEL_PENDING, and
// one freed at its fill gets UNKNOWN_TOKEN. Once the lane runs, the kept orders and no others get
// a walker cancel.
task automatic test_walker_close_doubt();
  longint at, first_count;
  longint seq[16];
  int kept, freed;
  directed_setup(4);
  for (int i = 0; i < 48; i++) void'(send_new(i % 8, 3, 0, 0, 32'h4400_0000 + i, 100, 3, 10));
  drain();
  hold_session(3, 1);
  first_count = walker_total;
  walker_kill(1, 3, at);
  repeat (300) @(negedge clk);
  for (int i = 0; i < 48; i++) report(3, RPT_FILL, 0, 32'h4400_0000 + i, 3, 0);
  while (sess[3].busy()) @(negedge clk);
  repeat (40) @(negedge clk);
  for (int k = 0; k < 16; k++)
    seq[k] = send_cancel(k % 8, 3, 32'h4400_0000 + (k < 8 ? 8 : 40) + k % 8);
  repeat (300) @(negedge clk);
  kept  = 0;
  freed = 0;
  for (int k = 0; k < 16; k++) begin
    if (!dut_reason.exists(key_of(k % 8, seq[k]))) error("close doubt: a cancel got no verdict");
    else if (dut_reason[key_of(k % 8, seq[k])] == RSN_CANCEL_PENDING) kept++;
    else if (dut_reason[key_of(k % 8, seq[k])] == RSN_UNKNOWN_TOKEN) freed++;
    else error($sformatf("close doubt: a cancel got reason %0d", dut_reason[key_of(k % 8, seq[k])]));
  end
  hold_session(3, 0);
  walker_wait(20000);
  drain(40000);
  walker_finish();
  $display("close doubt: cancels of %0d orders kept by the walker's set and %0d freed at the fill, %0d walker cancels, %0d orders kept in all",
           kept, freed, walker_total - first_count, lpw_model_walker_stat(3));
  if (kept == 0 || freed == 0) error("close doubt: the held lane did not split the cancelled orders");
  if (walker_total - first_count != lpw_model_walker_stat(3))
    error($sformatf("close doubt: %0d walker cancels for %0d orders kept by the set",
                    walker_total - first_count, lpw_model_walker_stat(3)));
  walker_unkill();
  close_all();
  check_state(4);
endtask

task automatic run_walker_test(string name, output bit found);
  found = 1;
  case (name)
    "walker_sweep_interleaved": walker_sweep_test(0, 0, 0);
    "walker_sweep_blocks": walker_sweep_test(1, 0, 0);
    "walker_sweep_runs": walker_sweep_test(2, 0, 0);
    "walker_sweep_session": walker_sweep_test(2, 1, 6);
    "walker_sweep_account": walker_sweep_test(2, 2, 3);
    "walker_join": test_walker_join();
    "walker_join_slots": test_walker_join_slots();
    "walker_second_pass": test_walker_second_pass();
    "walker_cancel_reject": test_walker_cancel_reject();
    "walker_reports": test_walker_reports();
    "walker_pins": test_walker_pins();
    "walker_race": test_walker_race();
    "walker_stalled_lane": test_walker_stalled_lane();
    "walker_reset": test_walker_reset();
    "walker_strategy_random": test_walker_strategy_random();
    "walker_close_doubt": test_walker_close_doubt();
    default: found = 0;
  endcase
endtask
