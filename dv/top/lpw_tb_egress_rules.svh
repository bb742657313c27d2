// EGRESS RULES AT THE CYCLE

// LANE BEAT LOG
// Every beat shown on a session port, with the cycle it first became valid and the cycle the
// session took it. A beat that stops being valid, or changes, before it is taken is an error.
typedef struct {
  longint valid;
  longint taken;  // -1 until the session takes it
  logic [63:0] data;
  bit last;
  bit user;
} rules_beat_t;

typedef struct {
  longint cycle;
  logic [63:0] data;
} rules_transfer_t;

bit rules_log_on = 0;
rules_beat_t rules_beats[8][$];
rules_transfer_t rules_strat_log[8][$];  // strategy port transfers
rules_transfer_t rules_rej_log[8][$];  // reject port transfers
bit rules_waiting[8];  // a beat was valid and not taken in the previous cycle
logic [65:0] rules_waiting_beat[8];

always @(negedge clk) begin
  if (!rules_log_on || !rst_ni) begin
    for (int s = 0; s < 8; s++) rules_waiting[s] = 0;
  end else begin
    for (int s = 0; s < 8; s++) begin
      if (rules_waiting[s] &&
          (!sess_tvalid[s] || {sess_tdata[s], sess_tlast[s], sess_tuser[s]} != rules_waiting_beat[s]))
        error($sformatf("session %0d: beat %h left the port before it was taken", s,
                        rules_waiting_beat[s][65:2]));
      if (sess_tvalid[s] && !rules_waiting[s]) begin
        rules_beat_t beat;
        beat.valid = cycle;
        beat.taken = -1;
        beat.data = sess_tdata[s];
        beat.last = sess_tlast[s];
        beat.user = sess_tuser[s];
        rules_beats[s].push_back(beat);
      end
      if (sess_tvalid[s] && sess_tready[s]) rules_beats[s][rules_beats[s].size()-1].taken = cycle;
      rules_waiting[s] = sess_tvalid[s] && !sess_tready[s];
      rules_waiting_beat[s] = {sess_tdata[s], sess_tlast[s], sess_tuser[s]};

      if (strat_tvalid[s] && strat_tready[s]) begin
        rules_transfer_t transfer;
        transfer.cycle = cycle;
        transfer.data  = strat_tdata[s];
        rules_strat_log[s].push_back(transfer);
      end
      if (rej_tvalid[s] && rej_tready[s]) begin
        rules_transfer_t transfer;
        transfer.cycle = cycle;
        transfer.data  = rej_tdata[s];
        rules_rej_log[s].push_back(transfer);
      end
    end
  end
end

function automatic void rules_log_clear();
  for (int s = 0; s < 8; s++) begin
    rules_beats[s].delete();
    rules_strat_log[s].delete();
    rules_rej_log[s].delete();
  end
endfunction

// Index of the first logged beat of a lane with this data, from index from on
function automatic int rules_find(int lane, logic [63:0] data, int from = 0);
  for (int i = from; i < rules_beats[lane].size(); i++) if (rules_beats[lane][i].data == data) return i;
  return -1;
endfunction

// Index of the last beat of the message that starts at first, -1 if it has not ended
function automatic int rules_message_end(int lane, int first);
  for (int i = first; i < rules_beats[lane].size(); i++) if (rules_beats[lane][i].last) return i;
  return -1;
endfunction

function automatic longint rules_transfer_of(int port, logic [63:0] data);
  foreach (rules_strat_log[port][i])
    if (rules_strat_log[port][i].data == data) return rules_strat_log[port][i].cycle;
  return -1;
endfunction

function automatic longint rules_max(longint a, longint b);
  return a > b ? a : b;
endfunction

// STALLED TAIL WITH ITS NEXT BEAT AROUND THE FREE OUTPUT REGISTER
// Port 0 sends an order to held session 5 whose tail stops after beat k (4 or 6). The session then
// takes beats 0 to k - 1 in R to R + k - 1, so the lane takes beat k from its queue in T = R + k - 1,
// and takes beat k in X = T + 1 + h after holding tready low for h cycles. Beat k + 1 is in the queue
// from Q = X - 1, X or X + 1. Once L cycles without it have counted, the lane decides in the first
// cycle from T + L in which its output register is free, max(T + L, X): a beat in the queue then is
// taken, and otherwise the zero beat goes out with tlast and tuser and the rest of the message is
// discarded. So the order leaves whole with beat k + 1 valid in max(Q, X) + 1 when Q <= max(T + L, X),
// and is cut with the zero beat valid in max(T + L, X) + 1 otherwise. Port 0's next order to the
// session follows the tail, so it shows whatever reaches the lane behind the decision.
localparam int RulesStallLane = 5;
localparam int RulesStallPort = 0;

task automatic stall_late_run(int limit, int stop, int hold, int offset, bit accept,
                              output int outcome);
  lpw_tb_msg_t msg, follower;
  longint seq, next_seq, ready_from, load_last, taken_last, arrive, release_at, decide;
  longint expected, sent;
  int first, last, next;
  bit cut;
  string name;
  rules_beat_t beat;
  name = $sformatf("stall late beat, L %0d, beat %0d last in, held %0d, beat %0d in the queue at X %0s%0d",
                   limit, stop, hold, stop + 1, offset < 0 ? "- " : "+ ", offset < 0 ? -offset : offset);
  outcome = -1;
  hold_session(RulesStallLane, 1);
  repeat (4) @(negedge clk);
  rules_log_clear();
  msg = make_order(MSG_NEW, RulesStallLane, 0, 0, dir_token++, 100, accept ? 5 : 0, 10,
                   client_of(RulesStallPort));
  msg.stall = 1;
  msg.stall_at = stop;
  seq = send_msg(RulesStallPort, msg);
  follower = make_order(MSG_NEW, RulesStallLane, 0, 0, dir_token++, 100, 5, 10,
                        client_of(RulesStallPort));
  next_seq = send_msg(RulesStallPort, follower);
  while (!strat[RulesStallPort].stalled()) @(negedge clk);
  repeat (40) @(negedge clk);
  if (!sess_tvalid[RulesStallLane]) error($sformatf("%s: lane shows no beat 0 while its session is held", name));

  // cycles of the run from the rule
  ready_from = cycle + 1;
  load_last = ready_from + stop - 1;
  taken_last = load_last + 1 + hold;
  arrive = taken_last + offset;
  release_at = arrive - 4;
  decide = rules_max(load_last + limit, taken_last);
  cut = arrive > decide;
  if (cut) lpw_model_mark_stalled(RulesStallPort);

  session_ready_next(RulesStallLane, 1);
  while (cycle < taken_last + 4) begin
    if (cycle == release_at) strat[RulesStallPort].release_stall = 1;
    if (hold > 0 && cycle == load_last) session_ready_next(RulesStallLane, 0);
    if (hold > 0 && cycle == load_last + hold) session_ready_next(RulesStallLane, 1);
    @(negedge clk);
    #0.2;
  end
  drain();
  expect_reason(RulesStallPort, seq, accept ? RSN_ACCEPT : RSN_QTY_ZERO, accept);
  expect_reason(RulesStallPort, next_seq, RSN_ACCEPT, 1);

  // the stimulus itself
  sent = rules_transfer_of(RulesStallPort, msg.beats[stop+1]);
  if (sent != arrive - 2) begin
    error($sformatf("%s: beat %0d transferred in %0d, the test expects %0d", name, stop + 1, sent,
                    arrive - 2));
    return;
  end
  first = rules_find(RulesStallLane, msg.beats[0]);
  last = first < 0 ? -1 : rules_message_end(RulesStallLane, first);
  if (first < 0 || last < 0 || last < first + stop + 1) begin
    error($sformatf("%s: the order shows %0d beats on the lane", name, last < 0 ? 0 : last - first + 1));
    return;
  end
  for (int k = 1; k <= stop; k++) begin
    if (rules_beats[RulesStallLane][first+k].valid != ready_from + k)
      error($sformatf("%s: beat %0d valid in %0d, expected R + %0d = %0d", name, k,
                      rules_beats[RulesStallLane][first+k].valid, k, ready_from + k));
  end
  if (rules_beats[RulesStallLane][first+stop].taken != taken_last)
    error($sformatf("%s: beat %0d taken in %0d, the test expects %0d", name, stop,
                    rules_beats[RulesStallLane][first+stop].taken, taken_last));

  // the beat after the stall
  beat = rules_beats[RulesStallLane][first+stop+1];
  if (cut) begin
    expected = decide + 1;
    if (beat.valid != expected || beat.data != 0 || !beat.last || !beat.user)
      error($sformatf("%s: expected the zero beat with tlast and tuser valid in %0d (T %0d), seen %h last %0d user %0d valid in %0d",
                      name, expected, load_last, beat.data, beat.last, beat.user, beat.valid));
    if (last != first + stop + 1)
      error($sformatf("%s: the cut order shows %0d beats, expected %0d", name, last - first + 1,
                      stop + 2));
  end else begin
    expected = rules_max(arrive, taken_last) + 1;
    if (beat.valid != expected || beat.data != msg.beats[stop+1] || beat.last != (stop + 1 == 7))
      error($sformatf("%s: expected beat %0d valid in %0d (T %0d), seen %h last %0d user %0d valid in %0d",
                      name, stop + 1, expected, load_last, beat.data, beat.last, beat.user,
                      beat.valid));
    if (last != first + 7 || rules_beats[RulesStallLane][last].user != !accept)
      error($sformatf("%s: the order shows %0d beats ending with tuser %0d, expected 8 with tuser %0d",
                      name, last - first + 1, rules_beats[RulesStallLane][last].user, !accept));
  end

  // The rest of a cut order is discarded, so the next beat on the lane is beat 0 of the next
  // order, which starts on an idle lane in G + 2.
  next = last + 1;
  if (next >= rules_beats[RulesStallLane].size() ||
      rules_beats[RulesStallLane][next].data != follower.beats[0])
    error($sformatf("%s: the beat after the order on the lane is not beat 0 of port %0d message %0d",
                    name, RulesStallPort, next_seq));
  else if (rules_beats[RulesStallLane][next].valid != grant_of(RulesStallPort, next_seq) + 3)
    error($sformatf("%s: beat 0 of the next order valid in %0d, expected G + 3 = %0d", name,
                    rules_beats[RulesStallLane][next].valid, grant_of(RulesStallPort, next_seq) + 3));
  outcome = cut ? (accept ? 2 : 3) : (arrive > load_last + limit ? 1 : 0);
endtask

task automatic test_egress_stall_late_beat();
  int limits[3] = '{1, 2, 3};
  int stops[2] = '{4, 6};
  int counts[4];
  longint late_aborts;
  int runs, outcome;
  directed_setup(4);
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  drain();
  foreach (lane_prev_cut[lane]) lane_prev_cut[lane] = 0;
  late_aborts = lpw_model_reject_count(RSN_LATE_ABORT);
  foreach (counts[i]) counts[i] = 0;
  rules_log_on = 1;
  runs = 0;
  foreach (limits[li]) begin
    reg_write(RegStallLimit, limits[li]);
    foreach (stops[si]) begin
      for (int hold = 0; hold <= 4; hold++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          stall_late_run(limits[li], stops[si], hold, offset, runs % 2 == 0, outcome);
          runs++;
          if (outcome < 0) continue;
          counts[outcome]++;
          if (outcome == 2) late_aborts++;
        end
      end
    end
  end
  rules_log_on = 0;
  $display("stall late beat: %0d runs, %0d whole with the beat in by T + L, %0d whole with it in after T + L, %0d cut and accepted, %0d cut and rejected",
           runs, counts[0], counts[1], counts[2], counts[3]);
  if (counts[1] == 0 || counts[2] == 0 || counts[3] == 0)
    error("stall late beat: the sweep did not reach every outcome");
  expect_late_aborts(late_aborts, "stall late beat");
  check_event(EVT_LATE_ABORT, "LATE_ABORT");
  check_event(EVT_RELEASE, "RELEASE");
  reg_write(RegStallLimit, 256);
  check_state(4);
  close_all();
  check_state(4);
endtask

// LANE STARTS AGAINST THE BEAT LOG
// Each message of the bench's lane log is matched to its beats, and every message after the first
// is held to the start cycle of the egress timing rules, which holds when it was already requesting
// in the pick cycle S. The lane picks in the cycle after a walker cancel loads beat 3, in the cycle
// a port message loads its final beat when its verdict came earlier, and otherwise in the cycle after
// the verdict released that beat. A port message loads beat 0 in S and a walker cancel in S + 1 at
// the earliest, each in a cycle in which the output register is empty or the session takes its
// beat. A walker cancel loads beats 1 to 3 as the session takes the beat before. The counts are by
// kind of the previous and the next message (port 0, walker 1), and late counts walker cancels that
// started a cycle after a port message would have.
function automatic void rules_lane_starts(string name, int lane, int from, inout int counts[4],
                                          inout int late);
  int first, last, prev_last;
  lane_entry_t prev, cur;
  first = from;
  prev_last = -1;
  foreach (lane_log[lane][i]) begin
    cur  = lane_log[lane][i];
    last = first < rules_beats[lane].size() ? rules_message_end(lane, first) : -1;
    if (last < 0 || rules_beats[lane][first].valid != cur.first_valid ||
        rules_beats[lane][last].valid != cur.last_valid) begin
      error($sformatf("%s: lane %0d message %0d of %0d (%s) not found in the beat log", name, lane,
                      i, lane_log[lane].size(), cur.walker ? "walker cancel" : "port message"));
      return;
    end
    if (prev_last >= 0) begin
      longint pick, expected, prev_valid, prev_taken;
      prev = lane_log[lane][i-1];
      prev_valid = rules_beats[lane][prev_last].valid;
      prev_taken = rules_beats[lane][prev_last].taken;
      if (prev.walker || prev.verdict_cycle >= prev_valid - 1) pick = prev_valid;
      else pick = prev_valid - 1;
      expected = rules_max(pick + (cur.walker ? 2 : 1), prev_taken + 1);
      if (rules_beats[lane][first].valid != expected)
        error($sformatf("%s: lane %0d %s beat 0 valid in %0d, expected %0d (pick in %0d, %s final beat valid in %0d and taken in %0d%s)",
                        name, lane, cur.walker ? "walker cancel" : $sformatf("port %0d message", cur.port),
                        rules_beats[lane][first].valid, expected, pick,
                        prev.walker ? "walker cancel's" : $sformatf("port %0d message's", prev.port),
                        prev_valid, prev_taken,
                        prev.walker ? "" : $sformatf(", verdict in %0d", prev.verdict_cycle)));
      counts[2*prev.walker+cur.walker]++;
      if (cur.walker && pick + 2 > prev_taken + 1) late++;
    end
    if (cur.walker) begin
      if (last != first + 3) error($sformatf("%s: lane %0d walker cancel of %0d beats", name, lane, last - first + 1));
      for (int k = first + 1; k <= last; k++) begin
        if (rules_beats[lane][k].valid != rules_beats[lane][k-1].taken + 1)
          error($sformatf("%s: lane %0d walker cancel beat %0d valid in %0d, beat %0d taken in %0d", name,
                          lane, k - first, rules_beats[lane][k].valid, k - first - 1,
                          rules_beats[lane][k-1].taken));
      end
    end
    prev_last = last;
    first = last + 1;
  end
  if (first != rules_beats[lane].size())
    error($sformatf("%s: lane %0d shows %0d beats after its last logged message", name, lane,
                    rules_beats[lane].size() - first));
endfunction

// WALKER CANCEL BEATS UNDER BACKPRESSURE
// Session 6 holds eight live orders and is held while port 0's cancel A of an unknown token takes
// its lane, and a session kill queues a walker cancel for each order. Ports 1 to 7 and then port 0
// queue orders for session 6, and the session runs ready about half of the time. Every requester
// waits from the start, so each start is held to its cycle by the lane log check above. With the
// kill held the cancels go right behind A, and with it cleared they take turns with the ports.
localparam int RulesWalkerLane = 6;

task automatic test_egress_walker_beats();
  int counts[4];
  int late;
  longint at;
  foreach (counts[i]) counts[i] = 0;
  late = 0;
  directed_setup(4);
  for (int part = 0; part < 2; part++) begin
    string name;
    name = $sformatf("walker beats, kill %0s", part == 0 ? "held" : "cleared");
    for (int i = 0; i < 8; i++) void'(send_new(i, RulesWalkerLane, 0, 0, dir_token++, 100, 1, 10));
    drain();
    hold_session(RulesWalkerLane, 1);
    repeat (4) @(negedge clk);
    rules_log_clear();
    rules_log_on = 1;
    lane_log[RulesWalkerLane].delete();
    lane_log_on = 1;
    void'(send_cancel(0, RulesWalkerLane, dir_token++));
    repeat (60) @(negedge clk);
    if (!sess_tvalid[RulesWalkerLane]) error($sformatf("%s: port 0 did not take the lane", name));
    walker_kill(1, RulesWalkerLane, at);
    repeat (300) @(negedge clk);
    if (part == 1) reg_write(RegKillSession, 0);
    for (int p = 1; p < 8; p++) void'(send_new(p, RulesWalkerLane, 0, 0, dir_token++, 100, 1, 10));
    void'(send_new(0, RulesWalkerLane, 0, 0, dir_token++, 100, 1, 10));
    repeat (100) @(negedge clk);
    sess[RulesWalkerLane].ready_pct = 50;
    sess[RulesWalkerLane].ready_run = 0;
    walker_wait(20000);
    drain(40000);
    lane_log_on = 0;
    rules_log_on = 0;
    if (lane_log[RulesWalkerLane].size() != 17)
      error($sformatf("%s: %0d messages on the lane, expected A, 8 walker cancels and 8 orders", name,
                      lane_log[RulesWalkerLane].size()));
    rules_lane_starts(name, RulesWalkerLane, 0, counts, late);
    sess[RulesWalkerLane].ready_pct = 100;
    walker_finish();
    walker_unkill();
    close_all();
    check_state(4);
  end
  $display("walker beats: starts after port and port %0d, port and walker %0d, walker and port %0d, walker and walker %0d; %0d walker cancels a cycle later than a port message",
           counts[0], counts[1], counts[2], counts[3], late);
  foreach (counts[i])
    if (counts[i] == 0) error("walker beats: some kind of start was never reached");
  if (late == 0) error("walker beats: no walker cancel followed a beat taken at once");
endtask

// WALKER CANCEL AFTER A FINAL BEAT RELEASED BY ITS OWN VERDICT
// Port 1 owns two live orders on session 5, or one in the port rounds. An account kill queues their
// walker cancels while the session is held, so W1 takes the lane and the session takes its beats 0
// and 1, and W2 waits in the cancel queue. The kill is then cleared, port 2 sends C to session 5 in
// the port rounds, and port 0 sends order A. The session takes W1's beat 2 in Y and runs from then
// on, so the lane loads W1's beat 3 in Y, picks A in Y + 1 (the pointer is 0 after a cancel), loads
// A's final beat in L = Y + 8 and shows it in max(L, V) + 1. Y is set so that L is V + 2 to V - 1,
// on both phases of V. The pointer is 1 after A. With V < L the lane picks in L and the next message
// shows beat 0 in L + 2. With V >= L it picks in V + 1, so C shows beat 0 in V + 2 and W2 in V + 3.
localparam int RulesEdgeLane = 5;

task automatic test_egress_walker_release_edge();
  int offsets[4] = '{2, 1, 0, -1};
  int late_walker, held_runs;
  longint at;
  directed_setup(4);
  late_walker = 0;
  held_runs = 0;
  for (int variant = 0; variant < 2; variant++) begin
    foreach (offsets[i]) begin
      for (int parity = 0; parity < 2; parity++) begin
        lpw_tb_msg_t order;
        longint header, verdict, take2, load_final, expected, seq_a;
        int w1, a, next, a_entry;
        bit walker_next;
        string name;
        walker_next = variant == 0;
        name = $sformatf("walker release edge, %0s behind A, final beat loaded in V %0s %0d, parity %0d",
                         walker_next ? "W2" : "C", offsets[i] < 0 ? "-" : "+",
                         offsets[i] < 0 ? -offsets[i] : offsets[i], parity);
        for (int k = 0; k < (walker_next ? 2 : 1); k++)
          void'(send_new(1, RulesEdgeLane, 0, 0, dir_token++, 100, 1, 10));
        drain();
        hold_session(RulesEdgeLane, 1);
        repeat (4) @(negedge clk);
        rules_log_clear();
        rules_log_on = 1;
        lane_log[RulesEdgeLane].delete();
        lane_log_on = 1;

        // W1 on the lane with beats 0 and 1 taken, W2 in the cancel queue
        walker_kill(2, 1, at);
        repeat (200) @(negedge clk);
        reg_write(RegMode + 16'(4 * 1), MODE_ENFORCE);
        repeat (10) @(negedge clk);
        w1 = rules_beats[RulesEdgeLane].size() - 1;
        if (w1 != 0 || !sess_tvalid[RulesEdgeLane] || sess_tdata[RulesEdgeLane][7:0] != MSG_CANCEL) begin
          error($sformatf("%s: no walker cancel waits alone on the lane", name));
          continue;
        end
        session_ready_next(RulesEdgeLane, 1);
        @(negedge clk);
        @(negedge clk);
        session_ready_next(RulesEdgeLane, 0);
        repeat (6) @(negedge clk);
        if (!walker_next) void'(send_new(2, RulesEdgeLane, 0, 0, dir_token++, 100, 5, 10));
        repeat (30) @(negedge clk);

        // A on both phases of V
        even_cycle();
        repeat (parity) @(negedge clk);
        order = make_order(MSG_NEW, RulesEdgeLane, 0, 0, dir_token++, 100, 5, 10, client_of(0));
        header = header_end[0];
        seq_a = send_msg(0, order);
        while (header_end[0] == header) @(negedge clk);
        #0.1;
        header = header_end[0];
        verdict = header + 12;
        load_final = verdict + offsets[i];
        take2 = load_final - 8;
        if (cycle >= take2 - 1) begin
          error($sformatf("%s: the test reached cycle %0d, past the release in %0d", name, cycle, take2));
          continue;
        end
        while (cycle < take2 - 1) @(negedge clk);
        session_ready_next(RulesEdgeLane, 1);
        drain();
        lane_log_on = 0;
        rules_log_on = 0;

        // W1, A and the next message in turn
        a_entry = -1;
        foreach (lane_log[RulesEdgeLane][e])
          if (!lane_log[RulesEdgeLane][e].walker && lane_log[RulesEdgeLane][e].seq == seq_a &&
              lane_log[RulesEdgeLane][e].port == 0)
            a_entry = e;
        if (lane_log[RulesEdgeLane].size() != 3 || a_entry != 1 ||
            !lane_log[RulesEdgeLane][0].walker ||
            lane_log[RulesEdgeLane][2].walker != walker_next ||
            (!walker_next && lane_log[RulesEdgeLane][2].port != 2)) begin
          error($sformatf("%s: lane order is not W1, A, %0s (%0d messages)", name,
                          walker_next ? "W2" : "C", lane_log[RulesEdgeLane].size()));
          continue;
        end
        if (lane_log[RulesEdgeLane][a_entry].verdict_cycle != verdict)
          error($sformatf("%s: model verdict of A in %0d, the test placed its final beat for %0d", name,
                          lane_log[RulesEdgeLane][a_entry].verdict_cycle, verdict));
        a = rules_message_end(RulesEdgeLane, w1) + 1;
        if (rules_beats[RulesEdgeLane][w1+2].taken != take2 ||
            rules_beats[RulesEdgeLane][w1+3].valid != take2 + 1)
          error($sformatf("%s: W1 beat 2 taken in %0d and beat 3 valid in %0d, the test expects %0d and %0d",
                          name, rules_beats[RulesEdgeLane][w1+2].taken,
                          rules_beats[RulesEdgeLane][w1+3].valid, take2, take2 + 1));
        if (rules_beats[RulesEdgeLane][a].valid != take2 + 2)
          error($sformatf("%s: A's beat 0 valid in %0d, expected Y + 2 = %0d after W1", name,
                          rules_beats[RulesEdgeLane][a].valid, take2 + 2));
        expected = rules_max(load_final, verdict) + 1;
        if (rules_beats[RulesEdgeLane][a+7].valid != expected || !rules_beats[RulesEdgeLane][a+7].last)
          error($sformatf("%s: A's final beat valid in %0d, expected %0d", name,
                          rules_beats[RulesEdgeLane][a+7].valid, expected));
        next = a + 8;
        if (verdict < load_final) expected = load_final + 2;
        else expected = verdict + (walker_next ? 3 : 2);
        if (rules_beats[RulesEdgeLane][next].valid != expected)
          error($sformatf("%s: %0s beat 0 valid in %0d, expected %0d (A's final beat valid in %0d)", name,
                          walker_next ? "W2" : "C", rules_beats[RulesEdgeLane][next].valid, expected,
                          rules_beats[RulesEdgeLane][a+7].valid));
        if (walker_next && verdict >= load_final && rules_beats[RulesEdgeLane][next].valid == expected)
          late_walker++;
        if (verdict >= load_final) held_runs++;
        if (walker_next) begin
          for (int k = 1; k < 4; k++)
            if (rules_beats[RulesEdgeLane][next+k].valid != rules_beats[RulesEdgeLane][next+k-1].taken + 1)
              error($sformatf("%s: W2 beat %0d valid in %0d, beat %0d taken in %0d", name, k,
                              rules_beats[RulesEdgeLane][next+k].valid, k - 1,
                              rules_beats[RulesEdgeLane][next+k-1].taken));
        end
        walker_finish();
        close_all();
        check_state(4);
      end
    end
  end
  $display("walker release edge: %0d runs with the final beat released by its own verdict, %0d walker cancels a cycle behind it",
           held_runs, late_walker);
  if (held_runs == 0 || late_walker == 0)
    error("walker release edge: no walker cancel was picked after a final beat released by its verdict");
  walker_unkill();
  check_state(4);
endtask

// LATE-ABORT REJECT PUSH AT THE CREDIT BOUNDARY
// Port 2 stops its reject stream and has two accepted orders cut on beat 4 waiting on held sessions
// 1 and 3 behind six rejects, so its reject FIFO holds six. Its message Y to session 7 is then in
// flight from G + 1 to V, which makes rej_level + inflight 7. Session 1 runs so that the first late
// abort is taken in V - 6, and its reject goes in at once in V - 5, since 7 + 1 <= 8. The count is
// then 8, and the second late abort is taken from V - 5 to V + 1. When Y is accepted, its reject
// waits while the count is 8, is never pushed in V, the port's verdict cycle, and goes in at
// max(A + 1, V + 1). When Y is rejected, its reject keeps the count at 8, so the second push waits
// until the first reject has left the FIFO once the stream runs again. The push cycle is read from
// the time field of each LATE_ABORT reject.
localparam int RulesPushPort = 2;

// Cycle in which the port's LATE_ABORT reject for this token was pushed, from its time field
function automatic longint rules_abort_push(int port, logic [31:0] token);
  for (int i = 0; i + 1 < rules_rej_log[port].size(); i += 2) begin
    logic [63:0] beat0;
    beat0 = rules_rej_log[port][i].data;
    if (beat0[21:16] == RSN_LATE_ABORT && beat0[63:32] == token)
      return longint'(rules_rej_log[port][i+1].data) - TimeBase - time_step;
  end
  return -1;
endfunction

task automatic abort_push_round(bit accept_y, int offset, inout int counts[3]);
  int sessions[2] = '{1, 3};
  int unsigned tokens[2];
  longint cut_seqs[2];
  longint taken[2];
  longint rejects[$];
  longint y_seq, header, verdict, resume, first_out, expected, seen;
  string name;
  name = $sformatf("abort push, Y %0s, second late abort taken in V %0s %0d",
                   accept_y ? "accepted" : "rejected", offset - 1 < 0 ? "-" : "+",
                   offset - 1 < 0 ? 1 - offset : offset - 1);
  rej_ready_pct[RulesPushPort] = 0;
  foreach (sessions[i]) hold_session(sessions[i], 1);
  repeat (4) @(negedge clk);
  rules_log_clear();
  rules_log_on = 1;
  lane_log[7].delete();
  lane_log_on = 1;
  foreach (sessions[i]) begin
    tokens[i] = dir_token++;
    cut_seqs[i] = send_msg(RulesPushPort, tail_cut(RulesPushPort, sessions[i], tokens[i], 4, 5));
  end
  repeat (6) rejects.push_back(send_cancel(RulesPushPort, 9, dir_token++));
  repeat (150) @(negedge clk);
  foreach (sessions[i])
    if (!sess_tvalid[sessions[i]]) error($sformatf("%s: session %0d shows no beat 0", name, sessions[i]));
  foreach (rejects[i])
    if (!dut_reason.exists(key_of(RulesPushPort, rejects[i])))
      error($sformatf("%s: reject %0d has no verdict yet", name, i));

  // Y, then the cuts: the session takes beats 0 to 3 in A - 4 to A - 1
  header = header_end[RulesPushPort];
  if (accept_y) y_seq = send_new(RulesPushPort, 7, 0, 0, dir_token++, 100, 5, 10);
  else y_seq = send_cancel(RulesPushPort, 7, dir_token++);
  while (header_end[RulesPushPort] == header) @(negedge clk);
  #0.1;
  header = header_end[RulesPushPort];
  verdict = header + 12;
  taken[0] = verdict - 6;
  taken[1] = verdict + offset - 1;
  while (cycle < verdict + 20) begin
    foreach (sessions[i]) if (cycle == taken[i] - 5) session_ready_next(sessions[i], 1);
    @(negedge clk);
    #0.2;
  end
  repeat (accept_y ? 40 : 80) @(negedge clk);
  resume = cycle;
  rej_ready_pct[RulesPushPort] = 100;
  drain();
  lane_log_on = 0;
  rules_log_on = 0;

  // the stimulus: Y's verdict and the two late aborts from the model
  expect_reason(RulesPushPort, y_seq, accept_y ? RSN_ACCEPT : RSN_UNKNOWN_TOKEN, accept_y);
  if (lane_log[7].size() != 1 || lane_log[7][0].verdict_cycle != verdict)
    error($sformatf("%s: Y's verdict in %0d, the test expects %0d", name,
                    lane_log[7].size() == 1 ? lane_log[7][0].verdict_cycle : -1, verdict));
  foreach (sessions[i]) begin
    expect_reason(RulesPushPort, cut_seqs[i], RSN_ACCEPT, 1);
    if (abort_cycle_of(RulesPushPort, cut_seqs[i]) != taken[i])
      error($sformatf("%s: late abort %0d taken in %0d in the model, the test expects %0d", name, i,
                      abort_cycle_of(RulesPushPort, cut_seqs[i]), taken[i]));
  end

  // the pushes
  seen = rules_abort_push(RulesPushPort, tokens[0]);
  if (seen != taken[0] + 1)
    error($sformatf("%s: first LATE_ABORT reject pushed in %0d, expected A + 1 = %0d with 7 counted", name,
                    seen, taken[0] + 1));
  first_out = -1;
  foreach (rules_rej_log[RulesPushPort][i])
    if (first_out < 0 && i % 2 == 1 && rules_rej_log[RulesPushPort][i].cycle >= resume)
      first_out = rules_rej_log[RulesPushPort][i].cycle;
  if (accept_y) expected = rules_max(taken[1] + 1, verdict + 1);
  else expected = first_out + 1;
  seen = rules_abort_push(RulesPushPort, tokens[1]);
  if (seen != expected)
    error($sformatf("%s: second LATE_ABORT reject pushed in %0d, expected %0d (A %0d, V %0d, stream running from %0d)",
                    name, seen, expected, taken[1], verdict, resume));
  if (!accept_y) counts[2]++;
  else if (taken[1] + 1 <= verdict) counts[0]++;
  else counts[1]++;
endtask

task automatic test_egress_abort_push();
  int counts[3];
  longint late_aborts;
  foreach (counts[i]) counts[i] = 0;
  directed_setup(4);
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  drain();
  late_aborts = lpw_model_reject_count(RSN_LATE_ABORT);
  for (int offset = -4; offset <= 2; offset++) begin
    abort_push_round(1, offset, counts);
    late_aborts += 2;
  end
  for (int offset = -2; offset <= 2; offset += 2) begin
    abort_push_round(0, offset, counts);
    late_aborts += 2;
  end
  $display("abort push: %0d second pushes held until V + 1, %0d pushed at A + 1 after V, %0d held for the stream",
           counts[0], counts[1], counts[2]);
  expect_late_aborts(late_aborts, "abort push");
  check_event(EVT_LATE_ABORT, "LATE_ABORT");
  check_event(EVT_RELEASE, "RELEASE");
  check_state(4);
  close_all();
  check_state(4);
endtask

task automatic run_egress_rules_test(string name, output bit found);
  found = 1;
  case (name)
    "egress_stall_late_beat": test_egress_stall_late_beat();
    "egress_walker_beats": test_egress_walker_beats();
    "egress_walker_release_edge": test_egress_walker_release_edge();
    "egress_abort_push": test_egress_abort_push();
    default: found = 0;
  endcase
endtask
