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
    placed = report_grant_of(report_end[0]) + 2;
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

task automatic run_review_test(string name, output bit found);
  found = 1;
  case (name)
    "reset_inflight_reuse": test_reset_inflight_reuse();
    "report_before_insert": test_report_before_insert();
    default: found = 0;
  endcase
endtask
