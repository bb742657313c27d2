// RESET IN MID-TRANSFER

// Cycles of the init sweep, the depth of the deepest swept table
function automatic int sweep_cycles();
  int depth;
  depth = NumRecords / 8;
  if (NumAccounts > depth) depth = NumAccounts;
  if (InstBuckets > depth) depth = InstBuckets;
  if (PosSets > depth) depth = PosSets;
  if (IdxBuckets > depth) depth = IdxBuckets;
  return depth;
endfunction

bit reset_watch = 0;  // cycle 0 after the next reset is still to be checked
bit reset_read_first = 0;  // the control port is offered a read in cycle 0, not a write
longint reset_release = 0;  // cycle in which rst_ni rose
longint reset_verdicts = 0;  // verdicts seen before the reset

// Cycle 0 must begin exactly one sweep after the synchronized release, and every input port must
// take the access it was offered from reset on.
always @(negedge clk) begin
  if (reset_watch && rst_ni) begin
    #0.1;
    if (lpw_model_started()) begin
      reset_watch = 0;
      if (start_cycle != reset_release + sweep_cycles() + 2)
        error($sformatf(
              "reset: the ports first accept %0d cycles after rst_ni rose, expected %0d (sweep of %0d)",
              start_cycle - reset_release,
              sweep_cycles() + 2,
              sweep_cycles()
              ));
      if (strat_tvalid != 8'hFF || rpt_tvalid != 8'hFF || !ref_tvalid)
        error($sformatf(
              "reset: cycle 0 offers strategy %b, report %b, feed %0d, expected all",
              strat_tvalid,
              rpt_tvalid,
              ref_tvalid
              ));
      if (reset_read_first && !(axil_arvalid && axil_arready))
        error($sformatf(
              "reset: read offered from reset on not accepted in cycle 0 (arvalid %0d arready %0d)",
              axil_arvalid,
              axil_arready
              ));
    end
  end
end

// Asserts rst_ni between clock edges and checks that every valid and ready has fallen before the
// next edge.
task automatic reset_assert(string where);
  @(posedge clk);
  #0.3;
  rst_ni = 1'b0;
  #0.2;
  if (sess_tvalid != 0 || rej_tvalid != 0 || aud_tvalid || strat_tready != 0 || rpt_tready != 0 ||
      ref_tready || axil_awready || axil_wready || axil_arready || axil_bvalid || axil_rvalid)
    error($sformatf(
          "%s: outputs still high after rst_ni fell (session valid %b, reject valid %b, audit valid %0d, strategy ready %b, report ready %b, feed ready %0d, control %b)",
          where,
          sess_tvalid,
          rej_tvalid,
          aud_tvalid,
          strat_tready,
          rpt_tready,
          ref_tready,
          {
            axil_awready, axil_wready, axil_arready, axil_bvalid, axil_rvalid
          }
          ));
endtask

// Holds the reset for some cycles with an access queued on every input port, then releases it.
// Ports 0 to 3 send new orders, which find every session disabled, ports 4 to 7 cancels of
// tokens that are not live, and each session a report of another kind for an unknown token
// (session 6 a malformed one). The feed offers an update for an unknown instrument and the
// control port a write of AUDIT_HIGH or a read of STATUS.
task automatic reset_release_offer(int hold, bit read_first);
  in_reset = 1;
  lpw_model_reset();
  set_traffic(0);
  for (int p = 0; p < 8; p++) begin
    strat[p].flush();
    sess[p].flush();
    sess[p].gap_pct   = 0;
    sess[p].ready_pct = 100;
    rej_rx[p].delete();
    rej_first[p] = -1;
    rej_ready_pct[p] = 100;
    for (int q = 0; q < 8; q++) egress_q[p][q].delete();
    lane_prev_end[p] = 0;
    prev_grant[p] = -1;
    for (int q = 0; q < 8; q++) begin
      port_prev_body[p][q] = 0;
      queue_history_clear(p, q);
    end
    lane_prev_cut[p]  = 0;
    port_last_left[p] = 0;
  end
  first_beat_wait.delete();
  aud_rx.delete();
  aud_first = -1;
  aud_ready_pct = 100;
  message_maps_clear();
  axil.flush();
  axil.bready_pct = 100;
  software.clear();
  walker_tb_reset();
  avoid_killed = 0;
  feed.flush();

  // accesses offered from reset on
  feed.push(make_update(32'h7E00_0001, 64'd77));
  for (int p = 0; p < 8; p++) begin
    if (p < 4) send(p, make_order(MSG_NEW, 8'(p), 0, 0, 32'h7D00 + p, 100, 5, 10, client_of(p)));
    else send(p, make_order(MSG_CANCEL, 8'(p), 0, 0, 32'h7D00 + p, 0, 0, 0, client_of(p)));
  end
  sess[0].push_report(0, RPT_FILL, 0, 32'h7C00, 3);
  sess[1].push_report(0, RPT_CANCEL_ACK, 0, 32'h7C01, 0);
  sess[2].push_report(0, RPT_REPLACE_ACK, 0, 32'h7C02, 0);
  sess[3].push_report(0, RPT_EXCH_REJECT, MSG_NEW, 32'h7C03, 0);
  sess[4].push_report(0, RPT_UNSOL_CANCEL, 0, 32'h7C04, 0);
  sess[5].push_report(0, RPT_EXCH_REJECT, MSG_CANCEL, 32'h7C05, 0);
  sess[6].push_report(0, RPT_FILL, 0, 32'h7C06, 1);
  sess[6].pending[0].beats[0][15:8] = 8'd2;
  sess[7].push_report(0, RPT_FILL, 0, 32'h7C07, 2);
  if (read_first) axil.read(RegStatus);
  else axil.write(RegAuditHigh, 24);
  expect_first_access = !read_first;
  first_access_done = 0;
  reset_read_first = read_first;
  reset_watch = 1;
  reset_verdicts = verdicts_seen;

  repeat (hold) @(posedge clk);
  #0.3 rst_ni = 1'b1;
  reset_release = cycle;
endtask

// Registers and every small table against the model once the first accesses have settled. The
// sweep clears the tables and a reset clears every register, so all of them read as the model's
// state after those accesses.
task automatic reset_check_state(string where);
  int regs[$];
  int tables[$];
  int indices[$];
  int value;
  logic [511:0] data;
  string text;
  regs = '{
      RegId,
      RegVersion,
      RegStatus,
      RegKillGlobal,
      RegKillSession,
      RegAuditHigh,
      RegStallLimit,
      RegLiveOrders,
      RegFreePointers,
      RegWalkerStatus,
      RegWalkerPasses,
      RegWalkerCancels,
      RegTblSel,
      RegTblIndex,
      RegTblCmd
  };
  for (int w = 0; w < 16; w++) regs.push_back(RegTblData + 4 * w);
  for (int r = 0; r < NumReasons; r++) regs.push_back(RegRejectCount + 4 * r);
  for (int e = 0; e < 17; e++) regs.push_back(RegEventCount + 4 * e);
  for (int a = 0; a < NumAccounts && a < 8; a++) regs.push_back(RegMode + 4 * a);
  axil.results.delete();
  foreach (regs[i]) axil.read(16'(regs[i]));
  axil_sync();
  foreach (regs[i]) begin
    logic [31:0] seen;
    seen = software.pop_words(1);
    if (!lpw_model_reg_value(regs[i], value)) continue;
    if (seen != 32'(value))
      error($sformatf("%s: register %h reads %h, expected %h", where, regs[i], seen, value));
  end

  for (int s = 0; s < 4 * InstBuckets; s++) begin
    tables.push_back(TBL_INSTRUMENT);
    indices.push_back(s);
    tables.push_back(TBL_REFPRICE);
    indices.push_back(s);
  end
  for (int i = 0; i < 64; i++) begin
    tables.push_back(TBL_SESSION_CFG);
    indices.push_back(i);
  end
  for (int a = 0; a < NumAccounts && a < 8; a++) begin
    tables.push_back(TBL_ACCOUNT_LIM);
    indices.push_back(a);
    tables.push_back(TBL_ACCOUNT_ST);
    indices.push_back(a);
    tables.push_back(TBL_MODE);
    indices.push_back(a);
  end
  for (int s = 0; s < 8; s++) begin
    tables.push_back(TBL_SESSION_RATE);
    indices.push_back(s);
    tables.push_back(TblSessionSt);
    indices.push_back(s);
  end
  tables.push_back(TBL_FIRM_LIM);
  indices.push_back(0);
  tables.push_back(TBL_FIRM_ST);
  indices.push_back(0);
  for (int i = 0; i < PosSets * 4 && i < 64; i++) begin
    tables.push_back(TBL_POSITION);
    indices.push_back(i);
  end
  for (int r = 0; r < 48 && r < NumRecords; r++) begin
    tables.push_back(TBL_RECORD);
    indices.push_back(r);
  end
  axil.results.delete();
  foreach (tables[i]) software.tbl_read_q(tables[i], indices[i], table_words_of(tables[i]));
  axil_sync();
  foreach (tables[i]) begin
    data = software.pop_words(table_words_of(tables[i]));
    void'(lpw_model_table_expect(tables[i], indices[i]));
    text = entry_diff(table_words_of(tables[i]), data);
    if (text != "")
      error($sformatf("%s: table %0d entry %0d:%s", where, tables[i], indices[i], text));
  end
endtask

// State that a reset must clear: placed instruments, a bank flipped by a commit, rate buckets
// moved, modes and registers away from their reset values, and live orders with positions.
task automatic reset_prepare();
  setup_default(6);
  ring_random_setup();
  commit();
  software.set_mode(1, MODE_MONITOR);
  software.set_mode(2, MODE_DRAIN);
  axil.write(RegAuditHigh, 20);
  axil.write(RegStallLimit, 900);
  axil_sync();
  pct_new = 70;
  pct_cancel = 10;
  pct_error = 8;
  gap_pct = 10;
  fill_bg_pct = 10;
  for (int p = 0; p < 8; p++) begin
    sess[p].delay_max = 40;
    sess[p].noise_pct = 3;
  end
  gen_budget = gen_count + 100000;
  set_traffic(1);
  repeat (1500) @(negedge clk);
endtask

// After the reset: the first accesses against the model, every register and small table, then
// random traffic checked against the model.
task automatic reset_after(string where);
  logic [31:0] status;
  int value;
  while (!lpw_model_started()) @(negedge clk);
  repeat (2) @(negedge clk);
  if (reset_watch) error($sformatf("%s: cycle 0 after the reset was not checked", where));
  if (!reset_read_first && !first_access_done)
    error($sformatf("%s: the write offered in cycle 0 was not checked", where));
  drain();
  if (reset_read_first) begin
    status = axil.results.size() != 0 ? axil.results.pop_front() : 32'hDEAD_BEEF;
    if (!lpw_model_reg_value(RegStatus, value) || status != 32'(value))
      error($sformatf("%s: STATUS read in cycle 0 returned %h, expected %h", where, status, value));
  end
  if (verdicts_seen - reset_verdicts != 8)
    error(
        $sformatf(
        "%s: %0d verdicts for the eight messages of cycle 0", where, verdicts_seen - reset_verdicts
        ));
  reset_check_state(where);
  check_feed_events();

  setup_default(6);
  ring_random_setup();
  run_random(600, 600, 1, 1);
endtask

// One reset while a strategy port is part-way through a header and another part-way through a
// tail, with the other ports sending random traffic.
task automatic test_reset_strategy();
  lpw_tb_msg_t msg;
  int waited;
  reset_prepare();
  gen_on[3] = 0;
  gen_on[5] = 0;
  while (strat[3].busy() || strat[5].busy()) @(negedge clk);
  msg = make_order(MSG_NEW, 2, 0, 0, 32'h7A00_0001, software.inst_ids[0], 5, 10, client_of(3));
  msg.stall = 1;
  msg.stall_at = 1;
  send(3, msg);
  msg = make_order(MSG_NEW, 4, 0, 0, 32'h7A00_0002, software.inst_ids[0], 5, 10, client_of(5));
  msg.stall = 1;
  msg.stall_at = 5;
  send(5, msg);
  waited = 0;
  while (!(strat[3].stalled() && strat[5].stalled()) && waited < 2000) begin
    @(negedge clk);
    waited++;
  end
  if (!strat[3].stalled() || !strat[5].stalled())
    error("reset strategy: the ports did not stop part-way through their messages");
  reset_assert("reset strategy");
  reset_release_offer(3, 0);
  reset_after("reset strategy");
endtask

// One reset while session 2 is part-way through a report.
task automatic test_reset_report();
  int waited;
  reset_prepare();
  waited = 0;
  while (!(sess[2].rpt_active && sess[2].rpt_valid && (sess[2].rpt_beat == 1 || sess[2].rpt_beat == 2))
         && waited < 4000) begin
    if (!sess[2].busy()) sess[2].push_report(cycle, RPT_FILL, 0, 32'h7B00_0000 + waited, 1);
    @(negedge clk);
    waited++;
  end
  sess[2].gap_pct = 100;
  waited = 0;
  while (sess[2].rpt_valid && waited < 200) begin
    @(negedge clk);
    waited++;
  end
  if (!sess[2].rpt_active || sess[2].rpt_valid || sess[2].rpt_beat < 2 || sess[2].rpt_beat > 3)
    error("reset report: session 2 did not stop part-way through a report");
  reset_assert("reset report");
  reset_release_offer(5, 1);
  reset_after("reset report");
endtask

// One reset between the two beats of a reference price update.
task automatic test_reset_feed();
  lpw_tb_msg_t msg;
  int waited;
  reset_prepare();
  feed_on = 0;
  while (feed.busy()) @(negedge clk);
  msg = make_update(software.inst_ids[1], 64'd640);
  msg.gaps[1] = 1000;
  feed.push(msg);
  waited = 0;
  while (!(feed.active && feed.beat == 1) && waited < 200) begin
    @(negedge clk);
    waited++;
  end
  repeat (4) @(negedge clk);
  if (!(feed.active && feed.beat == 1 && !ref_tvalid))
    error("reset feed: the update did not stop after its first beat");
  reset_assert("reset feed");
  reset_release_offer(4, 0);
  reset_after("reset feed");
endtask

// One reset between the two beats of an audit record.
task automatic test_reset_audit();
  int waited;
  reset_prepare();
  aud_ready_pct = 40;
  waited = 0;
  do begin
    @(negedge clk);
    #0.1;
    waited++;
  end while (aud_rx.size() != 1 && waited < 4000);
  if (aud_rx.size() != 1) error("reset audit: no record was part-way out");
  reset_assert("reset audit");
  reset_release_offer(6, 1);
  reset_after("reset audit");
endtask

// One reset between the two beats of a reject.
task automatic test_reset_reject();
  int waited, part_way;
  reset_prepare();
  pct_error = 40;
  for (int p = 0; p < 8; p++) rej_ready_pct[p] = 40;
  waited   = 0;
  part_way = -1;
  while (part_way < 0 && waited < 4000) begin
    @(negedge clk);
    #0.1;
    waited++;
    for (int p = 0; p < 8; p++) if (rej_rx[p].size() == 1) part_way = p;
  end
  if (part_way < 0) error("reset reject: no reject was part-way out");
  else $display("reset reject: port %0d has sent the first beat of a reject", part_way);
  reset_assert("reset reject");
  reset_release_offer(7, 0);
  reset_after("reset reject");
endtask

// One reset for each kind of control access in flight: a write whose response is not taken, a
// read whose data is not taken, a commit whose bank copy runs, and a readback command that is busy.
task automatic test_reset_control();
  int waited;
  for (int round = 0; round < 4; round++) begin
    string where;
    where = $sformatf("reset control %0d", round);
    reset_prepare();
    case (round)
      0: begin
        axil.bready_pct = 0;
        axil.write(RegAuditHigh, 30);
        waited = 0;
        while (!(axil.state == 2 && axil_bvalid) && waited < 200) begin
          @(negedge clk);
          waited++;
        end
        repeat (3) @(negedge clk);
        if (!(axil.state == 2 && axil_bvalid))
          error($sformatf("%s: no write response waiting", where));
      end
      1: begin
        axil.bready_pct = 0;
        axil.read(RegLiveOrders);
        waited = 0;
        while (!(axil.state == 4 && axil_rvalid) && waited < 200) begin
          @(negedge clk);
          waited++;
        end
        repeat (3) @(negedge clk);
        if (!(axil.state == 4 && axil_rvalid)) error($sformatf("%s: no read data waiting", where));
      end
      2: begin
        software.set_session(0, 0, 0, 3);
        axil.write(RegCtrl, 1);
        axil_sync();
        repeat (14) @(negedge clk);
      end
      default: begin
        axil.write(RegTblSel, TBL_ACCOUNT_ST);
        axil.write(RegTblIndex, 1);
        axil.write(RegTblCmd, 1);
        axil_sync();
      end
    endcase
    reset_assert(where);
    reset_release_offer(2 + round, round[0] == 0);
    reset_after(where);
  end
endtask

task automatic run_reset_test_named(string name, output bit found);
  found = 1;
  case (name)
    "reset_strategy": test_reset_strategy();
    "reset_report": test_reset_report();
    "reset_feed": test_reset_feed();
    "reset_audit": test_reset_audit();
    "reset_reject": test_reset_reject();
    "reset_control": test_reset_control();
    default: found = 0;
  endcase
endtask
