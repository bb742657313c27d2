// OPS OF ONE KEY, POSITION OR SET A FEW SLOTS APART

longint feed_end = -1;  // cycle in which the last beat of a price update was taken

always @(negedge clk) if (ref_tvalid && ref_tready && ref_tlast) feed_end = cycle;

// HELPERS
function automatic longint grant_of(int port, longint seq);
  return grant_seen.exists(key_of(port, seq)) ? grant_seen[key_of(port, seq)] : -1;
endfunction

// Reset between the runs of a case. Message numbers start again from 0 after it, so the maps
// keyed by port and message number are cleared too.
task automatic restart();
  drain();
  @(posedge clk);
  #0.3;
  apply_reset(5);
  dut_reason.delete();
  dut_accept.delete();
  grant_seen.delete();
  cut_abort_seen.delete();
  egress_first_seen.delete();
  egress_done_seen.delete();
  egress_latency_seen.delete();
  wait_start();
  directed_setup(4);
endtask

// A report queued for the given number of cycles after the message that the caller sends once
// lead_wait returns (negative: ahead of it). The lead keeps every offset on both cycle phases.
localparam int RaceLead = 24;

function automatic void report_at(int session, logic [7:0] rpt_type, logic [7:0] rejected_type,
                                  int unsigned token, int unsigned qty, int offset);
  report(session, rpt_type, rejected_type, token, qty, RaceLead + offset);
endfunction

task automatic lead_wait();
  repeat (RaceLead) @(negedge clk);
endtask

task automatic require_hits(string name, int hits[int], int first, int last, int step);
  string missing;
  missing = "";
  for (int k = first; k <= last; k += step)
    if (!hits.exists(k) || hits[k] == 0) missing = {missing, $sformatf(" %0d", k)};
  if (missing != "") error($sformatf("%s: offsets never reached:%s", name, missing));
endtask

function automatic string hits_text(int hits[int]);
  string text;
  text = "";
  foreach (hits[k]) text = {text, $sformatf(" %0d:%0d", k, hits[k])};
  return text;
endfunction

task automatic place_plain(int unsigned id);
  lpw_tb_inst_t inst;
  inst.id = id;
  inst.lot = 1;
  inst.restricted = 0;
  inst.collar_mode = 0;
  inst.collar_ticks = 0;
  inst.collar_frac = 0;
  inst.ref_valid = 1;
  inst.ref_price = 10;
  software.place_instrument(inst);
endtask

// Instruments whose positions for the given account fall in one set
function automatic void same_set_ids(int account, int unsigned from, int count, int set,
                                     ref int unsigned ids[$]);
  for (int unsigned id = from; ids.size() < count; id++) begin
    if ((lpw_model_pos_hash(id, account) & (PosSets - 1)) == set) ids.push_back(id);
  end
endfunction

// BACK-TO-BACK ORDERS ON ONE POSITION, FILL BETWEEN THEM
// Ports 0 and 4 share account 0, whose long limit is 20. A buy of 8 and a sell of 10 rest on the
// position. Buy A of 5 and buy B of 12 are granted n slots apart, and the full fill of the sell is
// swept across both, which moves long down by 10. B passes exactly when the fill is ahead of it.
task automatic test_fill_between_slots();
  int place[int];
  directed_setup(4);
  software.set_limits(0, 64'd1_000_000_000_000, 64'd20, 64'd100_000_000, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
  commit();
  for (int n = 1; n <= 4; n++) begin
    int apart;
    place.delete();
    apart = 0;
    for (int d = -8; d <= 2 * n + 4; d++) begin
      int unsigned ts, tk, ta, tb, tn;
      longint sa, sb, ga, gb, fill_cycle;
      ts = dir_token++;
      tk = dir_token++;
      ta = dir_token++;
      tb = dir_token++;
      tn = dir_token++;
      void'(send_new(0, 0, 1, 0, ts, 100, 10, 50));
      void'(send_new(0, 0, 0, 0, tk, 100, 8, 50));
      drain();

      even_cycle();
      report_at(0, RPT_FILL, 0, ts, 10, d);
      lead_wait();
      sa = send_new(0, 0, 0, 0, ta, 100, 5, 50);
      repeat (2 * n) @(negedge clk);
      sb = send_new(4, 0, 0, 0, tb, 100, 12, 50);
      drain();
      ga = grant_of(0, sa);
      gb = grant_of(4, sb);
      fill_cycle = report_cycle_of(report_end[0]);
      if (gb - ga == 2 * n) apart++;
      if (fill_cycle < ga) place[0]++;
      else if (fill_cycle < gb) place[1]++;
      else place[2]++;
      expect_reason(0, sa, RSN_ACCEPT, 1);
      expect_reason(4, sb, fill_cycle < gb ? RSN_ACCEPT : RSN_POSITION_LIMIT, fill_cycle < gb);
      close_all();

      // a filled buy of 10 brings net back to zero
      void'(send_new(0, 0, 0, 0, tn, 100, 10, 50));
      drain();
      report(0, RPT_FILL, 0, tn, 10, 0);
      drain();
    end
    check_state(4);
    $display(
        "fill between, %0d slots: fill ahead of A %0d, between %0d, behind B %0d, %0d pairs %0d slots apart",
        n, place[0], place[1], place[2], apart, n);
    if (apart == 0) error($sformatf("fill between: no pair granted %0d slots apart", n));
    require_hits($sformatf("fill between, %0d slots", n), place, 0, 2, 1);
  end
endtask

// REPLACE AT OR BELOW THE FILLED QUANTITY RACING A FILL
// Each case is an order, a fill already applied, a fill that races the replace and the replace's
// quantity. The racing fill is swept over the report cycles from 11 before to 11 after the replace's
// grant, so every placement inside the record's forwarding window is taken.
task automatic test_replace_below_filled_slots();
  int order_qty[3] = '{2, 20, 20};
  int prefill[3] = '{0, 4, 4};
  int race_fill[3] = '{1, 6, 6};
  int new_qty[3] = '{1, 8, 10};
  int place[int];
  directed_setup(4);
  for (int c = 0; c < 3; c++) begin
    place.delete();
    for (int d = -18; d <= 10; d++) begin
      int unsigned token;
      longint sr, grant, fill_cycle;
      bit ahead;
      token = dir_token++;
      void'(send_new(0, 0, 0, 0, token, 100, order_qty[c], 50));
      drain();
      if (prefill[c] != 0) begin
        report(0, RPT_FILL, 0, token, prefill[c], 0);
        drain();
      end

      even_cycle();
      report_at(0, RPT_FILL, 0, token, race_fill[c], d);
      lead_wait();
      sr = send_replace(0, 0, 0, token, 100, new_qty[c], 50);
      drain();
      grant = grant_of(0, sr);
      fill_cycle = report_cycle_of(report_end[0]);
      ahead = fill_cycle < grant;
      place[int'(fill_cycle-grant)]++;
      expect_reason(0, sr, ahead ? RSN_REPLACE_BELOW_FILLED : RSN_ACCEPT, !ahead);
      check_state(4);
      if (!ahead) begin
        report(0, (d % 2) ? RPT_REPLACE_ACK : RPT_EXCH_REJECT, (d % 2) ? 0 : MSG_REPLACE, token, 0,
               0);
        drain();
      end
      close_all();
    end
    $display(
        "replace below filled, order %0d filled %0d, fill %0d, replace to %0d: fill report cycle - replace grant%s",
        order_qty[c], prefill[c], race_fill[c], new_qty[c], hits_text(place));
    require_hits("replace below filled", place, -11, 11, 2);
  end
  check_state(4);
endtask

// POSITION FREED AND TAKEN AGAIN WHILE A LATER ORDER OF THE SET IS IN FLIGHT
// Account 0 holds four positions in one set, each with one live order. A cancel ack closes the
// order on way 0's position, which frees it. Y, a new order for a fifth instrument of the set, and
// Z, granted m slots after Y, are in flight around the free. Z trades the freed instrument, Y's
// instrument or one that stays allocated.
task automatic test_position_reuse();
  int unsigned ids[$];
  int unsigned held[4];
  int set;
  int place[int];
  directed_setup(4);
  set = lpw_model_pos_hash(6000, 0) & (PosSets - 1);
  same_set_ids(0, 6000, 5, set, ids);
  foreach (ids[i]) place_plain(ids[i]);
  axil_sync();
  for (int m = 1; m <= 3; m++) begin
    for (int pick = 0; pick < 3; pick++) begin
      int z_index;
      z_index = pick == 0 ? 0 : (pick == 1 ? 4 : 1);
      place.delete();
      for (int d = -8; d <= 2 * m + 4; d++) begin
        int unsigned ty, tz;
        longint sy, sz, gy, gz, free_cycle;
        int where;
        bit y_ok, z_ok;
        for (int i = 0; i < 4; i++) begin
          held[i] = dir_token++;
          void'(send_new(0, 0, 0, 0, held[i], ids[i], 5, 10));
        end
        drain();
        ty = dir_token++;
        tz = dir_token++;

        even_cycle();
        report_at(0, RPT_CANCEL_ACK, 0, held[0], 0, d);
        lead_wait();
        sy = send_new(0, 1, 0, 0, ty, ids[4], 5, 10);
        repeat (2 * m) @(negedge clk);
        sz = send_new(4, 2, 0, 0, tz, ids[z_index], 5, 10);
        drain();
        gy = grant_of(0, sy);
        gz = grant_of(4, sz);
        free_cycle = report_cycle_of(report_end[0]);
        where = free_cycle < gy ? 0 : (free_cycle < gz ? 1 : 2);
        place[where]++;

        // the way goes to the first op behind the free that needs it
        y_ok = where == 0;
        case (z_index)
          0: z_ok = where != 0;
          4: z_ok = where != 2;
          default: z_ok = 1;
        endcase
        expect_reason(0, sy, y_ok ? RSN_ACCEPT : RSN_POSITION_SET_FULL, y_ok);
        expect_reason(4, sz, z_ok ? RSN_ACCEPT : RSN_POSITION_SET_FULL, z_ok);
        check_state(4);
        close_all();
      end
      $display(
          "position reuse, Z %0d slots behind Y on instrument %0d: free ahead of Y %0d, between %0d, behind Z %0d",
          m, ids[z_index], place[0], place[1], place[2]);
      require_hits("position reuse", place, 0, 2, 1);
    end
  end
  check_state(4);
endtask

// CANCEL OR REPLACE ONE TO FIVE SLOTS BEHIND THE NEW ORDER OF ITS KEY
// Port 0's new order N ends on beat 4, so the header behind it fits in its session queue, and
// ports 1 to k send fillers that the arbiter takes ahead of N. This puts the cancel or replace one
// to three slots behind N, and a gap before its first beat puts it further. N is cut on its lane
// and released after its verdict, inside the replace's window. Every run starts from reset. Each
// kind also runs once behind a whole new order.
task automatic test_replace_after_new();
  int fillers[7] = '{3, 2, 1, 0, 0, 0, 0};
  int gaps[7] = '{0, 0, 0, 0, 2, 4, 6};
  int slots[2][int];
  for (int kind = 0; kind < 2; kind++) begin
    for (int setting = 0; setting < 8; setting++) begin
      int unsigned token;
      lpw_tb_msg_t msg;
      longint sn, sr;
      int apart;
      bit whole;
      whole = setting == 7;
      restart();
      token = 32'h90;
      arbiter_after(0);

      even_cycle();
      if (!whole)
        for (int p = 1; p <= fillers[setting]; p++) void'(send_cancel(p, 0, 32'hFFFF_FF00 + p));
      msg = make_order(MSG_NEW, 0, 0, 0, token, 100, 1, 10, client_of(0));
      if (!whole) msg.last_at = 4;
      sn = send_msg(0, msg);
      if (kind == 0) msg = make_order(MSG_REPLACE, 0, 0, 0, token, 100, 2, 10, client_of(0));
      else msg = make_order(MSG_CANCEL, 0, 0, 0, token, 0, 0, 0, client_of(0));
      if (!whole) msg.gaps[0] = gaps[setting];
      sr = send_msg(0, msg);
      drain();
      apart = int'((grant_of(0, sr) - grant_of(0, sn)) / 2);
      slots[kind][apart]++;
      expect_reason(0, sn, RSN_ACCEPT, 1);
      if (kind == 1) expect_reason(0, sr, RSN_ACCEPT, 1);
      else if (apart <= 2) expect_reason(0, sr, RSN_ACCOUNT_UNSETTLED, 0);
      else expect_reason(0, sr, RSN_ACCEPT, 1);
      check_state(4);

      // answer what is still pending
      if (kind == 0 && dut_accept[key_of(0, sr)])
        report(0, RPT_EXCH_REJECT, MSG_REPLACE, token, 0, 0);
      if (kind == 1) report(0, RPT_CANCEL_ACK, 0, token, 0, 0);
      drain();
      close_all();
      expect_records_in_use(0, "replace after new");
      check_state(4);
    end
  end
  $display("replace after new: replaces by slots behind N%s", hits_text(slots[0]));
  $display("replace after new: cancels by slots behind N%s", hits_text(slots[1]));
  require_hits("replace after new, replace", slots[0], 1, 5, 1);
  require_hits("replace after new, cancel", slots[1], 1, 3, 1);
endtask

// DUPLICATE TOKEN ONE TO FIVE SLOTS APART
// Ports 0 and 1 send new orders for token 0x40 of session 0, n slots apart, each pair from reset.
// When the first is rejected for its quantity the key stays free and the second is accepted.
task automatic test_dup_token_slots_apart();
  int apart[int];
  for (int first_ok = 1; first_ok >= 0; first_ok--) begin
    for (int n = 1; n <= 5; n++) begin
      longint s0, s1, gap;
      if (!first_ok && n > 3) continue;
      restart();
      even_cycle();
      s0 = send_new(0, 0, 0, 0, 32'h40, 100, first_ok ? 5 : 0, 10);
      repeat (2 * n) @(negedge clk);
      s1 = send_new(1, 0, 0, 0, 32'h40, 100, 5, 10);
      drain();
      gap = grant_of(1, s1) - grant_of(0, s0);
      if (gap == 2 * n) apart[n]++;
      else error($sformatf("dup token: orders granted %0d cycles apart, wanted %0d", gap, 2 * n));
      expect_reason(0, s0, first_ok ? RSN_ACCEPT : RSN_QTY_ZERO, first_ok);
      expect_reason(1, s1, first_ok ? RSN_DUP_TOKEN : RSN_ACCEPT, !first_ok);
      expect_records_in_use(1, "dup token");
      check_state(4);
      close_all();
      check_state(4);
    end
  end
  require_hits("dup token", apart, 1, 5, 1);
endtask

// LIMIT COMMIT BETWEEN TWO ORDERS OF ONE PORT
// The active credit limit is generous and the shadow holds 1,500. Port 0 sends A (notional 1,000)
// on session 0 and then B on session 1, a new order of 1,000 or a replace that adds 500 to a resting
// order of 500. The commit is written in a cycle swept from before A's grant to past B's.
task automatic test_commit_one_port();
  int old_seen[2], new_seen[2];
  int offsets[int];
  directed_setup(4);
  for (int kind = 0; kind < 2; kind++) begin
    old_seen[kind] = 0;
    new_seen[kind] = 0;
    for (int d = 0; d < 30; d++) begin
      int unsigned resting;
      longint sa, sb;
      resting = dir_token++;
      if (kind == 1) begin
        void'(send_new(0, 1, 0, 0, resting, 100, 5, 100));
        drain();
      end
      software.set_limits(0, 64'd1500, 64'd100_000_000, 64'd100_000_000, 64'sd1 <<< 60,
                          -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
      axil_sync();

      even_cycle();
      sa = send_new(0, 0, 0, 0, dir_token++, 100, 10, 100);
      if (kind == 0) sb = send_new(0, 1, 0, 0, dir_token++, 100, 10, 100);
      else sb = send_replace(0, 1, 0, resting, 100, 10, 100);
      repeat (d) @(negedge clk);
      axil.write(RegCtrl, 1);
      axil_sync();
      drain();
      offsets[int'(last_write_cycle-grant_of(0, sb))]++;
      if (dut_accept[key_of(0, sb)]) old_seen[kind]++;
      else new_seen[kind]++;
      commit_wait();
      check_state(4);
      generous_limits(0);
      commit();
      if (kind == 1 && dut_accept[key_of(0, sb)]) begin
        report(1, RPT_EXCH_REJECT, MSG_REPLACE, resting, 0, 0);
        drain();
      end
      close_all();
    end
    $display("commit between orders of one port, %s: old limits %0d, new limits %0d",
             kind ? "replace" : "new order", old_seen[kind], new_seen[kind]);
    if (old_seen[kind] == 0 || new_seen[kind] == 0)
      error("commit one port: the sweep did not reach both sides");
  end
  $display("commit one port: commit write - grant of B%s", hits_text(offsets));
  check_state(4);
endtask

// FEED UPDATE AROUND THE GRANT OF AN ORDER OF ITS INSTRUMENT
// The collar is 10 ticks and the buy is at 520, so it passes against 515 and fails against 500.
// The update's last beat is swept from 8 cycles before to 4 cycles after the order's grant, moving
// the price up in one pass and down in the other. An update that does not wait is looked up in the
// first odd cycle after its last beat and writes its price four cycles later, so it is seen by
// every order granted from its last beat plus 6.
task automatic test_feed_grant_offsets();
  longint from_price[2] = '{500, 515};
  longint to_price[2] = '{515, 500};
  int offsets[2][int];
  directed_setup(4);
  place_collar_instrument(300, 10, 500);
  for (int dir = 0; dir < 2; dir++) begin
    for (int d = -10; d <= 10; d++) begin
      longint so, grant;
      bit new_price, pass;
      feed_now(300, from_price[dir]);

      // an odd lead starts the update one cycle late, so the order always goes out in an even
      // cycle and the update's last beat takes both cycle phases
      even_cycle();
      if (d < 0) begin
        repeat (-d % 2) @(negedge clk);
        feed.push(make_update(300, to_price[dir]));
        repeat (-d) @(negedge clk);
        so = send_new(0, 0, 0, 0, dir_token++, 300, 1, 520);
      end else begin
        so = send_new(0, 0, 0, 0, dir_token++, 300, 1, 520);
        repeat (d) @(negedge clk);
        feed.push(make_update(300, to_price[dir]));
      end
      drain();
      grant = grant_of(0, so);
      offsets[dir][int'(feed_end-grant)]++;
      new_price = grant >= feed_end + 6;
      pass = (new_price ? to_price[dir] : from_price[dir]) == 515;
      expect_reason(0, so, pass ? RSN_ACCEPT : RSN_COLLAR, pass);
      close_all();
    end
    $display("feed around the grant, price %0d to %0d: last update beat - grant%s",
             from_price[dir], to_price[dir], hits_text(offsets[dir]));
    require_hits("feed around the grant", offsets[dir], -8, 4, 1);
  end
  check_slot(slot_holding(300), "feed around the grant");
  check_feed_events();
  check_state(4);
endtask

// POSITION READBACKS UNDER FULL LOAD
// Full order and report load on two instruments and four accounts, with updates at full rate, so
// every position changes in most slots. Each readback of a position in use must return the
// model's state after every op serialized ahead of the slot it predicts for the readback.
task automatic test_readback_position_load();
  int words, model_table, model_index, specified, compared, moved, unmatched;
  longint skips0, last_cycle, written;
  logic [511:0] data;
  string text;
  pct_new = 50;
  pct_cancel = 25;
  pct_error = 0;
  fill_bg_pct = 150;
  for (int p = 0; p < 8; p++) begin
    sess[p].delay_max = 8;
    sess[p].fill_pct  = 90;
    sess[p].noise_pct = 60;
  end
  setup_default(2);
  feed.rate_pct = 100;
  feed.unknown_pct = 0;
  skips0 = lpw_model_ring_stat(0);
  gen_budget = gen_count + 8000;
  set_traffic(1);
  repeat (1000) @(negedge clk);
  compared = 0;
  moved = 0;
  unmatched = 0;
  words = table_words_of(TBL_POSITION);
  for (int i = 0; i < 60; i++) begin
    int index, live, account, instrument;
    longint long_q, short_q;
    index = $urandom_range(PosSets * 4 - 1);
    for (int k = 0; k < PosSets * 4; k++) begin
      if (lpw_model_position(
              (index + k) % (PosSets * 4), long_q, short_q, live, account, instrument
          )) begin
        index = (index + k) % (PosSets * 4);
        break;
      end
    end
    while (lpw_model_readback_pop(model_table, model_index, last_cycle, specified));
    axil.results.delete();
    axil.write(RegTblSel, TBL_POSITION);
    axil.write(RegTblIndex, index);
    axil.write(RegTblCmd, 1);
    axil_sync();
    written = last_write_cycle;
    axil.poll(RegTblCmd, 32'h8000_0000, 32'h4000_0000);
    for (int w = 0; w < words; w++) axil.read(RegTblData + 16'(4 * w));
    axil_sync();
    data = software.pop_words(words);
    model_table = -1;
    for (int wait_cycles = 0; wait_cycles < 40; wait_cycles++) begin
      if (lpw_model_readback_pop(model_table, model_index, last_cycle, specified)) break;
      model_table = -1;
      @(negedge clk);
    end
    if (model_table != TBL_POSITION || model_index != index) begin
      error($sformatf(
            "position readback %0d: index %0d, the model took %0d of table %0d",
            i,
            index,
            model_index,
            model_table
            ));
      continue;
    end
    text = entry_diff(words, data);
    if (text != "") begin
      int seen[16];
      longint earliest, latest;
      for (int w = 0; w < 16; w++) seen[w] = data[32*w+:32];
      earliest = lpw_model_readback_match(seen, 0);
      latest   = lpw_model_readback_match(seen, 1);
      if (earliest < 0) unmatched++;
      error($sformatf(
            "position readback %0d: index %0d, command in %0d, slot after cycle %0d:%s; the data matches the model's state after cycles %0d to %0d",
            i,
            index,
            written,
            last_cycle,
            text,
            earliest,
            latest
            ));
    end
    compared++;
    if (data[143:0] != 0) moved++;
    repeat ($urandom_range(20)) @(negedge clk);
  end
  set_traffic(0);
  feed.rate_pct = 0;
  drain();
  $display(
      "position readbacks under load: %0d compared, %0d non-zero, %0d matching no state of the model, %0d slots left empty",
      compared, moved, unmatched, lpw_model_ring_stat(0) - skips0);
  if (lpw_model_ring_stat(0) == skips0)
    error("position readbacks: the load never made the arbiter wait");
  if (moved < 30) error("position readbacks: fewer than 30 returned a non-zero entry");
  check_feed_events();
  check_state(NumAccounts < 8 ? NumAccounts : 8);
endtask

// CREDIT OF A REPLACE AFTER A PARTIAL FILL
// Account 1 has a credit limit of 1,080. Each order of 10 at 100 (or -100) is filled 4 and then
// replaced. Credit is reserved on the whole new quantity, so a replace to 12 at 90 takes 1,080 and
// passes, a replace to 13 at 90 takes 1,170 and fails, and a replace to 6 at 100 takes nothing. The
// fill is swept from well ahead of the replace to behind it.
task automatic test_replace_credit_after_fill();
  int side[4] = '{0, 0, 1, 0};
  longint price[4] = '{100, 100, -100, 100};
  int new_qty[4] = '{12, 13, 12, 6};
  longint new_price[4] = '{90, 90, -90, 100};
  bit pass[4] = '{1, 0, 1, 1};
  int place[int];
  directed_setup(4);
  software.set_limits(1, 64'd1080, 64'd100_000_000, 64'd100_000_000, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
  commit();
  for (int c = 0; c < 4; c++) begin
    for (int d = -20; d <= 8; d += 2) begin
      int unsigned token;
      longint sr, grant, fill_cycle;
      token = dir_token++;
      void'(send_new(1, 1, side[c], 0, token, 100, 10, price[c]));
      drain();

      even_cycle();
      if (d == -20) begin
        report(1, RPT_FILL, 0, token, 4, 0);
        drain();
        even_cycle();
        sr = send_replace(1, 1, side[c], token, 100, new_qty[c], new_price[c]);
      end else begin
        report_at(1, RPT_FILL, 0, token, 4, d);
        lead_wait();
        sr = send_replace(1, 1, side[c], token, 100, new_qty[c], new_price[c]);
      end
      drain();
      grant = grant_of(1, sr);
      fill_cycle = report_cycle_of(report_end[1]);
      if (d != -20) place[int'(fill_cycle-grant)]++;
      expect_reason(1, sr, pass[c] ? RSN_ACCEPT : RSN_CREDIT_LIMIT, pass[c]);
      check_state(4);
      if (pass[c]) begin
        report(1, RPT_REPLACE_ACK, 0, token, 0, 0);
        drain();
        check_state(4);
      end
      close_all();
    end
  end
  $display("replace credit after fill: fill report cycle - replace grant%s", hits_text(place));
  require_hits("replace credit after fill", place, -9, 9, 2);
  check_state(4);
endtask

// TWO MISSES INTO A SET WITH ONE FREE WAY, ONE TO FIVE SLOTS APART
// Three positions of account 0 fill three ways of a set. Port 0 (account 0) and then port 1
// (account 1) or port 4 (account 0) send new orders for positions of that set, n slots apart, each
// pair from reset. Port 1's position is another one, so it finds the set full. Port 4's is the one
// port 0 just allocated, so it hits the new way.
task automatic test_two_misses_slots_apart();
  int apart[int];
  for (int same = 0; same < 2; same++) begin
    for (int n = 1; n <= 5; n++) begin
      int unsigned first_id, second_id;
      int unsigned filler[$];
      int set, second_port;
      longint s0, s1, gap;
      restart();
      first_id = 7000;
      set = lpw_model_pos_hash(first_id, 0) & (PosSets - 1);
      second_id = 0;
      for (int unsigned id = 7001; second_id == 0; id++) begin
        if ((lpw_model_pos_hash(id, 1) & (PosSets - 1)) == set) second_id = id;
      end
      same_set_ids(0, 8000, 3, set, filler);
      place_plain(first_id);
      place_plain(second_id);
      foreach (filler[i]) place_plain(filler[i]);
      axil_sync();
      foreach (filler[i]) void'(send_new(0, 0, 0, 0, 32'h0500_0000 + i, filler[i], 5, 10));
      drain();
      second_port = same ? 4 : 1;

      even_cycle();
      s0 = send_new(0, 0, 0, 0, 32'h0510_0000, first_id, 1, 10);
      repeat (2 * n) @(negedge clk);
      s1 = send_new(second_port, 0, 0, 0, 32'h0510_0001, same ? first_id : second_id, 1, 10);
      drain();
      gap = grant_of(second_port, s1) - grant_of(0, s0);
      if (gap == 2 * n) apart[n]++;
      else error($sformatf("two misses: orders granted %0d cycles apart, wanted %0d", gap, 2 * n));
      expect_reason(0, s0, RSN_ACCEPT, 1);
      expect_reason(second_port, s1, same ? RSN_ACCEPT : RSN_POSITION_SET_FULL, same);
      check_state(4);
      close_all();
      check_state(4);
    end
  end
  require_hits("two misses", apart, 1, 5, 1);
endtask

// FILL WHOSE LOOKUP HAS STARTED WHEN A REPLACE OR CANCEL OF ITS KEY IS GRANTED
// Port 0's order is live. The fill is staged at the report arbiter from 6 cycles before to 4 cycles
// after the grant of a replace followed by a cancel, of a replace alone, or of a cancel alone. The
// last two use quantities of 1 and 2, so the fill closes the order when it is ahead of the replace
// or behind the cancel.
task automatic test_fill_behind_replace();
  string kind_name[3] = '{"replace then cancel", "replace", "cancel"};
  int offsets[3][int];
  directed_setup(4);
  for (int kind = 0; kind < 3; kind++) begin
    for (int d = -10; d <= 4; d++) begin
      int unsigned token;
      int qty, fill_qty;
      longint sr, sc, first_grant;
      bit closed;
      token = dir_token++;
      qty = kind == 0 ? 10 : 1;
      fill_qty = kind == 0 ? 3 : 1;
      sr = -1;
      sc = -1;
      void'(send_new(0, 0, 0, 0, token, 100, qty, 10));
      drain();

      even_cycle();
      report_at(0, RPT_FILL, 0, token, fill_qty, d);
      lead_wait();
      if (kind != 2) sr = send_replace(0, 0, 0, token, 100, qty + 1 + (kind == 0), 10);
      if (kind != 1) sc = send_cancel(0, 0, token);
      drain();
      first_grant = kind == 2 ? grant_of(0, sc) : grant_of(0, sr);
      offsets[kind][int'(report_end[0]+2-first_grant)]++;
      // a fill ahead of a replace or cancel closes an order of 1 and frees its key
      closed = kind != 0 && report_cycle_of(report_end[0]) < first_grant;
      if (sr >= 0) expect_reason(0, sr, closed ? RSN_UNKNOWN_TOKEN : RSN_ACCEPT, !closed);
      if (sc >= 0) expect_reason(0, sc, closed ? RSN_UNKNOWN_TOKEN : RSN_ACCEPT, !closed);
      check_state(4);

      if (sr >= 0 && dut_accept[key_of(0, sr)]) report(0, RPT_REPLACE_ACK, 0, token, 0, 0);
      if (sc >= 0 && dut_accept[key_of(0, sc)]) report(0, RPT_CANCEL_ACK, 0, token, 0, 0);
      drain();
      close_all();
      expect_records_in_use(0, "fill behind replace");
    end
    $display("fill behind %s: report staged - grant%s", kind_name[kind], hits_text(offsets[kind]));
    require_hits({"fill behind ", kind_name[kind]}, offsets[kind], -6, 4, 1);
  end
  check_state(4);
endtask

// BUY AND SELL ON ONE POSITION ONE TO FIVE SLOTS APART
// Ports 0 and 4 trade for account 0. With the credit limit at the notional of one order the
// second is rejected, and with it wide open both rest on the position. Every pair runs from reset.
task automatic test_orders_one_position_slots_apart();
  int apart[int];
  for (int tight = 1; tight >= 0; tight--) begin
    for (int n = 1; n <= 5; n++) begin
      longint s0, s1, gap;
      restart();
      if (tight) begin
        software.set_limits(0, 64'd10, 64'd100_000_000, 64'd100_000_000, 64'sd1 <<< 60,
                            -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
        commit();
      end
      even_cycle();
      s0 = send_new(0, 0, 0, 0, 32'hA0, 100, 1, 10);
      repeat (2 * n) @(negedge clk);
      s1 = send_new(4, 0, 1, 0, 32'hA1, 100, 1, 10);
      drain();
      gap = grant_of(4, s1) - grant_of(0, s0);
      if (gap == 2 * n) apart[n]++;
      else
        error($sformatf("one position: orders granted %0d cycles apart, wanted %0d", gap, 2 * n));
      expect_reason(0, s0, RSN_ACCEPT, 1);
      expect_reason(4, s1, tight ? RSN_CREDIT_LIMIT : RSN_ACCEPT, !tight);
      if (lpw_model_credit(0) != (tight ? 10 : 20))
        error($sformatf("one position: the model holds credit used %0d", lpw_model_credit(0)));
      check_state(4);
      close_all();
      check_state(4);
    end
  end
  require_hits("one position", apart, 1, 5, 1);
endtask

// A FILL HELD BEHIND A REPLACE, THEN A STREAM OF REPLACES AND CANCELS OF ITS KEY
// The fill of token 0x70's order (2 lots, port 0) takes the report cycle right after the grant of
// port 0's replace, so it is replayed and then held. Ports 0 to 3 then send replaces and cancels
// of the key. The fill of another order on session 0 right behind it must finish within one
// window of the held fill. With the first replace accepted, the owner's later replaces fail
// REPLACE_PENDING, which ranks ahead of REPLACE_HELD, so the first replace is also sent with
// quantity 0 (QTY_ZERO), which still opens the window, and the owner's replaces behind it must
// show REPLACE_HELD.
task automatic test_hold_replay_bound();
  int placed[2], held[2];
  directed_setup(4);
  for (int accepted = 1; accepted >= 0; accepted--) begin
    int held_before;
    placed[accepted] = 0;
    held_before = count_reason(RSN_REPLACE_HELD);
    for (int d = -6; d <= 4; d++) begin
      int unsigned token, other;
      longint sr, grant, fill_cycle, fill_end, next_end, sent;
      token = 32'h0700_0000 + 32 * accepted + d + 8;
      other = token + 32'h100;
      void'(send_new(0, 0, 0, 0, token, 100, 2, 10));
      void'(send_new(4, 0, 1, 0, other, 100, 10, 10));
      drain();
      sent = sess[0].reports_sent;

      even_cycle();
      report_at(0, RPT_FILL, 0, token, 1, d);
      report_at(0, RPT_FILL, 0, other, 1, d);
      lead_wait();
      sr = send_replace(0, 0, 0, token, 100, accepted ? 3 : 0, 10);
      repeat (2) @(negedge clk);
      for (int i = 0; i < 10; i++) begin
        for (int p = 0; p < 4; p++) begin
          if (p == 0 || (i + p) % 2 == 0) void'(send_replace(p, 0, 0, token, 100, 3, 10));
          else void'(send_cancel(p, 0, token));
        end
      end
      while (sess[0].reports_sent < sent + 1) @(negedge clk);
      fill_end = report_end[0];
      while (sess[0].reports_sent < sent + 2) @(negedge clk);
      next_end = report_end[0];
      if (!strat[1].busy()) error("hold replay: the stream ended before the fills were taken");
      drain();
      grant = grant_of(0, sr);
      fill_cycle = report_cycle_of(fill_end);
      if (fill_cycle == grant + 1) placed[accepted]++;
      expect_reason(0, sr, accepted ? RSN_ACCEPT : RSN_QTY_ZERO, accepted);
      if (next_end > fill_end + 2 + 12 + 8)
        error($sformatf(
              "hold replay: next report %0d cycles after the held fill", next_end - fill_end));
      check_state(4);
      if (accepted) begin
        report(0, RPT_REPLACE_ACK, 0, token, 0, 0);
        drain();
      end
      close_all();
    end
    held[accepted] = count_reason(RSN_REPLACE_HELD) - held_before;
    $display(
        "hold replay, first replace %s: fill in the report cycle after it %0d times, REPLACE_HELD %0d",
        accepted ? "accepted" : "rejected", placed[accepted], held[accepted]);
    if (placed[accepted] == 0)
      error("hold replay: no fill took the report cycle right after the replace");
  end
  if (held[0] == 0) error("hold replay: no REPLACE_HELD behind the rejected replace");
  check_state(4);
endtask

// TWO WRITES OF ONE POSITION BETWEEN A STATE READ AND ITS USE
// Token A rests as a buy of 1. Port 4 sells 1 (granted in G), the full fill of A is swept around
// the report cycle G + 1, and port 0 sends a new order for A's token, a buy of 2, in G + 4. The new
// order is accepted when the fill is ahead of it, since the fill frees the key.
task automatic test_two_writes_one_window();
  int place[int];
  directed_setup(4);
  for (int d = -10; d <= 8; d++) begin
    int unsigned token;
    longint sb, sn, gb, gn, fill_cycle;
    bit freed;
    token = dir_token++;
    void'(send_new(0, 0, 0, 0, token, 100, 1, 10));
    drain();

    even_cycle();
    report_at(0, RPT_FILL, 0, token, 1, d);
    lead_wait();
    sb = send_new(4, 0, 1, 0, dir_token++, 100, 1, 10);
    repeat (4) @(negedge clk);
    sn = send_new(0, 0, 0, 0, token, 100, 2, 10);
    drain();
    gb = grant_of(4, sb);
    gn = grant_of(0, sn);
    fill_cycle = report_cycle_of(report_end[0]);
    if (gn == gb + 4) place[int'(fill_cycle-gb)]++;
    freed = fill_cycle < gn;
    expect_reason(4, sb, RSN_ACCEPT, 1);
    expect_reason(0, sn, freed ? RSN_ACCEPT : RSN_DUP_TOKEN, freed);
    check_state(4);
    close_all();
    // the fill of A left net 1, so a filled sell of 1 clears it
    void'(send_new(4, 0, 1, 0, dir_token, 100, 1, 10));
    drain();
    report(0, RPT_FILL, 0, dir_token++, 1, 0);
    drain();
  end
  $display("two writes one window: fill report cycle - grant of the sell%s", hits_text(place));
  require_hits("two writes one window", place, -3, 5, 2);
  check_state(4);
endtask

// NEW ORDERS OF TWO TOKENS THAT SHARE BOTH INDEX BUCKETS
// Seventeen tokens of session 0 have the same two candidate buckets, which hold sixteen entries.
// With fifteen of them live, new orders of two more tokens one to four slots apart must give one
// accept and one INDEX_FULL, and a cancel of each live order must then find it. With sixteen live,
// a cancel ack frees an entry around the grant of the new order that needs it, which is accepted
// exactly when the free is ahead of it.
task automatic test_index_bucket_slots();
  int unsigned tokens[$];
  int unsigned pair;
  int apart[int], place[int];
  directed_setup(4);
  pair = '1;
  for (int unsigned t = 32'h0E00_0001; tokens.size() < 17; t++) begin
    int unsigned h, p;
    h = lpw_model_token_hash(t, 0);
    p = ((h[27:16] & (IdxBuckets - 1)) << 16) | (h[11:0] & (IdxBuckets - 1));
    if (pair == '1) pair = p;
    if (p == pair) tokens.push_back(t);
  end

  // fifteen live, then two new orders n slots apart
  for (int n = 1; n <= 4; n++) begin
    longint sa, sb;
    for (int i = 0; i < 15; i++) void'(send_new(4 + i % 4, 0, 0, 0, tokens[i], 100, 1, 10));
    drain();
    even_cycle();
    sa = send_new(1, 0, 0, 0, tokens[15], 100, 1, 10);
    repeat (2 * n) @(negedge clk);
    sb = send_new(2, 0, 0, 0, tokens[16], 100, 1, 10);
    drain();
    if (grant_of(2, sb) - grant_of(1, sa) == 2 * n) apart[n]++;
    expect_reason(1, sa, RSN_ACCEPT, 1);
    expect_reason(2, sb, RSN_INDEX_FULL, 0);
    check_state(4);
    for (int i = 0; i < 15; i++) void'(send_cancel(4 + i % 4, 0, tokens[i]));
    void'(send_cancel(1, 0, tokens[15]));
    drain();
    expect_records_in_use(16, "index bucket, every live order cancelled");
    for (int i = 0; i < 16; i++) report(0, RPT_CANCEL_ACK, 0, tokens[i], 0, 0);
    drain();
    expect_records_in_use(0, "index bucket");
  end
  require_hits("index bucket, two new orders", apart, 1, 4, 1);

  // sixteen live, and a free swept around the new order of the seventeenth token
  for (int d = -12; d <= 6; d++) begin
    longint sn, grant, free_cycle;
    bit freed;
    for (int i = 0; i < 16; i++) void'(send_new(4 + i % 4, 0, 0, 0, tokens[i], 100, 1, 10));
    drain();
    even_cycle();
    report_at(0, RPT_CANCEL_ACK, 0, tokens[d&15], 0, d);
    lead_wait();
    sn = send_new(1, 0, 0, 0, tokens[16], 100, 1, 10);
    drain();
    grant = grant_of(1, sn);
    free_cycle = report_cycle_of(report_end[0]);
    place[int'(free_cycle-grant)]++;
    freed = free_cycle < grant;
    expect_reason(1, sn, freed ? RSN_ACCEPT : RSN_INDEX_FULL, freed);
    check_state(4);
    close_all();
    expect_records_in_use(0, "index bucket");
  end
  $display("index bucket: free report cycle - grant of the new order%s", hits_text(place));
  require_hits("index bucket, free around a new order", place, -5, 5, 2);
  check_state(4);
endtask

// RANDOM: NEW ORDERS, CANCELS AND REPLACES IN CONSECUTIVE SLOTS, FEED AT FULL RATE
// Eight ports send bursts of two to six messages in one cycle, so they are granted in consecutive
// slots. New orders draw from four tokens of each of sessions 0 to 3, and cancels and replaces take
// a live order of their own port. Two instruments and four accounts give eight positions. The
// sessions answer within 8 cycles and fill resting orders, and the feed sends an update every two
// cycles.
task automatic test_slot_random();
  int rounds;
  directed_setup(2);
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 1500;
  account_limits(0, 40_000);
  account_limits(1, 100_000);
  account_limits(2, 1_000_000);
  software.set_limits(3, 64'd1_000_000, 64'd60, 64'd60, 64'sd1 <<< 60, -(64'sd1 <<< 60), 1_000_000,
                      1, 1, 8'h7F);
  commit();
  for (int s = 0; s < 4; s++) begin
    sess[s].answer = 1;
    sess[s].delay_max = 8;
    sess[s].fill_pct = 60;
    sess[s].reject_pct = 8;
    sess[s].unsol_pct = 8;
  end
  fill_bg_pct = 250;
  feed.rate_pct = 100;
  feed.unknown_pct = 5;
  feed.price_low = 450;
  feed.price_high = 550;
  feed_on = 1;

  for (int round = 0; round < rounds; round++) begin
    int burst;
    bit used  [8];
    burst = 2 + $urandom_range(4);
    foreach (used[p]) used[p] = 0;
    for (int i = 0; i < burst; i++) begin
      int s, port, pick, instrument, token, side, qty, filled, pending, new_qty;
      bit live;
      longint price;
      s = $urandom_range(3);
      port = $urandom_range(7);
      if (used[port]) continue;
      used[port] = 1;
      pick = $urandom_range(99);
      price = 460 + $urandom_range(80);
      live = lpw_model_live_token_on(port, s, $urandom(), token, side, instrument, qty, filled,
                                     pending);
      if (pick >= 35 && live) begin
        new_qty = filled + 1 + $urandom_range(40);
        if (pick < 75) void'(send_replace(port, s, side, token, instrument, new_qty, price));
        else void'(send_cancel(port, s, token));
      end else begin
        token = 32'h0D00_0000 + 16 * s + $urandom_range(3);
        side = $urandom_range(1);
        instrument = $urandom_range(1) ? 100 : 107;
        new_qty = 1 + $urandom_range(40);
        void'(send_new(port, s, side, 0, token, instrument, new_qty, price));
      end
    end
    repeat ($urandom_range(10)) @(negedge clk);
    if (round % 300 == 299) begin
      feed_on = 0;
      fill_bg_pct = 0;
      drain();
      check_state(4);
      check_feed_events();
      feed_on = 1;
      fill_bg_pct = 250;
    end
  end
  feed_on = 0;
  fill_bg_pct = 0;
  drain();
  check_state(4);
  check_feed_events();
  $display(
      "slot random: %0d accepts, DUP_TOKEN %0d, CANCEL_PENDING %0d, REPLACE_PENDING %0d, REPLACE_HELD %0d, POSITION_LIMIT %0d, CREDIT_LIMIT %0d, prices written %0d",
      lpw_model_reject_count(RSN_ACCEPT), lpw_model_reject_count(RSN_DUP_TOKEN),
      lpw_model_reject_count(RSN_CANCEL_PENDING), lpw_model_reject_count(RSN_REPLACE_PENDING),
      lpw_model_reject_count(RSN_REPLACE_HELD), lpw_model_reject_count(RSN_POSITION_LIMIT),
      lpw_model_reject_count(RSN_CREDIT_LIMIT), lpw_model_ring_stat(1));
  if (lpw_model_reject_count(RSN_DUP_TOKEN) == 0 || lpw_model_reject_count(RSN_POSITION_LIMIT) == 0)
    error("slot random: no DUP_TOKEN or no POSITION_LIMIT seen");
  if (lpw_model_ring_stat(1) < rounds) error("slot random: too few prices written by the feed");
  for (int s = 0; s < 4; s++) sess[s].answer = 0;
  close_all();
  check_state(4);
endtask

// RANDOM: REPORTS AND REPLACES OF ONE KEY IN ADJACENT SLOTS
// Ports 0 to 3 keep orders on sessions 0 to 3. Each round replaces or cancels one live order and
// sends a report for the same token that lands from 6 cycles before to 10 after it: a fill, a
// replace ack or reject, a cancel ack or an unsolicited cancel. The sessions also answer every
// order they receive within 10 cycles.
task automatic test_same_key_random();
  int rounds;
  directed_setup(4);
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 1200;
  for (int s = 0; s < 4; s++) begin
    sess[s].answer = 1;
    sess[s].delay_max = 10;
    sess[s].fill_pct = 30;
    sess[s].reject_pct = 4;
    sess[s].unsol_pct = 4;
  end

  for (int round = 0; round < rounds; round++) begin
    int port, token, session, side, instrument, qty, filled, pending, offset, pick, new_qty;
    int unsigned rpt_qty;
    bit live;
    longint price;
    logic [7:0] rpt_type, rejected_type;
    port = $urandom_range(3);
    session = port;
    price = 10 + $urandom_range(40);
    live = lpw_model_live_token_on(port, session, $urandom(), token, side, instrument, qty, filled,
                                   pending);
    if (!live || $urandom_range(9) < 2) begin
      side = $urandom_range(1);
      new_qty = 2 + $urandom_range(30);
      void'(send_new(port, session, side, 0, next_token++, 100, new_qty, price));
      repeat ($urandom_range(4)) @(negedge clk);
      continue;
    end

    // the report of the same token
    offset = int'($urandom_range(16)) - 6;
    pick = $urandom_range(99);
    rejected_type = 0;
    rpt_qty = 0;
    if (pick < 55) begin
      rpt_type = RPT_FILL;
      rpt_qty  = 1 + $urandom_range(qty > filled ? qty - filled : 1);
    end else if (pick < 67) begin
      rpt_type = RPT_REPLACE_ACK;
    end else if (pick < 79) begin
      rpt_type = RPT_EXCH_REJECT;
      rejected_type = MSG_REPLACE;
    end else if (pick < 91) begin
      rpt_type = RPT_CANCEL_ACK;
    end else begin
      rpt_type = RPT_UNSOL_CANCEL;
    end
    if (offset < 0) begin
      report(session, rpt_type, rejected_type, token, rpt_qty, 0);
      repeat (-offset) @(negedge clk);
    end else begin
      report(session, rpt_type, rejected_type, token, rpt_qty, offset);
    end

    // a replace, at the filled quantity now and then, or a cancel
    pick = $urandom_range(99);
    new_qty = $urandom_range(3) == 0 ? filled : filled + 1 + $urandom_range(20);
    if (pick < 70) begin
      void'(send_replace(port, session, side, token, instrument, new_qty, price));
      if ($urandom_range(3) == 0) void'(send_cancel(port, session, token));
    end else begin
      void'(send_cancel(port, session, token));
    end
    repeat ($urandom_range(8)) @(negedge clk);
    if (round % 200 == 199) begin
      drain();
      check_state(4);
    end
  end
  drain();
  check_state(4);
  $display("same key random: %0d accepts, REPLACE_HELD %0d, REPLACE_BELOW_FILLED %0d",
           lpw_model_reject_count(RSN_ACCEPT), lpw_model_reject_count(RSN_REPLACE_HELD),
           lpw_model_reject_count(RSN_REPLACE_BELOW_FILLED));
  if (lpw_model_reject_count(RSN_REPLACE_HELD) == 0) error("same key random: no REPLACE_HELD seen");
  for (int s = 0; s < 4; s++) sess[s].answer = 0;
  drain();
  close_all();
  check_state(4);
endtask

task automatic run_slot_test(string name, output bit found);
  found = 1;
  case (name)
    "fill_between_slots": test_fill_between_slots();
    "replace_below_filled_slots": test_replace_below_filled_slots();
    "position_reuse": test_position_reuse();
    "replace_after_new": test_replace_after_new();
    "dup_token_slots_apart": test_dup_token_slots_apart();
    "commit_one_port": test_commit_one_port();
    "feed_grant_offsets": test_feed_grant_offsets();
    "readback_position_load": test_readback_position_load();
    "replace_credit_after_fill": test_replace_credit_after_fill();
    "two_misses_slots_apart": test_two_misses_slots_apart();
    "fill_behind_replace": test_fill_behind_replace();
    "orders_one_position_slots_apart": test_orders_one_position_slots_apart();
    "hold_replay_bound": test_hold_replay_bound();
    "two_writes_one_window": test_two_writes_one_window();
    "index_bucket_slots": test_index_bucket_slots();
    "slot_random": test_slot_random();
    "same_key_random": test_same_key_random();
    default: found = 0;
  endcase
endtask
