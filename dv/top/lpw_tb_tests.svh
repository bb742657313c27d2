// RANDOM TESTS
task automatic run_random(longint messages, int chunk, bit errors_on, bit pressure);
  longint done;
  int errors_before;
  bit recheck;
  void'($value$plusargs("chunk=%d", chunk));
  recheck = $test$plusargs("recheck");
  pct_error = errors_on ? 8 : 0;
  gap_pct = pressure ? 15 : 0;
  fill_bg_pct = 20;
  for (int p = 0; p < 8; p++) begin
    rej_ready_pct[p]  = pressure ? 70 : 100;
    sess[p].ready_pct = pressure ? 75 : 100;
    sess[p].gap_pct   = pressure ? 10 : 0;
    sess[p].noise_pct = errors_on ? 3 : 0;
    sess[p].delay_max = 30;
  end
  aud_ready_pct = pressure ? 80 : 100;
  done = 0;
  while (done < messages) begin
    gen_budget = gen_count + chunk;
    set_traffic(1);
    while (gen_count < gen_budget) @(negedge clk);
    set_traffic(0);
    // Background fills pause over the drain and the state check, so the
    // registers are read only once the last report has been applied.
    fill_bg_pct = 0;
    drain();
    errors_before = errors;
    check_state(NumAccounts < 8 ? NumAccounts : 8);
    check_rate_state(NumAccounts < 8 ? NumAccounts : 8);
    check_feed_events();
    if (recheck && errors != errors_before) begin
      // Tell a lost update from one that waits for later traffic.
      recheck = 0;
      repeat (500) @(negedge clk);
      $display("recheck after 500 idle cycles");
      check_state(NumAccounts < 8 ? NumAccounts : 8);
      send(0, make_order(MSG_CANCEL, 0, 0, 0, 32'hFFFF_FFF0, 0, 0, 0, client_of(0)));
      drain();
      $display("recheck after one more message");
      check_state(NumAccounts < 8 ? NumAccounts : 8);
    end
    fill_bg_pct = 20;
    done += chunk;
  end
endtask

task automatic run_throughput(longint messages, bit uniform_sessions);
  longint first_slot, first_grant, first_reports, slots, grants, reports, busy, busy0;
  longint first_cycle, window, stall0, stall, lane0, lane;
  session_first = uniform_sessions;
  pct_new = 50;
  pct_cancel = 25;
  pct_error = 0;
  gap_pct = 0;
  fill_bg_pct = 150;
  watchdog = 5000;
  for (int p = 0; p < 8; p++) begin
    sess[p].delay_max = 8;
    sess[p].fill_pct  = 90;
    sess[p].noise_pct = 60;
  end
  gen_budget = gen_count + messages;
  set_traffic(1);
  repeat (2000) @(negedge clk);
  // Both ends of the window fall on the same phase, so it holds as many report cycles as order cycles.
  while (((cycle - start_cycle) & 1) == 0) @(negedge clk);
  first_slot = lpw_model_stat(2);
  first_grant = lpw_model_stat(0);
  first_reports = lpw_model_stat(1);
  busy0 = lpw_model_stat(3);
  first_cycle = cycle;
  stall0 = port_stall_cycles;
  lane0 = lane_busy_cycles;
  egress_counts_clear();
  egress_count_on = 1;
  while (gen_count < gen_budget - 2000) @(negedge clk);
  while (((cycle - start_cycle) & 1) == 0) @(negedge clk);
  slots = lpw_model_stat(2) - first_slot;
  grants = lpw_model_stat(0) - first_grant;
  reports = lpw_model_stat(1) - first_reports;
  busy = lpw_model_stat(3) - busy0;
  window = cycle - first_cycle;
  stall = port_stall_cycles - stall0;
  lane = lane_busy_cycles - lane0;
  egress_count_on = 0;
  while (gen_count < gen_budget) @(negedge clk);
  set_traffic(0);
  drain();
  check_state(NumAccounts < 8 ? NumAccounts : 8);
  $display("throughput: %0d order slots, %0d headers, %0d reports, %0d slots with a header waiting",
           slots, grants, reports, busy);
  $display("throughput: %0d cycles, strategy ports stalled %0d%%, session lanes valid %0d%%",
           window, stall * 100 / (8 * window), lane * 100 / (8 * window));
  egress_counts_print(window);
  // The requirement is one header and one report in every slot of the window.
  if (grants < slots) error("throughput: fewer headers than order slots");
  if (reports < slots) error("throughput: fewer reports than report slots");
endtask

task automatic run_reset_test();
  lpw_tb_msg_t msg;
  longint ticket_w, ticket_r;
  gen_budget = gen_count + 400;
  pct_error  = 5;
  feed.rate_pct = 40;
  set_traffic(1);
  repeat (300) @(negedge clk);
  set_traffic(0);

  // reset in mid traffic, with every port offering an access from the first cycle
  @(posedge clk);
  #0.3;
  apply_reset_keep_offer();
  while (!lpw_model_started()) @(negedge clk);
  if (!first_access_done) error("first access after reset not checked");
  repeat (40) @(negedge clk);
  setup_default(4);
  gen_budget = gen_count + 300;
  set_traffic(1);
  while (gen_count < gen_budget) @(negedge clk);
  set_traffic(0);
  feed.rate_pct = 0;
  drain();
  check_state(NumAccounts < 8 ? NumAccounts : 8);
  check_feed_events();
endtask

task automatic apply_reset_keep_offer();
  lpw_tb_msg_t msg;
  rst_ni   = 1'b0;
  in_reset = 1;
  lpw_model_reset();
  for (int p = 0; p < 8; p++) begin
    strat[p].flush();
    sess[p].flush();
    rej_rx[p].delete();
    rej_first[p] = -1;
    for (int q = 0; q < 8; q++) egress_q[p][q].delete();
    lane_prev_end[p] = 0;
    prev_grant[p] = -1;
    for (int q = 0; q < 8; q++) port_prev_body[p][q] = 0;
    port_last_left[p] = 0;
  end
  aud_rx.delete();
  aud_first = -1;
  message_maps_clear();
  axil.flush();
  software.clear();
  walker_tb_reset();
  feed.flush();
  feed.push(make_update(32'h7200, 64'd5));
  for (int p = 0; p < 8; p++) begin
    msg = make_order(MSG_CANCEL, 8'(p), 0, 0, 32'h7000 + p, 0, 0, 0, client_of(p));
    send(p, msg);
    sess[p].push_report(0, RPT_FILL, 0, 32'h7100 + p, 1);
  end
  axil.write(RegKillSession, 0);
  expect_first_access = 1;
  first_access_done   = 0;
  repeat (7) @(posedge clk);
  #0.3 rst_ni = 1'b1;
endtask

// DIRECTED TESTS
`include "lpw_tb_walker.svh"
`include "lpw_tb_ring.svh"
`include "lpw_tb_order.svh"
`include "lpw_tb_egress.svh"
`include "lpw_tb_directed.svh"
`include "lpw_tb_slots.svh"
`include "lpw_tb_review.svh"
`include "lpw_tb_readback.svh"
`include "lpw_tb_races.svh"
`include "lpw_tb_lane.svh"
`include "lpw_tb_fresh.svh"

task automatic run_test(string name);
  case (name)
    "smoke": begin
      setup_default(4);
      run_random(300, 300, 0, 0);
    end
    "random": begin
      longint messages;
      if (!$value$plusargs("messages=%d", messages)) messages = 4000;
      setup_default(6);
      ring_random_setup();
      feed.malformed_pct = 5;
      run_random(messages, 1000, 1, 1);
      ring_random_report();
    end
    "random_clean": begin
      longint messages;
      if (!$value$plusargs("messages=%d", messages)) messages = 3000;
      setup_default(6);
      ring_random_setup();
      run_random(messages, 1000, 0, 1);
      ring_random_report();
    end
    "throughput": begin
      longint messages;
      if (!$value$plusargs("messages=%d", messages)) messages = 100000;
      setup_default(6);
      run_throughput(messages, 1);
    end
    "throughput_live_pick": begin
      longint messages;
      if (!$value$plusargs("messages=%d", messages)) messages = 100000;
      setup_default(6);
      run_throughput(messages, 0);
    end
    "reset": begin
      setup_default(4);
      run_reset_test();
    end
    default: begin
      bit found;
      run_review_test(name, found);
      if (!found) run_readback_test(name, found);
      if (!found) run_race_test(name, found);
      if (!found) run_lane_test(name, found);
      if (!found) run_fresh_test(name, found);
      if (!found) run_egress_rules_test(name, found);
      if (!found) run_ctrl_rules_test(name, found);
      if (!found) run_directed(name);
    end
  endcase
endtask
