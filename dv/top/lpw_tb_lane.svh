// LANE RELEASE AT THE FINAL BEAT
// Port 0 sends A to session 5 while the session is held, so A's beat 0 waits in the lane's output
// register and its final beat is loaded in L, a chosen number of cycles from A's verdict in V. Port
// 3 sends B right behind A, and port 1 sends C at a swept delay, both to session 5. With V < L the
// lane picks in L. With V = L, or V > L, it picks nothing in R = max(V, L) and picks as an idle lane
// in R + 1. The pointer is 1 after A, so C wins whenever it requests in the pick cycle. Either way
// the winner shows beat 0 one cycle after A's final beat.
localparam int LaneSession = 5;
localparam int LaneFirstPort = 0;
localparam int LaneEarlyPort = 3;
localparam int LaneLatePort = 1;
localparam int LaneVerdictLatency = 12;

function automatic int lane_entry_of(int lane, int port, longint seq);
  foreach (lane_log[lane][i])
    if (!lane_log[lane][i].walker && lane_log[lane][i].port == port && lane_log[lane][i].seq == seq)
      return i;
  return -1;
endfunction

task automatic test_lane_release_edge();
  int offsets[3] = '{1, 0, -1};
  int late_wins[3], early_wins[3], split_picks;
  lpw_tb_msg_t msg;
  directed_setup(4);
  lane_log_on = 1;
  split_picks = 0;
  foreach (offsets[i]) begin
    late_wins[i] = 0;
    early_wins[i] = 0;
  end

  foreach (offsets[i]) begin
    for (int run = 0; run < 24; run++) begin
      int delay;
      int beats, first, winner_index, loser_index;
      longint seq_first, seq_early, seq_late, header, verdict, ready_at, load_final, release_cycle;
      longint pick, expected_last, send_at;
      lane_entry_t a, early, late, winner, loser;
      bit late_expected;
      string name;
      delay = run / 2;
      name = $sformatf("lane release, final beat loaded in V %0s %0d, C delayed %0d, parity %0d",
                       offsets[i] < 0 ? "-" : "+", offsets[i] < 0 ? -offsets[i] : offsets[i],
                       delay, run % 2);
      hold_session(LaneSession, 1);
      lane_log[LaneSession].delete();
      repeat (4) @(negedge clk);

      // Grants fall in even cycles, so both parities of V are run.
      even_cycle();
      repeat (run % 2) @(negedge clk);

      // A, then B at once and C after the delay
      msg = make_order(MSG_NEW, LaneSession, 0, 0, dir_token++, 100, 5, 10,
                       client_of(LaneFirstPort));
      beats = msg.beats.size();
      header = header_end[LaneFirstPort];
      seq_first = send_msg(LaneFirstPort, msg);
      while (header_end[LaneFirstPort] == header) @(negedge clk);
      #0.1;
      header = header_end[LaneFirstPort];
      verdict = header + LaneVerdictLatency;
      seq_early = send_new(LaneEarlyPort, LaneSession, 0, 0, dir_token++, 100, 5, 10);

      // The session takes beat k of A in X + k, so the lane loads beat k + 1 in X + k.
      load_final = verdict + offsets[i];
      ready_at = load_final - (beats - 2);
      if (cycle >= ready_at - 1) begin
        error($sformatf("%s: the test reached cycle %0d, past the release in %0d", name, cycle,
                        ready_at));
        continue;
      end
      send_at = cycle + delay;
      seq_late = -1;
      while (1) begin
        if (cycle == send_at)
          seq_late = send_new(LaneLatePort, LaneSession, 1, 0, dir_token++, 100, 5, 10);
        if (cycle == ready_at - 1) session_ready_next(LaneSession, 1);
        if (seq_late >= 0 && cycle >= ready_at - 1) break;
        @(negedge clk);
        #0.1;
      end
      drain();

      first = lane_entry_of(LaneSession, LaneFirstPort, seq_first);
      if (first < 0 || first + 2 >= lane_log[LaneSession].size()) begin
        error($sformatf("%s: lane %0d log holds %0d messages, A at %0d", name, LaneSession,
                        lane_log[LaneSession].size(), first));
        continue;
      end
      a = lane_log[LaneSession][first];
      early = lane_log[LaneSession][lane_entry_of(LaneSession, LaneEarlyPort, seq_early)];
      late = lane_log[LaneSession][lane_entry_of(LaneSession, LaneLatePort, seq_late)];
      if (a.verdict_cycle != verdict)
        error($sformatf("%s: model verdict of A in %0d, the test placed its final beat for %0d",
                        name, a.verdict_cycle, verdict));

      // final beat of A
      release_cycle = verdict > load_final ? verdict : load_final;
      expected_last = release_cycle + 1;
      if (a.last_valid != expected_last)
        error($sformatf("%s: A's final beat valid in %0d, expected %0d (L %0d, V %0d)", name,
                        a.last_valid, expected_last, load_final, verdict));

      // pick and winner
      pick = verdict < load_final ? load_final : release_cycle + 1;
      late_expected = late.grant_cycle + 2 <= pick;
      if (late_expected && late.grant_cycle + 2 == pick && verdict >= load_final) split_picks++;
      winner_index = first + 1;
      loser_index = first + 2;
      winner = lane_log[LaneSession][winner_index];
      loser = lane_log[LaneSession][loser_index];
      if (winner.walker || loser.walker) begin
        error($sformatf("%s: walker cancel on lane %0d", name, LaneSession));
        continue;
      end
      if (winner.port != (late_expected ? LaneLatePort : LaneEarlyPort))
        error($sformatf("%s: port %0d picked after A in %0d, expected port %0d (B granted %0d, C granted %0d)",
                        name, winner.port, pick, late_expected ? LaneLatePort : LaneEarlyPort,
                        early.grant_cycle, late.grant_cycle));
      if (winner.port == LaneLatePort) late_wins[i]++;
      else early_wins[i]++;
      if (winner.first_valid != a.last_valid + 1)
        error($sformatf("%s: port %0d beat 0 valid in %0d, expected %0d right behind A's final beat",
                        name, winner.port, winner.first_valid, a.last_valid + 1));
      if (loser.first_valid <= winner.last_valid)
        error($sformatf("%s: port %0d beat 0 valid in %0d, before port %0d ended in %0d", name,
                        loser.port, loser.first_valid, winner.port, winner.last_valid));
    end
  end

  foreach (offsets[i]) begin
    $display("lane release: final beat loaded in V %0s %0d, C picked %0d times and B %0d times",
             offsets[i] < 0 ? "-" : "+", offsets[i] < 0 ? -offsets[i] : offsets[i], late_wins[i],
             early_wins[i]);
    if (late_wins[i] == 0 || early_wins[i] == 0)
      error($sformatf("lane release: final beat loaded in V + %0d, the sweep did not reach both winners",
                      offsets[i]));
  end
  $display("lane release: %0d runs with C requesting first in the cycle after the release",
           split_picks);
  if (split_picks == 0)
    error("lane release: no round had C requesting first in the cycle after the release");
  lane_log_on = 0;
  check_state(4);
  close_all();
  check_state(4);
endtask

task automatic run_lane_test(string name, output bit found);
  found = 1;
  case (name)
    "lane_release_edge": test_lane_release_edge();
    default: found = 0;
  endcase
endtask
