// EGRESS TESTS

// SPECIFIED SIZES
localparam int EgressQueueBeats = 8;  // VoqDepth, one queue per (port, session)
localparam int EgressBufferMsgs = 32;  // VoqMsgs, over all queues of a port
localparam int EgressAbortGate = 4;  // late-abort entries that still let beat 0 move
localparam int EgressLaneBeats = 8;  // one message, the most a lane holds before its final beat

// PORT MONITOR
// Samples each strategy port after the testbench cycle, so the model's late-abort queue read here
// is its level at the start of the next cycle.
bit egress_monitor_on = 0;
longint egress_beats[8];  // beats transferred
longint egress_starts[8];  // beat-0 transfers
logic [15:0] egress_stall_history[8];  // tvalid high and tready low, one bit a cycle
longint egress_all_full = 0;  // cycles in which every port was stalled in 12 of the last 16
bit egress_in_msg[8];
bit egress_beat0_held[8];  // beat 0 transferred, no later beat yet
bit egress_beat0_free[8];  // some cycle since then began with the late-abort queue at the gate
int egress_abort_prev[8];

function automatic void egress_monitor_clear();
  for (int p = 0; p < 8; p++) begin
    egress_in_msg[p] = 0;
    egress_beat0_held[p] = 0;
    egress_beat0_free[p] = 0;
    egress_abort_prev[p] = 0;
    egress_stall_history[p] = '0;
  end
endfunction

task automatic egress_monitor();
  bit fire, all_full;
  egress_monitor_clear();
  forever begin
    @(negedge clk);
    #0.2;
    if (!rst_ni || !lpw_model_started()) begin
      egress_monitor_clear();
      continue;
    end
    all_full = 1;
    for (int p = 0; p < 8; p++) begin
      fire = strat_tvalid[p] && strat_tready[p];

      // Beat 0 moves on only in a cycle that starts with at most four late-abort entries, and the
      // port's next transfer needs its input register free.
      if (egress_beat0_held[p] && egress_abort_prev[p] <= EgressAbortGate) egress_beat0_free[p] = 1;
      if (fire && egress_beat0_held[p]) begin
        if (!egress_beat0_free[p])
          error($sformatf("port %0d: beat taken while its beat 0 could not move (late-abort queue over %0d)",
                          p, EgressAbortGate));
        egress_beat0_held[p] = 0;
      end
      if (fire) begin
        egress_beats[p]++;
        if (!egress_in_msg[p]) begin
          egress_starts[p]++;
          egress_beat0_held[p] = 1;
          egress_beat0_free[p] = 0;
        end
        egress_in_msg[p] = !strat_tlast[p];
      end

      egress_stall_history[p] = {egress_stall_history[p][14:0], strat_tvalid[p] && !strat_tready[p]};
      if ($countones(egress_stall_history[p]) < 12) all_full = 0;
      egress_abort_prev[p] = lpw_model_abort_level(p);
    end
    if (all_full) egress_all_full++;
  end
endtask

task automatic egress_monitor_start();
  if (egress_monitor_on) return;
  egress_monitor_on = 1;
  fork
    egress_monitor();
  join_none
endtask

// RANDOM GENERATOR WITH FAULTS
// Header faults, a tail cut early or run past beat 7, on the generator's own messages.
bit egress_gen_on = 0;
bit egress_gen_started = 0;
int egress_fault_pct = 0;
bit egress_reject_stalls = 0;

function automatic void egress_fault(int port);
  lpw_tb_msg_t msg;
  int last;
  bit long_msg;
  last = strat[port].queue.size() - 1;
  msg = strat[port].queue[last];
  long_msg = msg.beats.size() == 8;
  case ($urandom_range(4))
    0: if (long_msg) msg.last_at = 4 + $urandom_range(2);
    1:
    if (long_msg) begin
      repeat (1 + $urandom_range(2)) begin
        msg.beats.push_back(64'hFEED_0000 + msg.beats.size());
        msg.gaps.push_back(0);
      end
      msg.last_at = msg.beats.size() - 1;
    end
    2: msg.last_at = $urandom_range(2);
    default: begin
      if (long_msg) begin
        msg.last_at = 3;
      end else begin
        msg.beats.push_back(64'hFEED_0004);
        msg.gaps.push_back(0);
        msg.last_at = 4;
      end
    end
  endcase
  strat[port].queue[last] = msg;
endfunction

task automatic egress_generator();
  int stall_left[8];
  foreach (stall_left[p]) stall_left[p] = 0;
  forever begin
    @(negedge clk);
    #0.1;
    if (!egress_gen_on) continue;
    for (int p = 0; p < 8; p++) begin
      if (strat[p].queue.size() == 0 && gen_count < gen_budget) begin
        gen_message(p);
        if ($urandom_range(99) < egress_fault_pct) egress_fault(p);
      end
      // reject streams stopped in runs
      if (egress_reject_stalls) begin
        if (stall_left[p] > 0) begin
          stall_left[p]--;
          if (stall_left[p] == 0) rej_ready_pct[p] = 60;
        end else if ($urandom_range(999) < 4) begin
          stall_left[p] = 50 + $urandom_range(250);
          rej_ready_pct[p] = 0;
        end
      end
    end
  end
endtask

task automatic egress_generator_start();
  if (egress_gen_started) return;
  egress_gen_started = 1;
  fork
    egress_generator();
  join_none
endtask

task automatic egress_random(longint messages, int chunk);
  longint done;
  egress_generator_start();
  done = 0;
  while (done < messages) begin
    gen_budget = gen_count + chunk;
    egress_gen_on = 1;
    while (gen_count < gen_budget) @(negedge clk);
    egress_gen_on = 0;
    egress_reject_stalls = 0;
    for (int p = 0; p < 8; p++) rej_ready_pct[p] = 100;
    fill_bg_pct = 0;
    drain();
    check_state(NumAccounts < 8 ? NumAccounts : 8);
    done += chunk;
  end
endtask

// HELPERS
function automatic int free_lane_count();
  int total;
  total = 0;
  foreach (first_beat_free_hist[k]) total += first_beat_free_hist[k];
  return total;
endfunction

// One message per port, each on an idle lane and alone at the arbiter, must show its first beat
// no later than 8 cycles after its first beat in.
task automatic first_beat_probe(string name);
  longint seq[8];
  int free_before;
  free_before = free_lane_count();
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  drain();

  // Once drained every late abort is taken and every drop entry discarded, so nothing holds a lane
  // or a queue.
  foreach (lane_prev_cut[lane]) lane_prev_cut[lane] = 0;
  for (int p = 0; p < 8; p++) for (int s = 0; s < 8; s++) queue_history_clear(p, s);
  for (int p = 0; p < 8; p++) begin
    seq[p] = send_new(p, (p + 3) % 8, p % 2, 0, dir_token++, 100, 5, 10);
    repeat (30) @(negedge clk);
  end
  drain();
  for (int p = 0; p < 8; p++) begin
    if (!egress_latency_seen.exists(key_of(p, seq[p])))
      error($sformatf("%s: port %0d probe never left", name, p));
    else if (egress_latency_seen[key_of(p, seq[p])] > 8)
      error($sformatf("%s: port %0d probe left %0d cycles after its first beat", name, p,
                      egress_latency_seen[key_of(p, seq[p])]));
    else if (final_beat_delay(p, seq[p]) != 16)
      error($sformatf("%s: port %0d probe's final beat taken %0d cycles after its first beat in, expected V + 1 = 16",
                      name, p, final_beat_delay(p, seq[p])));
  end
  if (free_lane_count() - free_before != 8)
    error($sformatf("%s: %0d of 8 probes were measured on a free lane", name,
                    free_lane_count() - free_before));
endtask

// Cycle of the final beat on a ready session, counted from the first beat in. A lone 8-beat order with
// its header back to back has V = F + 15, so its final beat is valid from F + 16.
function automatic longint final_beat_delay(int port, longint seq);
  longint key;
  key = key_of(port, seq);
  return egress_done_seen[key] - (egress_first_seen[key] - egress_latency_seen[key]);
endfunction

function automatic lpw_tb_msg_t tail_cut(int port, int session, int unsigned token, int last_at,
                                         int unsigned qty);
  lpw_tb_msg_t msg;
  msg = make_order(MSG_NEW, 8'(session), 0, 0, token, 100, qty, 10, client_of(port));
  if (last_at > 7) begin
    for (int b = 8; b <= last_at; b++) begin
      msg.beats.push_back(64'hFEED_0000 + b);
      msg.gaps.push_back(0);
    end
  end
  msg.last_at = last_at;
  return msg;
endfunction

task automatic expect_session_order(int port, longint seqs[$], string name);
  for (int i = 1; i < seqs.size(); i++) begin
    if (egress_done_seen.exists(key_of(port, seqs[i])) &&
        egress_done_seen.exists(key_of(port, seqs[i-1])) &&
        egress_done_seen[key_of(port, seqs[i])] <= egress_done_seen[key_of(port, seqs[i-1])])
      error($sformatf("%s: port %0d message %0d left before message %0d of the same session", name,
                      port, seqs[i], seqs[i-1]));
  end
endtask

task automatic expect_late_aborts(longint count, string name);
  if (lpw_model_reject_count(RSN_LATE_ABORT) != count)
    error($sformatf("%s: %0d LATE_ABORT rejects in the model, the test expects %0d", name,
                    lpw_model_reject_count(RSN_LATE_ABORT), count));
endtask

// EVERY PORT STOPPED UNDER RANDOM BACKPRESSURE
// Sessions are ready a third of the time and reject streams stop in runs, so queues fill and every
// port is stopped at once. One message in ten carries a header or tail fault.
task automatic test_egress_full_random();
  longint messages;
  setup_default(6);
  reg_write(RegStallLimit, 0);
  egress_monitor_start();
  pct_new = 60;
  pct_cancel = 20;
  pct_error = 8;
  gap_pct = 0;
  egress_fault_pct = 10;
  for (int s = 0; s < 8; s++) begin
    sess[s].ready_pct = 30;
    sess[s].delay_max = 30;
  end
  if (!$value$plusargs("messages=%d", messages)) messages = 6000;
  for (longint done = 0; done < messages; done += 1000) begin
    egress_reject_stalls = 1;
    fill_bg_pct = 20;
    egress_random(1000, 1000);
  end
  $display("full random: %0d cycles with every port stalled in 12 of the last 16", egress_all_full);
  if (egress_all_full == 0) error("full random: the ports were never stopped at once");
  if (lpw_model_reject_count(RSN_LATE_ABORT) == 0) error("full random: no tail was cut");
  if (lpw_model_reject_count(RSN_FRAMING) == 0) error("full random: no framing fault");
  first_beat_probe("full random");
  check_state(4);
endtask

// DROP ENTRIES BETWEEN QUEUED MESSAGES OF ONE SESSION
// Port 0 queues an accepted order on held session 2, sends an order to session 4, and then queues a
// message that is not forwarded, a rejected order and another accepted order on session 2. The first
// order fills the queue, so the port waits for session 2 from the second message on. Port 1 adds its
// own message to session 2. Each verdict must reach its own message.
task automatic test_egress_drop_between();
  lpw_tb_msg_t drop;
  longint seqs[$];
  longint order_seqs[$];
  longint side_seq[5];
  longint drop_seq[5];
  longint other_seq[5];
  int drop_reason[5] = '{RSN_FRAMING, RSN_BAD_TYPE, RSN_BAD_SESSION, RSN_FRAMING, RSN_FRAMING};
  directed_setup(4);
  for (int variant = 0; variant < 5; variant++) begin
    hold_session(2, 1);
    repeat (4) @(negedge clk);
    seqs.delete();
    seqs.push_back(send_new(0, 2, 0, 0, dir_token++, 100, 5, 10));
    side_seq[variant] = send_new(0, 4, 1, 0, dir_token++, 100, 5, 10);
    case (variant)
      0: begin
        drop = make_order(MSG_NEW, 2, 0, 0, dir_token++, 100, 5, 10, client_of(0));
        drop.last_at = 1;
      end
      1: drop = make_order(8'h09, 2, 0, 0, dir_token++, 100, 5, 10, client_of(0));
      2: drop = make_order(MSG_NEW, 8'd9, 0, 0, dir_token++, 100, 5, 10, client_of(0));
      3: begin
        drop = make_order(MSG_NEW, 2, 0, 0, dir_token++, 100, 5, 10, client_of(0));
        drop.last_at = 3;
      end
      default: begin
        drop = make_order(MSG_CANCEL, 2, 0, 0, dir_token++, 0, 0, 0, client_of(0));
        drop.beats.push_back(64'h1);
        drop.beats.push_back(64'h2);
        drop.gaps.push_back(0);
        drop.gaps.push_back(0);
        drop.last_at = 5;
      end
    endcase
    drop_seq[variant] = send_msg(0, drop);
    seqs.push_back(send_new(0, 2, 1, 0, dir_token++, 100, 0, 10));
    other_seq[variant] = send_new(1, 2, 0, 0, dir_token++, 100, 5, 10);
    seqs.push_back(send_new(0, 2, 0, 0, dir_token++, 100, 5, 10));
    repeat (200) @(negedge clk);
    if (!left_lane(0, side_seq[variant]))
      error($sformatf("drop between %0d: the order to session 4 waits behind session 2", variant));
    foreach (seqs[i])
      if (reached_lane(0, seqs[i])) error($sformatf("drop between %0d: session 2 started while held", variant));
    hold_session(2, 0);
    drain();
    expect_reason(0, seqs[0], RSN_ACCEPT, 1);
    expect_reason(0, drop_seq[variant], drop_reason[variant], 0);
    expect_reason(0, seqs[1], RSN_QTY_ZERO, 0);
    expect_reason(0, seqs[2], RSN_ACCEPT, 1);
    expect_reason(0, side_seq[variant], RSN_ACCEPT, 1);
    expect_reason(1, other_seq[variant], RSN_ACCEPT, 1);
    expect_session_order(0, seqs, $sformatf("drop between %0d", variant));
    foreach (seqs[i]) if (!left_lane(0, seqs[i])) error($sformatf("drop between %0d: message lost", variant));
  end
  check_state(4);

  // the same stream with the session ready a quarter of the time and no pauses
  sess[2].ready_pct = 25;
  order_seqs.delete();
  for (int i = 0; i < 24; i++) begin
    order_seqs.push_back(send_new(0, 2, i % 2, 0, dir_token++, 100, 5, 10));
    drop = make_order(MSG_NEW, 2, 0, 0, dir_token++, 100, 5, 10, client_of(0));
    drop.last_at = i % 3;
    void'(send_msg(0, drop));
    order_seqs.push_back(send_new(0, 2, 0, 0, dir_token++, 100, i % 4 == 0 ? 0 : 5, 10));
    if (i % 3 == 0) void'(send_new(0, 8'd12, 0, 0, dir_token++, 100, 5, 10));
  end
  drain();
  expect_session_order(0, order_seqs, "drop between, backpressure");
  sess[2].ready_pct = 100;
  check_state(4);
  close_all();
  check_state(4);
endtask

// CUTS AT A QUEUE HEAD WHILE THE PORT GOES ON
// Port 0 queues on held session 1 an accepted message whose tail ends on beat 5, sends to every
// other session, and then queues an order, two more accepted cuts (no tlast on beat 7, a replace
// ending at beat 6) and a rejected one ending at beat 4. The messages to the other sessions leave
// while session 1 is held, the later ones fill the queue for session 1 and stop the port, and once
// session 1 runs every cut leaves aborted in queue order.
task automatic test_egress_cut_at_head();
  longint seqs[$];
  longint others[$];
  longint rejected;
  int unsigned replaced;
  lpw_tb_msg_t msg;
  directed_setup(4);
  replaced = dir_token++;
  void'(send_new(0, 1, 0, 0, replaced, 100, 5, 10));
  drain();
  for (int round = 0; round < 2; round++) begin
    hold_session(1, 1);
    repeat (4) @(negedge clk);
    seqs.delete();
    others.delete();
    seqs.push_back(send_msg(0, tail_cut(0, 1, dir_token++, 5, 5)));
    for (int s = 2; s < 8; s++) others.push_back(send_new(0, s, s % 2, 0, dir_token++, 100, 5, 10));
    seqs.push_back(send_new(0, 1, 0, 0, dir_token++, 100, 5, 10));
    seqs.push_back(send_msg(0, tail_cut(0, 1, dir_token++, 9, 5)));
    rejected = send_msg(0, tail_cut(0, 1, dir_token++, 4, 0));
    seqs.push_back(rejected);
    msg = make_order(MSG_REPLACE, 1, 0, 0, replaced, 100, 7 + round, 10, client_of(0));
    msg.last_at = 6;
    seqs.push_back(send_msg(0, msg));
    seqs.push_back(send_new(0, 1, 1, 0, dir_token++, 100, 5, 10));
    repeat (200) @(negedge clk);
    foreach (others[i]) begin
      if (!left_lane(0, others[i]))
        error($sformatf("cut at head: port 0 message %0d to session %0d waits behind session 1",
                        others[i], i + 2));
      else if (egress_latency_seen[key_of(0, others[i])] > 8)
        error($sformatf("cut at head: message %0d to session %0d left %0d cycles after its first beat",
                        others[i], i + 2, egress_latency_seen[key_of(0, others[i])]));
    end
    foreach (seqs[i]) if (reached_lane(0, seqs[i])) error("cut at head: session 1 started while held");
    hold_session(1, 0);
    if (round == 1) sess[1].ready_pct = 30;
    drain();
    sess[1].ready_pct = 100;
    foreach (seqs[i]) begin
      if (!left_lane(0, seqs[i])) error($sformatf("cut at head: message %0d never left", seqs[i]));
      else if (seqs[i] == rejected) expect_reason(0, seqs[i], RSN_QTY_ZERO, 0);
      else expect_reason(0, seqs[i], RSN_ACCEPT, 1);
    end
    expect_session_order(0, seqs, "cut at head");
    expect_late_aborts(3 * (round + 1), "cut at head");
    check_state(4);
  end
  close_all();
  check_state(4);
endtask

// STALL TIMEOUT ON ONE LANE WHILE THE PORT'S OTHER LANES GO ON
// Port 0 queues one order on each of the held sessions 2 to 5, then stalls the tail of an order
// on session 1 after beat 5. Sessions 2 to 5 run once the tail stalls and must drain before the
// cut, which comes STALL_LIMIT cycles after the last beat taken. Port 1 waits behind the cut on
// lane 1. A tail with gaps a little shorter than the limit must not be cut.
task automatic test_egress_stall_lane();
  localparam int Limit = 40;
  lpw_tb_msg_t msg;
  longint queued[4];
  longint stalled_seq, behind, beside, gapped;
  longint stall_cycle, cut_cycle;
  directed_setup(4);
  reg_write(RegStallLimit, Limit);
  for (int round = 0; round < 2; round++) begin
    for (int s = 2; s < 6; s++) hold_session(s, 1);
    repeat (4) @(negedge clk);
    for (int s = 2; s < 6; s++) queued[s-2] = send_new(0, s, 0, 0, dir_token++, 100, 5, 10);
    msg = make_order(MSG_NEW, 1, 0, 0, dir_token++, 100, round == 0 ? 5 : 0, 10, client_of(0));
    msg.stall = 1;
    msg.stall_at = 4 + round;
    stalled_seq = send_msg(0, msg);
    while (!strat[0].stalled()) @(negedge clk);
    stall_cycle = cycle;
    lpw_model_mark_stalled(0);
    behind = send_new(1, 1, 1, 0, dir_token++, 100, 5, 10);
    beside = send_new(1, 6, 1, 0, dir_token++, 100, 5, 10);
    for (int s = 2; s < 6; s++) hold_session(s, 0);
    while (cycle < stall_cycle + Limit - 6) @(negedge clk);
    foreach (queued[i])
      if (!left_lane(0, queued[i]))
        error($sformatf("stall lane: port 0 message to session %0d waits behind the stalled lane", i + 2));
    if (!left_lane(1, beside)) error("stall lane: port 1 message to session 6 waits");
    if (reached_lane(0, stalled_seq) && left_lane(0, stalled_seq))
      error($sformatf("stall lane: tail cut %0d cycles after its last beat, limit %0d",
                      egress_done_seen[key_of(0, stalled_seq)] - stall_cycle, Limit));
    while (!left_lane(0, stalled_seq) && cycle < stall_cycle + 10 * Limit) @(negedge clk);
    if (!left_lane(0, stalled_seq)) begin
      error("stall lane: the stalled tail was never cut");
    end else begin
      cut_cycle = egress_done_seen[key_of(0, stalled_seq)];
      if (cut_cycle < stall_cycle + Limit || cut_cycle > stall_cycle + Limit + 6)
        error($sformatf("stall lane: cut beat taken %0d cycles after the last beat in, limit %0d",
                        cut_cycle - stall_cycle, Limit));
    end
    strat[0].release_stall = 1;
    drain();
    if (left_lane(1, behind) && left_lane(0, stalled_seq) &&
        egress_first_seen[key_of(1, behind)] <= egress_done_seen[key_of(0, stalled_seq)])
      error("stall lane: port 1 started on lane 1 before the cut");
    expect_reason(0, stalled_seq, round == 0 ? RSN_ACCEPT : RSN_QTY_ZERO, round == 0);
    expect_reason(1, behind, RSN_ACCEPT, 1);
  end
  expect_late_aborts(1, "stall lane");

  // gaps in the tail shorter than the limit
  msg = make_order(MSG_NEW, 1, 0, 0, dir_token++, 100, 5, 10, client_of(2));
  for (int b = 4; b < 8; b++) msg.gaps[b] = Limit - 10;
  gapped = send_msg(2, msg);
  drain();
  expect_reason(2, gapped, RSN_ACCEPT, 1);
  expect_late_aborts(1, "stall lane, gapped tail");
  reg_write(RegStallLimit, 256);
  check_state(4);
  close_all();
  check_state(4);
endtask

// KILL INTO BUSY LANES
// Every session holds live orders. Sessions 0 to 3 accept a fifth of the time, so lanes are mid
// message, and sessions 4 to 7 are held, so their queues are full and every port is stopped, when
// the global kill lands. Then a session kill of a held lane with a full queue.
task automatic test_egress_kill_busy();
  longint at;
  int accepted, killed;
  directed_setup(4);
  for (int i = 0; i < 64; i++) void'(send_new(i % 8, (i / 8) % 8, 0, 0, 32'h6500_0000 + i, 100, 1, 10));
  drain();
  for (int s = 0; s < 4; s++) sess[s].ready_pct = 20;
  for (int s = 4; s < 8; s++) hold_session(s, 1);
  for (int i = 0; i < 16; i++)
    for (int p = 0; p < 8; p++)
      void'(send_new(p, (i % 2) ? 4 + (i / 2) % 4 : (i / 2) % 4, 0, 0, 32'h6600_0000 + 16 * p + i, 100, 1, 10));
  repeat (150) @(negedge clk);
  walker_kill(0, 0, at);
  repeat (200) @(negedge clk);
  for (int s = 4; s < 8; s++) sess[s].ready_pct = 30;
  repeat (300) @(negedge clk);
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  walker_wait(20000);
  drain(40000);
  walker_finish();
  accepted = 0;
  killed = count_reason(RSN_KILL_GLOBAL);
  foreach (dut_accept[k]) accepted += dut_accept[k];
  $display("kill busy: %0d accepted, %0d rejected by the kill", accepted, killed);
  if (accepted <= 64 || killed == 0) error("kill busy: the kill did not fall inside the burst");
  walker_unkill();
  close_all();
  check_state(4);

  // session kill of a held lane with a full queue
  for (int i = 0; i < 32; i++) void'(send_new(i % 8, 5, 0, 0, 32'h6700_0000 + i, 100, 1, 10));
  drain();
  hold_session(5, 1);
  for (int i = 0; i < 12; i++)
    for (int p = 0; p < 8; p++)
      void'(send_new(p, i % 3 == 2 ? 6 : 5, 1, 0, 32'h6800_0000 + 16 * p + i, 100, 1, 10));
  repeat (200) @(negedge clk);
  walker_kill(1, 5, at);
  repeat (300) @(negedge clk);
  hold_session(5, 0);
  walker_wait(20000);
  drain(40000);
  walker_finish();
  if (count_reason(RSN_KILL_SESSION) == 0) error("kill busy: no order rejected by the session kill");
  walker_unkill();
  close_all();
  check_state(4);
endtask

// RESET WITH EVERY QUEUE FULL
// Every session is held while each port sends 20 orders over the eight sessions, so the third order
// for its first session finds that queue full and the port stops. Then the block is reset with every
// port offering an access from the first cycle. Nothing from before the reset may leave.
task automatic test_egress_reset_full();
  setup_default(4);
  egress_monitor_start();
  for (int s = 0; s < 8; s++) hold_session(s, 1);
  for (int p = 0; p < 8; p++) egress_beats[p] = 0;
  for (int p = 0; p < 8; p++)
    for (int i = 0; i < 20; i++) void'(send_new(p, (p + i) % 8, 0, 0, dir_token++, 100, 5, 10));
  repeat (400) @(negedge clk);
  for (int p = 0; p < 8; p++) begin
    if (!(strat_tvalid[p] && !strat_tready[p]))
      error($sformatf("reset full: port %0d still takes beats with every session held", p));
    if (egress_beats[p] < 8 * EgressQueueBeats + 1)
      error($sformatf("reset full: port %0d stopped after %0d beats, its eight queues hold %0d", p,
                      egress_beats[p], 8 * EgressQueueBeats));
  end
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  @(posedge clk);
  #0.3;
  apply_reset_keep_offer();
  while (!lpw_model_started()) @(negedge clk);
  if (!first_access_done) error("reset full: first access after reset not checked");
  egress_first_seen.delete();
  egress_done_seen.delete();
  egress_latency_seen.delete();
  repeat (40) @(negedge clk);
  setup_default(4);
  first_beat_probe("reset full");
  gen_budget = gen_count + 400;
  set_traffic(1);
  while (gen_count < gen_budget) @(negedge clk);
  set_traffic(0);
  drain();
  check_state(4);
endtask

// FIRST BEAT AFTER FULL BUFFERS
task automatic test_egress_first_beat_after_full();
  directed_setup(4);
  for (int s = 0; s < 8; s++) hold_session(s, 1);
  for (int p = 0; p < 8; p++)
    for (int i = 0; i < 10; i++) void'(send_new(p, (p + 2 * i) % 8, i % 2, 0, dir_token++, 100, 5, 10));
  repeat (250) @(negedge clk);
  if (strat_tready == 8'hFF) error("first beat after full: no port is stalled with every session held");
  for (int s = 0; s < 8; s++) begin
    hold_session(s, 0);
    sess[s].ready_pct = 40;
  end
  repeat (200) @(negedge clk);
  first_beat_probe("first beat after full");
  check_state(4);
  close_all();
  check_state(4);
endtask

// FIRST BEAT BEHIND A DROP ENTRY
// Each port sends a drop entry and right behind it an order to the same session, on idle lanes. The
// drop entries end on beat 0 to 3 or carry a bad type, so with both headers back to back the order is
// granted four cycles after the drop and its beat 0 is due in G + 3 behind one to three beats and in
// G + 4 behind four. The first-beat check holds each order to its cycle.
task automatic test_egress_first_beat_drop();
  lpw_tb_msg_t drop;
  longint order_seq[8];
  int free_before, held_before;
  directed_setup(4);
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  drain();
  foreach (lane_prev_cut[lane]) lane_prev_cut[lane] = 0;
  free_before = free_lane_count();
  held_before = first_beat_behind_drop;
  for (int p = 0; p < 8; p++) begin
    if (p < 4) begin
      drop = make_order(MSG_NEW, 8'((p + 5) % 8), 0, 0, dir_token++, 100, 5, 10, client_of(p));
      drop.last_at = p;
    end else begin
      drop = make_order(8'h09, 8'((p + 5) % 8), 0, 0, dir_token++, 100, 5, 10, client_of(p));
      drop.last_at = 3;
    end
    void'(send_msg(p, drop));
    order_seq[p] = send_new(p, (p + 5) % 8, p % 2, 0, dir_token++, 100, 5, 10);
    repeat (40) @(negedge clk);
  end
  drain();
  for (int p = 0; p < 8; p++) begin
    expect_reason(p, order_seq[p], RSN_ACCEPT, 1);
    if (!left_lane(p, order_seq[p])) error($sformatf("first beat drop: port %0d order never left", p));
  end
  if (free_lane_count() - free_before != 8)
    error($sformatf("first beat drop: %0d of 8 orders were checked behind their drop entry",
                    free_lane_count() - free_before));
  if (first_beat_behind_drop - held_before != 5)
    error($sformatf("first beat drop: %0d orders held past G + 3, expected 5 behind four-beat drops",
                    first_beat_behind_drop - held_before));
  check_state(4);
  close_all();
  check_state(4);
endtask

// FIRST BEAT BEHIND A CUT
// Port 0 sends an order whose tail ends on beat 4, accepted in even rounds and rejected in odd ones,
// and port 1 sends an order to the same session 2 to 12 cycles later. The second order finds the lane
// still held by the cut, so its beat 0 is due in A + 2 after the late abort or in max(C, V) + 3
// after the reject. The first-beat check holds it to that cycle.
task automatic test_egress_first_beat_cut();
  longint cut_seq, order_seq;
  int held_before[2];
  int held[2];
  directed_setup(4);
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  drain();
  held = '{0, 0};
  for (int round = 0; round < 22; round++) begin
    held_before[round % 2] = first_beat_behind_cut;
    cut_seq = send_msg(0, tail_cut(0, 3, dir_token++, 4, round % 2 == 0 ? 5 : 0));
    repeat (2 + round / 2) @(negedge clk);
    order_seq = send_new(1, 3, round % 2, 0, dir_token++, 100, 5, 10);
    drain();
    expect_reason(0, cut_seq, round % 2 == 0 ? RSN_ACCEPT : RSN_QTY_ZERO, round % 2 == 0);
    expect_reason(1, order_seq, RSN_ACCEPT, 1);
    held[round % 2] += first_beat_behind_cut - held_before[round % 2];
  end
  expect_late_aborts(11, "first beat cut");
  if (held[0] == 0) error("first beat cut: no order was held behind a late abort");
  if (held[1] == 0) error("first beat cut: no order was held behind a rejected cut");
  $display("first beat cut: %0d orders held behind a late abort, %0d behind a rejected cut", held[0],
           held[1]);
  check_state(4);
  close_all();
  check_state(4);
endtask

// LATE-ABORT QUEUE ABOVE ITS GATE
// Port 2 fills its reject FIFO with six rejects while its reject stream is stopped, then seven of its
// accepted orders are cut on sessions 1 to 7. Their late aborts leave five entries in the port's
// late-abort queue, so the port's next message must not get past beat 0, while ports 0 and 1
// go on over the same sessions.
task automatic test_egress_abort_gate();
  int cut_sessions[7] = '{1, 2, 3, 4, 5, 6, 7};
  longint cut[7];
  longint rejected[6];
  longint others[$];
  longint next_seq, released_at;
  directed_setup(4);
  egress_monitor_start();
  for (int s = 1; s < 8; s++) hold_session(s, 1);
  rej_ready_pct[2] = 0;
  repeat (4) @(negedge clk);
  foreach (cut_sessions[i]) cut[i] = send_msg(2, tail_cut(2, cut_sessions[i], dir_token++, 4, 5));
  foreach (rejected[i]) rejected[i] = send_new(2, 0, 0, 0, dir_token++, 100, 0, 10);
  repeat (300) @(negedge clk);
  foreach (rejected[i])
    if (!dut_reason.exists(key_of(2, rejected[i]))) error("abort gate: port 2 was not granted");

  for (int s = 1; s < 8; s++) hold_session(s, 0);
  released_at = cycle;
  repeat (60) @(negedge clk);
  next_seq = send_cancel(2, 0, 32'hFFFF_FE00);
  for (int p = 0; p < 2; p++)
    for (int s = 1; s < 8; s++) others.push_back(send_new(p, s, p, 0, dir_token++, 100, 5, 10));
  while (cycle - released_at < 400) @(negedge clk);
  foreach (cut[i]) if (!left_lane(2, cut[i])) error($sformatf("abort gate: cut message %0d never left", cut[i]));
  foreach (others[i])
    if (!left_lane(i / 7, others[i]))
      error($sformatf("abort gate: port %0d message %0d waits for port 2's rejects", i / 7, others[i]));
  $display("abort gate: late-abort queue of port 2 holds %0d", lpw_model_abort_level(2));
  if (lpw_model_abort_level(2) <= EgressAbortGate)
    error($sformatf("abort gate: only %0d entries in the late-abort queue", lpw_model_abort_level(2)));
  if (dut_reason.exists(key_of(2, next_seq)))
    error("abort gate: port 2's next message was granted over a full late-abort queue");

  rej_ready_pct[2] = 100;
  drain();
  foreach (cut[i]) expect_reason(2, cut[i], RSN_ACCEPT, 1);
  foreach (rejected[i]) expect_reason(2, rejected[i], RSN_QTY_ZERO, 0);
  expect_reason(2, next_seq, RSN_UNKNOWN_TOKEN, 0);
  expect_late_aborts(7, "abort gate");
  check_state(4);
  close_all();
  check_state(4);
endtask

// ONE QUEUE FULL
// Port 0 queues an order on held session 4 and then orders for held session 3 until that queue is
// full. It must take the order, the queue's beats and one beat in its input register, plus at most
// what lane 3 holds, while the other ports go on. Once session 4 runs, port 0's queue for it drains
// and the port stays stopped, since its waiting beat is for the full queue. Then 1-beat framing
// faults behind a cancel on each held session reach the message count, so exactly the buffer's
// messages and one more beat 0 are taken. A cancel leaves room for the faults in its queue where an
// order would fill it.
task automatic test_egress_buffer_limits();
  longint to4;
  longint held[8];
  longint others[$];
  longint first, taken, start_beats, start_msgs;
  lpw_tb_msg_t msg;
  directed_setup(4);
  egress_monitor_start();
  hold_session(3, 1);
  hold_session(4, 1);
  repeat (4) @(negedge clk);
  start_beats = egress_beats[0];
  to4 = send_new(0, 4, 0, 0, dir_token++, 100, 5, 10);
  for (int i = 0; i < 14; i++) void'(send_new(0, 3, i % 2, 0, dir_token++, 100, 5, 10));
  for (int p = 1; p < 8; p++)
    for (int s = 0; s < 8; s++)
      if (s != 3 && s != 4) others.push_back(send_new(p, s, 0, 0, dir_token++, 100, 5, 10));
  repeat (400) @(negedge clk);
  taken = egress_beats[0] - start_beats;
  $display("buffer limits: port 0 took %0d beats with sessions 3 and 4 held", taken);
  if (!(strat_tvalid[0] && !strat_tready[0])) error("buffer limits: port 0 is not stalled");
  if (taken < 8 + EgressQueueBeats + 1 || taken > 8 + EgressQueueBeats + 1 + EgressLaneBeats)
    error($sformatf("buffer limits: port 0 took %0d beats, expected %0d to %0d", taken,
                    8 + EgressQueueBeats + 1, 8 + EgressQueueBeats + 1 + EgressLaneBeats));
  foreach (others[i])
    if (!left_lane(1 + i / 6, others[i]))
      error($sformatf("buffer limits: port %0d message %0d waits while port 0 is full", 1 + i / 6,
                      others[i]));

  first = egress_beats[0];
  hold_session(4, 0);
  repeat (150) @(negedge clk);
  if (!left_lane(0, to4)) error("buffer limits: port 0's queue for session 4 waits");
  if (egress_beats[0] != first)
    error($sformatf("buffer limits: port 0 took %0d beats while its beat for the full queue waits",
                    egress_beats[0] - first));
  hold_session(3, 0);
  drain();
  check_state(4);

  // message count
  for (int s = 0; s < 8; s++) hold_session(s, 1);
  repeat (4) @(negedge clk);
  start_msgs = egress_starts[0];
  foreach (held[i]) held[i] = send_cancel(0, i, dir_token++);
  for (int i = 0; i < EgressBufferMsgs + 8; i++) begin
    msg = make_order(MSG_NEW, 8'(i % 8), 0, 0, dir_token++, 100, 5, 10, client_of(0));
    msg.last_at = 0;
    void'(send_msg(0, msg));
  end
  repeat (500) @(negedge clk);
  taken = egress_starts[0] - start_msgs;
  $display("buffer limits: port 0 started %0d messages with every session held", taken);
  if (taken != EgressBufferMsgs + 1)
    error($sformatf("buffer limits: port 0 took beat 0 of %0d messages, expected %0d", taken,
                    EgressBufferMsgs + 1));
  for (int s = 0; s < 8; s++) hold_session(s, 0);
  drain();
  foreach (held[i]) expect_reason(0, held[i], RSN_UNKNOWN_TOKEN, 0);
  if (count_reason(RSN_FRAMING) != EgressBufferMsgs + 8)
    error($sformatf("buffer limits: %0d FRAMING verdicts, expected %0d", count_reason(RSN_FRAMING),
                    EgressBufferMsgs + 8));
  check_state(4);
  close_all();
  check_state(4);
endtask

// KILLS IN RANDOM TRAFFIC WITH FULL BUFFERS
// An account kill and then a session kill land in random traffic with faults, sessions ready about a
// third of the time and reject streams stopped in runs. Killed orders are left to the walker.
task automatic test_egress_kill_random();
  longint at, start;
  setup_default(6);
  reg_write(RegStallLimit, 0);
  egress_monitor_start();
  egress_generator_start();
  avoid_killed = 1;
  pct_new = 70;
  pct_cancel = 10;
  pct_error = 4;
  egress_fault_pct = 10;
  fill_bg_pct = 0;
  for (int s = 0; s < 8; s++) begin
    sess[s].ready_pct = 35;
    sess[s].delay_max = 30;
    sess[s].fill_pct = 30;
    sess[s].walker_answer = 1;
  end
  start = gen_count;
  gen_budget = start + 2400;
  egress_reject_stalls = 1;
  egress_gen_on = 1;
  while (gen_count < start + 800) @(negedge clk);
  walker_kill(2, 1, at);
  while (gen_count < start + 1600) @(negedge clk);
  walker_kill(1, 3, at);
  while (gen_count < gen_budget) @(negedge clk);
  egress_gen_on = 0;
  egress_reject_stalls = 0;
  for (int p = 0; p < 8; p++) rej_ready_pct[p] = 100;
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  walker_traffic_end();
  if (count_reason(RSN_KILL_ACCOUNT) == 0 || count_reason(RSN_KILL_SESSION) == 0)
    error("kill random: a kill rejected nothing");
  if (walker_total == 0) error("kill random: no walker cancel");
endtask

// LANE ROUND ROBIN
// Lane 6 carries nothing before this test, so its pointer is 0. Port 0 takes it with A and queues B
// behind, then ports 1 to 7 queue one order each while session 6 is held. Once it runs, the lane must
// pick ports 1 to 7 and then port 0, one message right behind the other. A second round starts from
// port 5, whose pick leaves the pointer at 6.
task automatic test_egress_lane_round_robin();
  int first_port[2] = '{0, 5};
  int order_port[$];
  longint order_seq[$];
  longint head, tail;
  directed_setup(4);
  for (int round = 0; round < 2; round++) begin
    int first;
    first = first_port[round];
    order_port.delete();
    order_seq.delete();
    hold_session(6, 1);
    repeat (4) @(negedge clk);
    head = send_new(first, 6, 0, 0, dir_token++, 100, 5, 10);
    tail = send_new(first, 6, 1, 0, dir_token++, 100, 5, 10);
    repeat (40) @(negedge clk);
    order_port.push_back(first);
    order_seq.push_back(head);
    for (int i = 1; i < 8; i++) begin
      int p;
      p = (first + i) % 8;
      order_port.push_back(p);
      order_seq.push_back(send_new(p, 6, 0, 0, dir_token++, 100, 5, 10));
    end
    order_port.push_back(first);
    order_seq.push_back(tail);
    repeat (150) @(negedge clk);
    hold_session(6, 0);
    drain();
    for (int i = 0; i < order_seq.size(); i++) begin
      longint key;
      key = key_of(order_port[i], order_seq[i]);
      if (!egress_done_seen.exists(key)) begin
        error($sformatf("round robin %0d: port %0d message %0d never left", round, order_port[i],
                        order_seq[i]));
        continue;
      end
      if (i == 0) continue;
      if (egress_first_seen[key] <= egress_done_seen[key_of(order_port[i-1], order_seq[i-1])])
        error($sformatf("round robin %0d: port %0d left before port %0d, expected pick %0d to be port %0d",
                        round, order_port[i], order_port[i-1], i - 1, order_port[i-1]));
      else if (egress_first_seen[key] != egress_done_seen[key_of(order_port[i-1], order_seq[i-1])] + 1)
        error($sformatf("round robin %0d: port %0d first beat %0d cycles after the final beat before it, expected 1",
                        round, order_port[i],
                        egress_first_seen[key] - egress_done_seen[key_of(order_port[i-1], order_seq[i-1])]));
    end
    check_state(4);
  end
  close_all();
  check_state(4);
endtask

// LANE HISTORY CHECKS
// Each message that follows a cut on its lane starts once the cut frees the lane: from A + 1 after a
// late abort taken in A, and from max(C, V) + 2 after a rejected cut whose beat was loaded in C.
// The lane is idle then, so beat 0 is valid one cycle later, or in G + 3 if it was granted after.
function automatic void check_after_cuts(int lane, string name, inout int held_reject_early,
                                         inout int held_reject_late, inout int held_accept);
  for (int i = 1; i < lane_log[lane].size(); i++) begin
    lane_entry_t prev, next;
    longint free_at, cut_beat, expected, abort_cycle;
    bit accepted;
    prev = lane_log[lane][i-1];
    next = lane_log[lane][i];
    if (!prev.cut || prev.walker || next.walker) continue;
    // A cut can reach the lane before its verdict, so the model's outcome decides which rule holds.
    cut_beat = prev.last_valid - 1;
    abort_cycle = abort_cycle_of(prev.port, prev.seq);
    accepted = abort_cycle != CutRejected;
    if (abort_cycle == CutRejected) begin
      free_at = (cut_beat > prev.verdict_cycle ? cut_beat : prev.verdict_cycle) + 2;
    end else if (abort_cycle < 0) begin
      error($sformatf("%s: port %0d message %0d was cut with no outcome in the model", name, prev.port,
                      prev.seq));
      continue;
    end else begin
      free_at = abort_cycle + 1;
    end
    expected = next.grant_cycle + 3;
    if (free_at + 1 > expected) begin
      expected = free_at + 1;
      if (accepted) held_accept++;
      else if (cut_beat > prev.verdict_cycle) held_reject_late++;
      else held_reject_early++;
    end
    if (next.first_valid != expected)
      error($sformatf(
            "%s: session %0d, port %0d message %0d behind the %s cut of port %0d message %0d (C %0d, V %0d, lane free from %0d): beat 0 valid in %0d, expected %0d",
            name, lane, next.port, next.seq, accepted ? "accepted" : "rejected", prev.port,
            prev.seq, cut_beat, prev.verdict_cycle, free_at, next.first_valid, expected));
  end
endfunction

// RESET WITH A MESSAGE PART-WAY OUT
// Reset lands while a session port is mid message: lane 3 waits for a tail stalled after beat 5,
// session 5 stops taking beats after beat 2, or lane 2 holds its final beat for the verdict while a
// reject and an audit record wait on stopped streams. Port 7 is mid header each time. Every valid
// and ready must fall with rst_ni, no session port may show a beat before G + 3 of the first grant
// after cycle 0, nothing of the cut messages may show again, and the first orders leave on time.
task automatic test_egress_reset_mid_message();
  lpw_tb_msg_t msg;
  bit part_way;
  int waited;
  directed_setup(4);
  for (int round = 0; round < 3; round++) begin
    reg_write(RegStallLimit, 0);
    for (int s = 0; s < 8; s++) hold_session(s, 0);
    msg = make_order(MSG_NEW, 1, 0, 0, dir_token++, 100, 5, 10, client_of(7));
    msg.stall = 1;
    msg.stall_at = round;
    void'(send_msg(7, msg));

    case (round)
      0: begin
        msg = make_order(MSG_NEW, 3, 0, 0, dir_token++, 100, 5, 10, client_of(0));
        msg.stall = 1;
        msg.stall_at = 5;
        void'(send_msg(0, msg));
        waited = 0;
        while (!(sess[3].rx_open && sess[3].rx_beats.size() == 6) && waited < 400) begin
          @(negedge clk);
          waited++;
        end
        repeat (20) @(negedge clk);
        part_way = sess[3].rx_open && sess[3].rx_beats.size() == 6 && !sess_tvalid[3];
      end
      1: begin
        void'(send_new(1, 5, 0, 0, dir_token++, 100, 5, 10));
        waited = 0;
        while (!(sess[5].rx_open && sess[5].rx_beats.size() >= 3) && waited < 400) begin
          @(negedge clk);
          waited++;
        end
        hold_session(5, 1);
        repeat (6) @(negedge clk);
        part_way = sess[5].rx_open && sess[5].rx_beats.size() < 8 && sess_tvalid[5] && !sess_tready[5];
      end
      default: begin
        aud_ready_pct = 0;
        rej_ready_pct[4] = 0;
        void'(send_new(4, 6, 0, 0, dir_token++, 100, 0, 10));
        waited = 0;
        while (!rej_tvalid[4] && waited < 400) begin
          @(negedge clk);
          waited++;
        end
        void'(send_new(2, 2, 0, 0, dir_token++, 100, 5, 10));
        waited = 0;
        while (!(sess[2].rx_open && sess[2].rx_beats.size() == 7) && waited < 400) begin
          @(negedge clk);
          waited++;
        end
        part_way = sess[2].rx_open && sess[2].rx_beats.size() == 7 && rej_tvalid[4] && aud_tvalid;
      end
    endcase
    if (!part_way)
      error($sformatf("reset mid message %0d: the session port was not mid message when the reset came",
                      round));
    if (!strat[7].stalled()) error($sformatf("reset mid message %0d: port 7 is not mid header", round));

    // assert between clock edges and look before the next edge
    @(posedge clk);
    #0.3;
    rst_ni = 1'b0;
    #0.2;
    if (sess_tvalid != 0 || rej_tvalid != 0 || aud_tvalid || strat_tready != 0 || rpt_tready != 0 ||
        ref_tready || axil_awready || axil_wready || axil_arready || axil_bvalid || axil_rvalid)
      error($sformatf(
            "reset mid message %0d: outputs still high after rst_ni fell (session valid %b, reject valid %b, audit valid %0d, strategy ready %b, report ready %b)",
            round, sess_tvalid, rej_tvalid, aud_tvalid, strat_tready, rpt_tready));
    aud_ready_pct = 100;
    for (int p = 0; p < 8; p++) rej_ready_pct[p] = 100;
    for (int s = 0; s < 8; s++) hold_session(s, 0);
    apply_reset_keep_offer();
    for (int s = 0; s < 8; s++) hold_session(s, 0);
    while (!lpw_model_started()) @(negedge clk);
    if (!first_access_done) error($sformatf("reset mid message %0d: first access not checked", round));

    // Beat 0 of cycle 0 completes its header in cycle 3, so the first grant is in cycle 4 and no
    // session port may show a beat before cycle 7.
    while (cycle < start_cycle + 7) begin
      if (sess_tvalid != 0)
        error($sformatf("reset mid message %0d: session valid %b in cycle %0d after reset", round,
                        sess_tvalid, cycle - start_cycle));
      @(negedge clk);
    end
    egress_first_seen.delete();
    egress_done_seen.delete();
    egress_latency_seen.delete();
    repeat (20) @(negedge clk);
    directed_setup(4);
    first_beat_probe($sformatf("reset mid message %0d", round));
    close_all();
    check_state(4);
  end
endtask

// LANE FREE AFTER A CUT
// Port 0 sends an order to session 4 whose tail ends on beat 4, accepted or rejected, with a gap of
// 0 to 24 cycles before that beat, so the cut comes before or after the verdict. A second order to
// session 4 follows 0 to 10 cycles later from port 1 or from port 0 itself, so it waits for the lane
// or finds it free. Its beat 0 is held to the exact cycle the cut frees the lane.
task automatic test_egress_cut_free();
  int tail_gaps[4] = '{0, 8, 16, 24};
  int held_reject_early, held_reject_late, held_accept;
  longint cut_seq, next_seq;
  lpw_tb_msg_t msg;
  directed_setup(4);
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  drain();
  lane_log_on = 1;
  held_reject_early = 0;
  held_reject_late = 0;
  held_accept = 0;
  foreach (tail_gaps[g]) begin
    for (int delay = 0; delay <= 10; delay += 2) begin
      for (int variant = 0; variant < 4; variant++) begin
        bit accept;
        int next_port;
        accept = variant % 2 == 1;
        next_port = variant < 2 ? 1 : 0;
        lane_log[4].delete();
        msg = tail_cut(0, 4, dir_token++, 4, accept ? 5 : 0);
        msg.gaps[4] = tail_gaps[g];
        cut_seq = send_msg(0, msg);
        repeat (delay) @(negedge clk);
        next_seq = send_new(next_port, 4, 0, 0, dir_token++, 100, 5, 10);
        drain();
        expect_reason(0, cut_seq, accept ? RSN_ACCEPT : RSN_QTY_ZERO, accept);
        expect_reason(next_port, next_seq, RSN_ACCEPT, 1);
        if (lane_log[4].size() != 2)
          error($sformatf("cut free: %0d messages on session 4, expected the cut and its follower",
                          lane_log[4].size()));
        check_after_cuts(4, "cut free", held_reject_early, held_reject_late, held_accept);
      end
    end
  end
  lane_log_on = 0;
  $display("cut free: followers held by a rejected cut %0d (cut before V) and %0d (cut after V), by a late abort %0d",
           held_reject_early, held_reject_late, held_accept);
  if (held_reject_early == 0 || held_reject_late == 0 || held_accept == 0)
    error("cut free: some kind of cut never held its follower");
  check_state(4);
  close_all();
  check_state(4);
endtask

// WALKER CANCELS AT LANE PICKS
// Session 6 holds six live orders and is held. Port 0 takes lane 6 with A, a cancel of an unknown
// token short enough to leave room in its queue for B's header, and a session kill queues a walker
// cancel for each of the six. Then ports 1 to 7 and port 0 (B) send to session 6 and the session
// runs. While the kill is active the cancel queue wins every pick and each cancel pick sets the
// pointer to 0, so B leaves ahead of ports 1 to 7. In the second part the kill is cleared before the
// session runs, so the cancel queue is requester 8 in turn: ports 1 to 7, one cancel, B, then the
// other cancels.
task automatic test_egress_walker_pick();
  longint at, head_seq;
  string expected[$];
  string seen[$];
  directed_setup(4);
  for (int part = 0; part < 2; part++) begin
    for (int i = 0; i < 6; i++) void'(send_new(i, 6, 0, 0, dir_token++, 100, 1, 10));
    drain();
    hold_session(6, 1);
    repeat (4) @(negedge clk);
    head_seq = send_cancel(0, 6, dir_token++);
    repeat (60) @(negedge clk);
    if (!sess_tvalid[6]) error($sformatf("walker pick %0d: port 0 did not take lane 6", part));
    walker_kill(1, 6, at);
    repeat (300) @(negedge clk);
    if (part == 1) reg_write(RegKillSession, 0);
    for (int p = 1; p < 8; p++) void'(send_new(p, 6, 0, 0, dir_token++, 100, 1, 10));
    void'(send_new(0, 6, 0, 0, dir_token++, 100, 1, 10));
    repeat (100) @(negedge clk);
    lane_log[6].delete();
    lane_log_on = 1;
    hold_session(6, 0);
    walker_wait(20000);
    drain(40000);
    lane_log_on = 0;

    expected.delete();
    expected.push_back("port 0");
    if (part == 0) begin
      repeat (6) expected.push_back("walker");
      for (int p = 0; p < 8; p++) expected.push_back($sformatf("port %0d", p));
    end else begin
      for (int p = 1; p < 8; p++) expected.push_back($sformatf("port %0d", p));
      expected.push_back("walker");
      expected.push_back("port 0");
      repeat (5) expected.push_back("walker");
    end
    seen.delete();
    foreach (lane_log[6][i])
      seen.push_back(lane_log[6][i].walker ? "walker" : $sformatf("port %0d", lane_log[6][i].port));
    if (seen != expected) begin
      string text;
      text = "";
      foreach (seen[i]) text = {text, " ", seen[i], ","};
      error($sformatf("walker pick %0d: lane 6 order%s", part, text));
      text = "";
      foreach (expected[i]) text = {text, " ", expected[i], ","};
      $display("  expected%s", text);
    end
    if (lane_log[6].size() != 0 && lane_log[6][0].seq != head_seq)
      error($sformatf("walker pick %0d: port 0 message %0d left first, expected %0d", part,
                      lane_log[6][0].seq, head_seq));
    walker_finish();
    walker_unkill();
    close_all();
    check_state(4);
  end
endtask

// LATE-ABORT QUEUE AT ITS DEEPEST
// The queue fills only while the reject FIFO has no room, and beat 0 stops once it holds five
// entries, so it is deepest when every message the port holds on held sessions is an accepted order
// cut at beat 4, seven rejects behind them fill the reject FIFO, and the sessions then run at once.
// A first pass finds how many such orders port 2 holds with every session held. The second sends as
// many, so that the rejects (cancels for session 9, which go into no queue) still get through, and
// the queue must then hold every cut but the one that takes the reject FIFO's last entry. Ports 0
// and 1 wait on every lane behind the cuts and must show beat 0 two cycles after each late abort.
task automatic test_egress_abort_depth();
  longint first_started, next_seq;
  longint cut_seqs[$];
  longint rejected[7];
  longint others[$];
  int fit, cuts, first_cuts, deepest, stalled_for, session, sent;
  int held_reject_early, held_reject_late, held_accept;
  directed_setup(4);
  egress_monitor_start();

  // orders port 2 holds with every session held
  for (int s = 0; s < 8; s++) hold_session(s, 1);
  repeat (4) @(negedge clk);
  first_started = strat[2].started;
  session = 0;
  sent = 0;
  stalled_for = 0;
  while (stalled_for < 100 && sent < 200) begin
    if (strat[2].queue.size() == 0) begin
      void'(send_msg(2, tail_cut(2, session, dir_token++, 4, 5)));
      session = (session + 1) % 8;
      sent++;
    end
    @(negedge clk);
    stalled_for = strat_tvalid[2] && !strat_tready[2] ? stalled_for + 1 : 0;
  end
  // The last message taken can still sit in the input register, so it is not counted.
  fit = int'(strat[2].started - first_started) - (strat[2].active ? 1 : 0) - 1;
  first_cuts = sent;
  $display("abort depth: port 2 holds %0d orders cut at beat 4 with every session held", fit);
  if (stalled_for < 100) error("abort depth: port 2 never stalled");
  for (int s = 0; s < 8; s++) hold_session(s, 0);
  drain();
  check_state(4);

  // the deepest queue
  for (int s = 0; s < 8; s++) hold_session(s, 1);
  rej_ready_pct[2] = 0;
  repeat (4) @(negedge clk);
  // Messages for session 9 need only a message count below the limit, so the rejects pass full
  // queues of held cuts.
  cuts = fit < EgressBufferMsgs ? fit : EgressBufferMsgs - 1;
  for (int i = 0; i < cuts; i++) cut_seqs.push_back(send_msg(2, tail_cut(2, i % 8, dir_token++, 4, 5)));
  foreach (rejected[i]) rejected[i] = send_cancel(2, 9, dir_token++);
  next_seq = send_new(2, 0, 0, 0, dir_token++, 100, 5, 10);
  for (int waited = 0; waited < 2000 && !dut_reason.exists(key_of(2, rejected[6])); waited++)
    @(negedge clk);
  foreach (rejected[i])
    if (!dut_reason.exists(key_of(2, rejected[i])))
      error($sformatf("abort depth: reject %0d of port 2 has no verdict with the sessions held", i));
  for (int p = 0; p < 2; p++)
    for (int s = 0; s < 8; s++) others.push_back(send_new(p, s, p, 0, dir_token++, 100, 5, 10));
  repeat (100) @(negedge clk);

  for (int l = 0; l < 8; l++) lane_log[l].delete();
  lane_log_on = 1;
  deepest = 0;
  for (int s = 0; s < 8; s++) hold_session(s, 0);
  repeat (1000) begin
    @(negedge clk);
    if (lpw_model_abort_level(2) > deepest) deepest = lpw_model_abort_level(2);
  end
  lane_log_on = 0;
  $display("abort depth: %0d cuts, deepest late-abort queue %0d (specified depth 17)", cuts, deepest);
  if (deepest != cuts - 1)
    error($sformatf("abort depth: deepest late-abort queue %0d, expected %0d", deepest, cuts - 1));
  if (deepest <= EgressAbortGate)
    error($sformatf("abort depth: the queue never passed the beat-0 gate (%0d entries)", deepest));
  foreach (cut_seqs[i])
    if (!left_lane(2, cut_seqs[i])) error($sformatf("abort depth: cut message %0d never left", cut_seqs[i]));
  foreach (others[i])
    if (!left_lane(i / 8, others[i]))
      error($sformatf("abort depth: port %0d message %0d waits for port 2's rejects", i / 8, others[i]));
  if (dut_reason.exists(key_of(2, next_seq)))
    error("abort depth: port 2's next message was granted with its reject FIFO full");
  held_reject_early = 0;
  held_reject_late = 0;
  held_accept = 0;
  for (int l = 0; l < 8; l++)
    check_after_cuts(l, "abort depth", held_reject_early, held_reject_late, held_accept);
  $display("abort depth: %0d messages started right after a late abort", held_accept);
  if (held_accept < 8) error($sformatf("abort depth: only %0d messages waited on a late abort", held_accept));

  rej_ready_pct[2] = 100;
  drain();
  foreach (cut_seqs[i]) expect_reason(2, cut_seqs[i], RSN_ACCEPT, 1);
  foreach (rejected[i]) expect_reason(2, rejected[i], RSN_BAD_SESSION, 0);
  expect_reason(2, next_seq, RSN_ACCEPT, 1);
  expect_late_aborts(first_cuts + cuts, "abort depth");
  check_state(4);
  close_all();
  check_state(4);
endtask

// DROP ENTRY AND ITS ORDER IN CONSECUTIVE SLOTS
// Port 3 sends a drop entry of one to four beats (FRAMING with tlast on beat 0 to 2, or a bad type
// ending on beat 3) and right behind it an order to the same idle session. A filler header from
// port 0, which the arbiter takes first, starts zero to seven cycles ahead of the drop, so in some
// rounds the drop waits a slot and the order is granted in the next one without waiting itself. The
// first-beat check holds each order to D + k + 2 or G + 3, whichever is later.
task automatic test_egress_drop_consecutive();
  lpw_tb_msg_t drop;
  longint drop_seq, order_seq;
  int checked_before, consecutive;
  directed_setup(4);
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  drain();
  foreach (lane_prev_cut[lane]) lane_prev_cut[lane] = 0;
  checked_before = free_lane_count();
  consecutive = 0;
  for (int beats = 1; beats <= 4; beats++) begin
    for (int lead = 0; lead < 8; lead++) begin
      arbiter_after(7);
      even_cycle();
      void'(send_cancel(0, 1, 32'hFFFF_FC00));
      repeat (lead) @(negedge clk);
      if (beats < 4) begin
        drop = make_order(MSG_NEW, 5, 0, 0, dir_token++, 100, 5, 10, client_of(3));
        drop.last_at = beats - 1;
      end else begin
        drop = make_order(8'h09, 5, 0, 0, dir_token++, 100, 5, 10, client_of(3));
        drop.last_at = 3;
      end
      drop_seq = send_msg(3, drop);
      order_seq = send_new(3, 5, 0, 0, dir_token++, 100, 5, 10);
      drain();
      expect_reason(3, drop_seq, beats < 4 ? RSN_FRAMING : RSN_BAD_TYPE, 0);
      expect_reason(3, order_seq, RSN_ACCEPT, 1);
      if (grant_seen.exists(key_of(3, order_seq)) && grant_seen.exists(key_of(3, drop_seq)) &&
          grant_seen[key_of(3, order_seq)] == grant_seen[key_of(3, drop_seq)] + 2)
        consecutive++;
    end
  end
  $display("drop consecutive: %0d of 32 orders granted in the slot after their drop entry, %0d checked",
           consecutive, free_lane_count() - checked_before);
  if (consecutive == 0) error("drop consecutive: no order was granted right after its drop entry");
  if (free_lane_count() - checked_before == 0) error("drop consecutive: no order was checked");
  check_state(4);
  close_all();
  check_state(4);
endtask

// DROP ENTRY AHEAD OF A CUT ORDER
// As above, but the order behind the drop entry ends on beat 4, so its cut beat leaves before the
// audit record of the drop entry is checked. Beat 0 of every order is held here to D + k + 2 or
// G + 3, whichever is later, with D = Gd + 2 since the queue holds nothing ahead of the drop.
task automatic test_egress_drop_then_cut();
  lpw_tb_msg_t drop;
  longint drop_seq, order_seq;
  longint drop_grant, order_grant, expected;
  int held;
  directed_setup(4);
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  drain();
  foreach (lane_prev_cut[lane]) lane_prev_cut[lane] = 0;
  held = 0;
  for (int beats = 1; beats <= 4; beats++) begin
    for (int lead = 0; lead < 8; lead++) begin
      arbiter_after(7);
      even_cycle();
      void'(send_cancel(0, 1, 32'hFFFF_FC00));
      repeat (lead) @(negedge clk);
      if (beats < 4) begin
        drop = make_order(MSG_NEW, 5, 0, 0, dir_token++, 100, 5, 10, client_of(3));
        drop.last_at = beats - 1;
      end else begin
        drop = make_order(8'h09, 5, 0, 0, dir_token++, 100, 5, 10, client_of(3));
        drop.last_at = 3;
      end
      drop_seq  = send_msg(3, drop);
      order_seq = send_msg(3, tail_cut(3, 5, dir_token++, 4, 5));
      drain();
      expect_reason(3, drop_seq, beats < 4 ? RSN_FRAMING : RSN_BAD_TYPE, 0);
      expect_reason(3, order_seq, RSN_ACCEPT, 1);
      if (!grant_seen.exists(key_of(3, drop_seq)) || !grant_seen.exists(key_of(3, order_seq)) ||
          !egress_first_seen.exists(key_of(3, order_seq))) begin
        error($sformatf("drop then cut: drop %0d or order %0d of port 3 not seen", drop_seq, order_seq));
        continue;
      end
      drop_grant = grant_seen[key_of(3, drop_seq)];
      order_grant = grant_seen[key_of(3, order_seq)];
      expected = drop_grant + 2 + beats + 2;
      if (order_grant + 3 > expected) expected = order_grant + 3;
      if (expected > order_grant + 3) held++;
      if (egress_first_seen[key_of(3, order_seq)] != expected)
        error($sformatf("drop then cut: %0d-beat drop in %0d, order granted in %0d shows beat 0 in %0d, expected %0d",
                        beats, drop_grant, order_grant, egress_first_seen[key_of(3, order_seq)], expected));
    end
  end
  $display("drop then cut: %0d of 32 orders held past G + 3 by their drop entry", held);
  if (held == 0) error("drop then cut: no order was held by its drop entry");
  expect_late_aborts(32, "drop then cut");
  check_state(4);
  close_all();
  check_state(4);
endtask

// STALL CUT TO THE CYCLE
// The lane counts every cycle from the one after it took a beat from the queue in which the next
// beat of its message is not in the queue, and loads the cut beat in the L-th such cycle, or later
// in the first cycle in which its output register is empty or its beat is taken. A beat that is in
// the queue in the L-th cycle is taken and no cut is made.
task automatic stall_cut_expect(int port, longint seq, longint expected, string name);
  if (!left_lane(port, seq)) begin
    error($sformatf("%s: port %0d message %0d never left", name, port, seq));
  end else if (egress_done_seen[key_of(port, seq)] != expected) begin
    error($sformatf("%s: cut beat taken in %0d, expected %0d (%0d cycles off)", name,
                    egress_done_seen[key_of(port, seq)], expected,
                    egress_done_seen[key_of(port, seq)] - expected));
  end
endtask

// Sets the session's tready for the next cycle, after the testbench cycle has drawn it.
task automatic session_ready_next(int session, bit ready);
  #0.1;
  sess[session].ready_pct = ready ? 100 : 0;
  sess[session].ready_run = 0;
  sess[session].ready = ready;
endtask

task automatic test_egress_stall_cut();
  localparam int Limit = 20;
  lpw_tb_msg_t msg;
  longint seq, header, grant, load3, arrive4, taken3, sent4, release_at, take4, expected;
  longint seen_beats;
  int cut_count, whole_count, late_aborts;
  int offsets[3] = '{-2, 0, 3};
  directed_setup(4);
  reg_write(RegStallLimit, Limit);
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  drain();
  foreach (lane_prev_cut[lane]) lane_prev_cut[lane] = 0;
  late_aborts = int'(lpw_model_reject_count(RSN_LATE_ABORT));

  // Lane caught up with its port, session ready. Beat 3 is loaded in T = G + 5 and beat 4 reaches
  // the queue two cycles after the port takes it, so the message is cut exactly when that is
  // later than T + L, with the cut beat valid in T + L + 1.
  cut_count = 0;
  whole_count = 0;
  for (int lead = 0; lead < 2; lead++) begin
    for (int gap = Limit + 1; gap <= Limit + 5; gap++) begin
      bit accept;
      bit cut;
      accept = gap % 2 == 1;
      even_cycle();
      repeat (lead) @(negedge clk);
      msg = make_order(MSG_NEW, 2, 0, 0, dir_token++, 100, accept ? 5 : 0, 10, client_of(0));
      msg.gaps[4] = gap;
      header = header_end[0];
      seq = send_msg(0, msg);
      while (header_end[0] == header) @(negedge clk);
      #0.1;
      header = header_end[0];
      grant = order_grant_of(header);
      load3 = grant + 5;
      arrive4 = header + gap + 3;
      cut = arrive4 > load3 + Limit;
      if (cut) lpw_model_mark_stalled(0);

      // port and lane timing of beats 3 and 4
      seen_beats = 0;
      taken3 = -1;
      sent4 = -1;
      while (cycle < header + gap + 40) begin
        @(negedge clk);
        #0.1;
        if (sent4 < 0 && strat[0].beat == 5 && strat[0].current.beats[0][63:32] == msg.beats[0][63:32])
          sent4 = cycle;
        if (sess[2].rx_open && sess[2].rx_beats.size() != seen_beats) begin
          seen_beats = sess[2].rx_beats.size();
          if (seen_beats == 4 && taken3 < 0) taken3 = cycle;
        end
      end
      drain();
      if (taken3 != load3 + 1)
        error($sformatf("stall cut: beat 3 of port 0 message %0d taken in %0d, expected G + 6 = %0d",
                        seq, taken3, load3 + 1));
      if (sent4 != header + gap + 1)
        error($sformatf("stall cut: beat 4 sent in %0d, the test expects %0d", sent4, header + gap + 1));
      expect_reason(0, seq, accept ? RSN_ACCEPT : RSN_QTY_ZERO, accept);
      if (cut) begin
        cut_count++;
        stall_cut_expect(0, seq, load3 + Limit + 1, $sformatf("stall cut, gap %0d", gap));
        if (accept) late_aborts++;
      end else begin
        whole_count++;
      end
    end
  end
  $display("stall cut: %0d tails cut and %0d kept with the lane caught up", cut_count, whole_count);
  if (cut_count == 0 || whole_count == 0) error("stall cut: the sweep did not reach both sides of the limit");
  expect_late_aborts(late_aborts, "stall cut, ready session");

  // Last beat held on the session port. Beats 0 to 4 wait behind a held session, which then takes
  // beats 0 to 3 in R to R + 3 and beat 4 in X, so the lane loads beat 4 in T = R + 3.
  foreach (offsets[i]) begin
    bit accept;
    accept = i != 1;
    hold_session(3, 1);
    msg = make_order(MSG_NEW, 3, 1, 0, dir_token++, 100, accept ? 5 : 0, 10, client_of(1));
    msg.stall = 1;
    msg.stall_at = 4;
    seq = send_msg(1, msg);
    while (!strat[1].stalled()) @(negedge clk);
    lpw_model_mark_stalled(1);
    repeat (40) @(negedge clk);
    if (!sess_tvalid[3]) error("stall cut: lane 3 shows no beat 0 while its session is held");
    release_at = cycle + 1;
    session_ready_next(3, 1);
    while (cycle < release_at + 3) @(negedge clk);
    session_ready_next(3, 0);
    take4 = release_at + 3 + Limit + offsets[i];
    while (cycle < take4 - 1) @(negedge clk);
    session_ready_next(3, 1);
    expected = (take4 > release_at + 3 + Limit ? take4 : release_at + 3 + Limit) + 1;
    repeat (Limit + 20) @(negedge clk);
    strat[1].release_stall = 1;
    drain();
    if (sess[3].rx_body_end != take4 && left_lane(1, seq))
      error($sformatf("stall cut: beat 4 taken in %0d, the test expects %0d", sess[3].rx_body_end,
                      take4));
    expect_reason(1, seq, accept ? RSN_ACCEPT : RSN_QTY_ZERO, accept);
    stall_cut_expect(1, seq, expected, $sformatf("stall cut, beat 4 taken at T + L %0s%0d",
                                                 offsets[i] < 0 ? "" : "+ ", offsets[i]));
    if (accept) late_aborts++;
  end
  expect_late_aborts(late_aborts, "stall cut");
  reg_write(RegStallLimit, 256);
  check_state(4);
  close_all();
  check_state(4);
endtask

// BEATS HELD BY A LANE
// A lane holds one beat of its message, in its output register, and pops the next one only when
// that register is empty or its beat is taken. With the session held, a port therefore takes the
// queue's 8 beats, beat 0 in the lane and one beat in its input register, whatever the messages.
task automatic test_egress_lane_hold();
  longint start_beats, taken;
  longint seqs[$];
  int shapes[3] = '{0, 1, 2};
  directed_setup(4);
  egress_monitor_start();
  foreach (shapes[shape]) begin
    int session, port;
    session = 1 + 3 * shape;
    port = shape + 2;
    hold_session(session, 1);
    repeat (4) @(negedge clk);
    start_beats = egress_beats[port];
    seqs.delete();
    for (int i = 0; i < 3; i++) begin
      case (shape)
        0: seqs.push_back(send_new(port, session, i % 2, 0, dir_token++, 100, 5, 10));
        1: seqs.push_back(send_cancel(port, session, dir_token++));
        default: seqs.push_back(send_msg(port, tail_cut(port, session, dir_token++, 4, 5)));
      endcase
    end
    repeat (200) @(negedge clk);
    taken = egress_beats[port] - start_beats;
    $display("lane hold: port %0d took %0d beats with session %0d held", port, taken, session);
    if (!(strat_tvalid[port] && !strat_tready[port]))
      error($sformatf("lane hold: port %0d is not stalled with session %0d held", port, session));
    if (taken != EgressQueueBeats + 2)
      error($sformatf("lane hold: port %0d took %0d beats, expected the queue's %0d, one in lane %0d and one in the input register",
                      port, taken, EgressQueueBeats, session));
    if (!sess_tvalid[session]) error($sformatf("lane hold: lane %0d shows no beat 0", session));
    hold_session(session, 0);
    drain();
    expect_session_order(port, seqs, "lane hold");
    foreach (seqs[i]) if (!left_lane(port, seqs[i])) error($sformatf("lane hold: port %0d message %0d lost", port, seqs[i]));
  end
  check_state(4);
  close_all();
  check_state(4);
endtask

// RESET IN THE MIDDLE OF A REJECT OR AN AUDIT RECORD
// The reject or audit stream takes beat 0 of a record and then holds tready low, so beat 1 waits
// when the reset comes. A third round adds a session port and a strategy port mid message. Nothing
// of the broken records may show after the reset, and the first reject and record after it start
// on time.
task automatic reject_ready_pulse(int port);
  #0.1;
  rej_ready_next[port] = 1;
endtask

task automatic audit_ready_pulse();
  #0.1;
  aud_ready_next = 1;
endtask

task automatic test_egress_reset_mid_record();
  lpw_tb_msg_t msg;
  longint seq, rejected;
  int waited;
  bit mid_reject, mid_audit, mid_session;
  directed_setup(4);
  for (int round = 0; round < 3; round++) begin
    mid_reject = round != 1;
    mid_audit = round != 0;
    mid_session = round == 2;
    for (int s = 0; s < 8; s++) hold_session(s, 0);
    void'(send_new(4, 6, 0, 0, dir_token++, 100, 5, 10));
    drain();

    if (mid_session) begin
      msg = make_order(MSG_NEW, 1, 0, 0, dir_token++, 100, 5, 10, client_of(7));
      msg.stall = 1;
      msg.stall_at = 1;
      void'(send_msg(7, msg));
      void'(send_new(1, 5, 0, 0, dir_token++, 100, 5, 10));
      waited = 0;
      while (!(sess[5].rx_open && sess[5].rx_beats.size() >= 3) && waited < 400) begin
        @(negedge clk);
        waited++;
      end
      hold_session(5, 1);
    end
    if (mid_audit) aud_ready_pct = 0;
    if (mid_reject) rej_ready_pct[4] = 0;
    rejected = send_new(4, 6, 0, 0, dir_token++, 100, 0, 10);
    waited = 0;
    while (!((!mid_reject || rej_tvalid[4]) && (!mid_audit || aud_tvalid)) && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    if (mid_reject) reject_ready_pulse(4);
    if (mid_audit) audit_ready_pulse();
    repeat (6) @(negedge clk);
    #0.2;
    if (mid_reject && !(rej_tvalid[4] && rej_rx[4].size() == 1))
      error($sformatf("reset mid record %0d: reject of port 4 not part-way (valid %0d, %0d beats taken)",
                      round, rej_tvalid[4], rej_rx[4].size()));
    if (mid_audit && !(aud_tvalid && aud_rx.size() == 1))
      error($sformatf("reset mid record %0d: audit record not part-way (valid %0d, %0d beats taken)",
                      round, aud_tvalid, aud_rx.size()));
    if (mid_session && !(sess[5].rx_open && sess[5].rx_beats.size() < 8 && sess_tvalid[5]))
      error($sformatf("reset mid record %0d: session 5 not mid message", round));
    if (mid_session && !strat[7].stalled()) error($sformatf("reset mid record %0d: port 7 not mid message", round));

    @(posedge clk);
    #0.3;
    rst_ni = 1'b0;
    #0.2;
    if (sess_tvalid != 0 || rej_tvalid != 0 || aud_tvalid || strat_tready != 0 || rpt_tready != 0 ||
        ref_tready || axil_awready || axil_wready || axil_arready || axil_bvalid || axil_rvalid)
      error($sformatf(
            "reset mid record %0d: outputs still high after rst_ni fell (session valid %b, reject valid %b, audit valid %0d)",
            round, sess_tvalid, rej_tvalid, aud_tvalid));
    aud_ready_pct = 100;
    for (int p = 0; p < 8; p++) rej_ready_pct[p] = 100;
    for (int s = 0; s < 8; s++) hold_session(s, 0);
    apply_reset_keep_offer();
    for (int s = 0; s < 8; s++) hold_session(s, 0);
    while (!lpw_model_started()) @(negedge clk);
    if (!first_access_done) error($sformatf("reset mid record %0d: first access not checked", round));

    // The cancels offered in cycle 0 complete their headers in cycle 3, so the first verdict is in
    // cycle 15 and no reject or audit beat may show before cycle 16.
    while (cycle <= start_cycle + 15) begin
      if (rej_tvalid != 0 || aud_tvalid)
        error($sformatf("reset mid record %0d: reject valid %b, audit valid %0d in cycle %0d after reset",
                        round, rej_tvalid, aud_tvalid, cycle - start_cycle));
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    directed_setup(4);

    // a reject and a record from an empty FIFO, both due in V + 1
    seq = send_new(4, 6, 0, 0, dir_token++, 100, 0, 10);
    drain();
    expect_reason(4, seq, RSN_QTY_ZERO, 0);
    egress_first_seen.delete();
    egress_done_seen.delete();
    egress_latency_seen.delete();
    first_beat_probe($sformatf("reset mid record %0d", round));
    close_all();
    check_state(4);
  end
endtask

// KILL AGAINST A GRANT TO THE LANE
// Port 2's order X holds lane 6 while session 6 is held, and port 0's order M for session 6 waits
// behind it in its queue. A kill by session register, global pin or account mode lands in a cycle k
// a few cycles before or after M's grant G. The walker queues its cancels for lane 6 long before
// the session runs, so once X is out the lane sends M ahead of every cancel when the barrier covers
// it (G < k + 2) and the cancels first otherwise, since they have priority while the kill holds.
task automatic test_egress_kill_grant();
  int kinds[3] = '{1, 3, 2};  // session register, global pin, account mode
  string kind_names[3] = '{"session register", "global pin", "account mode"};
  int delays[3] = '{10, 8, 8};
  int hits[3][int];
  longint at, kill, grant, x_seq, m_seq;
  int m_index, walker_first, walker_last;
  bit covered;
  directed_setup(4);
  for (int s = 0; s < 8; s++) sess[s].ready_pct = 100;
  foreach (kinds[kind]) begin
    for (int delay = 0; delay < delays[kind]; delay++) begin
      for (int i = 0; i < 2; i++) void'(send_new(1, 6, 0, 0, dir_token++, 100, 1, 10));
      drain();
      hold_session(6, 1);
      repeat (4) @(negedge clk);
      x_seq = send_new(2, 6, 0, 0, dir_token++, 100, 1, 10);
      repeat (40) @(negedge clk);
      if (!sess_tvalid[6]) error("kill grant: port 2 did not take lane 6");
      even_cycle();
      m_seq = send_new(0, 6, 1, 0, dir_token++, 100, 1, 10);
      repeat (delay) @(negedge clk);
      walker_kill(kinds[kind], kinds[kind] == 2 ? 1 : 6, at);
      repeat (300) @(negedge clk);
      kill = lpw_model_kill_event();
      lane_log[6].delete();
      lane_log_on = 1;
      hold_session(6, 0);
      walker_wait(20000);
      drain(40000);
      lane_log_on = 0;

      if (!grant_seen.exists(key_of(0, m_seq))) begin
        error($sformatf("kill grant: no verdict for port 0 message %0d", m_seq));
        continue;
      end
      grant = grant_seen[key_of(0, m_seq)];
      covered = grant < kill + 2;
      hits[kind][int'(kill - grant)]++;
      m_index = -1;
      walker_first = -1;
      walker_last = -1;
      foreach (lane_log[6][i]) begin
        if (lane_log[6][i].walker && walker_first < 0) walker_first = i;
        if (lane_log[6][i].walker) walker_last = i;
        if (!lane_log[6][i].walker && lane_log[6][i].port == 0 && lane_log[6][i].seq == m_seq) m_index = i;
      end
      if (lane_log[6].size() == 0 || lane_log[6][0].walker || lane_log[6][0].port != 2 ||
          lane_log[6][0].seq != x_seq)
        error($sformatf("kill grant, %s: lane 6 did not finish port 2's order first", kind_names[kind]));
      if (m_index < 0 || walker_first < 0)
        error($sformatf("kill grant, %s: lane 6 carried %0s%0s", kind_names[kind],
                        m_index < 0 ? "no M " : "", walker_first < 0 ? "no walker cancel" : ""));
      else if (covered ? m_index > walker_first : m_index < walker_last)
        error($sformatf(
              "kill grant, %s: kill event in %0d, M granted in %0d, M left in place %0d with walker cancels in %0d to %0d, expected %0s them",
              kind_names[kind], kill, grant, m_index, walker_first, walker_last,
              covered ? "ahead of" : "behind"));
      walker_finish();
      walker_unkill();
      close_all();
      check_state(4);
    end
  end
  foreach (kinds[kind]) begin
    string text;
    text = "";
    foreach (hits[kind][diff]) text = {text, $sformatf(" k-G=%0d:%0d", diff, hits[kind][diff])};
    $display("kill grant, %s:%s", kind_names[kind], text);
  end
  for (int diff = -1; diff <= 1; diff++)
    if (!hits[0].exists(diff))
      error($sformatf("kill grant: no session register kill with k - G = %0d", diff));
  if (!hits[1].exists(0)) error("kill grant: no pin kill in the cycle of the grant");
  if (!hits[2].exists(0)) error("kill grant: no account mode kill in the cycle of the grant");
endtask

// LATE-ABORT QUEUE FILLED BY TWO CUTS A LANE
// Entries stay in a port's late-abort queue only while its reject FIFO cannot take them, and then
// the port is not granted, so every entry comes from a message granted before. Port 2 therefore
// gets two accepted orders cut on beat 4 granted on each lane first: A on each held session, which
// takes A's beats 0 to 2 and holds beat 3, so only beat 4 stays in the queue, and then B, which fits
// whole behind it. Seven rejects then fill the reject FIFO but for the entry the credit rule keeps,
// and port 2's next message waits for credit. Once the sessions run, every A and then every B is
// cut and late-aborted, and all but the first stay in the queue: 15 entries, below the 17 that the
// specification allows.
task automatic test_egress_abort_fill();
  longint a_seqs[8];
  longint b_seqs[8];
  longint rejected[7];
  longint others[$];
  longint next_seq;
  int deepest;
  directed_setup(4);
  egress_monitor_start();
  rej_ready_pct[2] = 0;
  for (int s = 0; s < 8; s++) hold_session(s, 1);
  repeat (4) @(negedge clk);

  // A on each lane with beats 0 to 2 taken
  for (int s = 0; s < 8; s++) begin
    int waited;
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
      error($sformatf("abort fill: lane %0d does not hold beat 3 of port 2's order (%0d beats taken)", s,
                      sess[s].rx_beats.size()));
  end

  // B behind each A, then the rejects and the next message
  for (int s = 0; s < 8; s++) b_seqs[s] = send_msg(2, tail_cut(2, s, dir_token++, 4, 5));
  foreach (rejected[i]) rejected[i] = send_cancel(2, 9, dir_token++);
  next_seq = send_cancel(2, 10, dir_token++);
  for (int waited = 0; waited < 3000 && !dut_reason.exists(key_of(2, rejected[6])); waited++)
    @(negedge clk);
  repeat (100) @(negedge clk);
  foreach (b_seqs[i])
    if (!grant_seen.exists(key_of(2, b_seqs[i])))
      error($sformatf("abort fill: port 2's second order to session %0d was not granted", i));
  foreach (rejected[i])
    if (!dut_reason.exists(key_of(2, rejected[i])))
      error($sformatf("abort fill: reject %0d of port 2 has no verdict", i));
  if (dut_reason.exists(key_of(2, next_seq)))
    error("abort fill: port 2's next message was granted with its reject FIFO full");
  for (int p = 0; p < 2; p++)
    for (int s = 0; s < 8; s++) others.push_back(send_new(p, s, p, 0, dir_token++, 100, 5, 10));

  // every A and B cut and late-aborted, one entry taken by the reject FIFO
  deepest = 0;
  for (int s = 0; s < 8; s++) hold_session(s, 0);
  repeat (1000) begin
    @(negedge clk);
    if (lpw_model_abort_level(2) > deepest) deepest = lpw_model_abort_level(2);
  end
  $display("abort fill: deepest late-abort queue of port 2 %0d (specified depth 17)", deepest);
  if (deepest != 15)
    error($sformatf("abort fill: deepest late-abort queue %0d, expected 15", deepest));
  foreach (a_seqs[i])
    if (!left_lane(2, a_seqs[i]) || !left_lane(2, b_seqs[i]))
      error($sformatf("abort fill: a cut order of port 2 on session %0d never left", i));
  foreach (others[i])
    if (!left_lane(i / 8, others[i]))
      error($sformatf("abort fill: port %0d message %0d waits for port 2's rejects", i / 8, others[i]));
  if (dut_reason.exists(key_of(2, next_seq)))
    error("abort fill: port 2's next message was granted before its rejects were read");

  // the stream runs, and every release and reject has been checked against the model
  rej_ready_pct[2] = 100;
  drain();
  foreach (a_seqs[i]) expect_reason(2, a_seqs[i], RSN_ACCEPT, 1);
  foreach (b_seqs[i]) expect_reason(2, b_seqs[i], RSN_ACCEPT, 1);
  foreach (rejected[i]) expect_reason(2, rejected[i], RSN_BAD_SESSION, 0);
  expect_reason(2, next_seq, RSN_BAD_SESSION, 0);
  expect_late_aborts(16, "abort fill");
  if (lpw_model_abort_level(2) != 0) error("abort fill: late-abort queue not empty at the end");
  check_state(4);
  close_all();
  check_state(4);
endtask

task automatic run_egress_test(string name, output bit found);
  found = 1;
  case (name)
    "egress_full_random": test_egress_full_random();
    "egress_drop_between": test_egress_drop_between();
    "egress_cut_at_head": test_egress_cut_at_head();
    "egress_stall_lane": test_egress_stall_lane();
    "egress_kill_busy": test_egress_kill_busy();
    "egress_reset_full": test_egress_reset_full();
    "egress_first_beat_after_full": test_egress_first_beat_after_full();
    "egress_first_beat_drop": test_egress_first_beat_drop();
    "egress_first_beat_cut": test_egress_first_beat_cut();
    "egress_abort_gate": test_egress_abort_gate();
    "egress_buffer_limits": test_egress_buffer_limits();
    "egress_lane_round_robin": test_egress_lane_round_robin();
    "egress_kill_random": test_egress_kill_random();
    "egress_reset_mid_message": test_egress_reset_mid_message();
    "egress_cut_free": test_egress_cut_free();
    "egress_walker_pick": test_egress_walker_pick();
    "egress_abort_depth": test_egress_abort_depth();
    "egress_drop_consecutive": test_egress_drop_consecutive();
    "egress_drop_then_cut": test_egress_drop_then_cut();
    "egress_stall_cut": test_egress_stall_cut();
    "egress_lane_hold": test_egress_lane_hold();
    "egress_reset_mid_record": test_egress_reset_mid_record();
    "egress_kill_grant": test_egress_kill_grant();
    "egress_abort_fill": test_egress_abort_fill();
    default: found = 0;
  endcase
endtask
