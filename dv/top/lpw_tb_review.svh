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

task automatic run_review_test(string name, output bit found);
  found = 1;
  case (name)
    "reset_inflight_reuse": test_reset_inflight_reuse();
    default: found = 0;
  endcase
endtask
