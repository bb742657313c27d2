// POSITION READBACK BEHIND AN ALLOCATING ORDER

import "DPI-C" function longint lpw_model_last_grant(
  int port,
  output longint seq
);

// Instrument whose position for the account is in a set that no position of the other
// instruments shares for the accounts from first_other on, so the order that allocates it takes
// way 0
function automatic int unsigned lone_set_instrument(int account, int unsigned from,
                                                    int unsigned others[$], int first_other);
  for (int unsigned id = from; id < from + 4096; id++) begin
    int set;
    bit shared;
    set = lpw_model_pos_hash(id, account) & (PosSets - 1);
    shared = 0;
    foreach (others[i]) begin
      for (int a = first_other; a < NumAccounts; a++)
      if ((lpw_model_pos_hash(others[i], a) & (PosSets - 1)) == set) shared = 1;
    end
    if (!shared) return id;
  end
  return 0;
endfunction

task automatic readback_command_q(int words);
  axil.write(RegTblCmd, 1);
  axil.poll(RegTblCmd, 32'h8000_0000, 32'h4000_0000);
  for (int w = 0; w < words; w++) axil.read(RegTblData + 16'(4 * w));
endtask

// Waits for the model's entry of the readback just answered and compares the data with it. The
// position is the serialization point the model gave the readback, -1 when it gave none.
task automatic readback_compare(string name, int index, logic [511:0] data,
                                output longint position);
  int model_table, model_index, specified;
  longint last_cycle;
  string  text;
  position = -1;
  model_table = -1;
  for (int wait_cycles = 0; wait_cycles < 40; wait_cycles++) begin
    if (lpw_model_readback_pop(model_table, model_index, last_cycle, specified)) break;
    model_table = -1;
    @(negedge clk);
  end
  if (model_table != TBL_POSITION || model_index != index) begin
    error($sformatf(
          "%s: index %0d, the model took %0d of table %0d", name, index, model_index, model_table));
    return;
  end
  position = last_cycle + 1;
  text = entry_diff(table_words_of(TBL_POSITION), data);
  if (text != "") error($sformatf("%s: index %0d at position %0d:%s", name, index, position, text));
endtask

task automatic readback_flush();
  int model_table, model_index, specified;
  longint last_cycle;
  while (lpw_model_readback_pop(model_table, model_index, last_cycle, specified));
endtask

// The spec's own expectations of one pair: the first order granted allocates and is accepted, the
// second breaks the short limit with it, and a readback placed between them shows the first alone.
task automatic readback_pair_expect(string name, int port_a, longint sa, int port_b, longint sb,
                                    int unsigned inst, int unsigned qty_first, longint position,
                                    logic [511:0] data);
  longint ga, gb;
  ga = grant_of(port_a, sa);
  gb = grant_of(port_b, sb);
  expect_reason(ga < gb ? port_a : port_b, ga < gb ? sa : sb, RSN_ACCEPT, 1);
  expect_reason(ga < gb ? port_b : port_a, ga < gb ? sb : sa, RSN_POSITION_LIMIT, 0);
  if (position > (ga < gb ? ga : gb) && position < (ga < gb ? gb : ga)) begin
    if (!data[224] || data[191:160] != inst || data[200:192] != 0 || data[63:0] != 0 ||
        data[127:64] != 64'(qty_first) || data[143:128] != 1)
      error($sformatf(
            "%s: readback between the orders reads valid %0d instrument %0d account %0d long %0d short %0d live %0d, expected the first order's short %0d alone",
            name,
            data[224],
            data[191:160],
            data[200:192],
            $signed(
                data[63:0]
            ),
            $signed(
                data[127:64]
            ),
            data[143:128],
            qty_first
            ));
  end
endtask

// Port 0 sells qty_a of a position that is not allocated (A), port 4 of the same account sells
// qty_b of it (B), and a POSITION readback of way 0 is commanded. B's delay and the command's are
// swept, so the readback takes every position around the pair, among them the order position
// right behind A with B granted in the next one. A stale state at B would accept it under the
// short limit, which A's sell of qty_a makes too tight for B.
task automatic readback_alloc_case(int unsigned inst, longint short_limit, int unsigned qty_a,
                                   int unsigned qty_b, longint price);
  int index, exact, between, ahead, behind;
  int place[int];
  string name;
  name = $sformatf("readback behind allocation, short limit %0d", short_limit);
  software.set_limits(0, 64'd1_000_000_000_000, 64'd100_000_000, short_limit, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 32'hFFFF_FFFF, 1, 1, 8'h7F);
  commit();

  // no position is allocated between runs, so A always takes way 0 of its set
  place_plain(inst);
  axil_sync();
  index   = (lpw_model_pos_hash(inst, 0) & (PosSets - 1)) * 4;
  exact   = 0;
  between = 0;
  ahead   = 0;
  behind  = 0;
  for (int b_delay = 0; b_delay <= 6; b_delay++) begin
    for (int cmd_delay = 0; cmd_delay <= 12; cmd_delay++) begin
      longint sa, sb, ga, gb, position;
      logic [511:0] data;
      axil.write(RegTblSel, TBL_POSITION);
      axil.write(RegTblIndex, index);
      axil_sync();
      readback_flush();
      axil.results.delete();

      even_cycle();
      sa = send_new(0, 0, 1, 0, dir_token++, inst, qty_a, price);
      for (int c = 0; c <= 12; c++) begin
        if (c == b_delay) sb = send_new(4, 0, 1, 0, dir_token++, inst, qty_b, price);
        if (c == cmd_delay) readback_command_q(table_words_of(TBL_POSITION));
        @(negedge clk);
      end
      axil_sync();
      data = software.pop_words(table_words_of(TBL_POSITION));
      readback_compare(name, index, data, position);
      drain();
      ga = grant_of(0, sa);
      gb = grant_of(4, sb);
      readback_pair_expect(name, 0, sa, 4, sb, inst, ga < gb ? qty_a : qty_b, position, data);
      if (position >= 0) begin
        place[int'(position-ga)]++;
        if (position == ga + 2 && gb == ga + 4) exact++;
        if (position < (ga < gb ? ga : gb)) ahead++;
        else if (position < (ga < gb ? gb : ga)) between++;
        else behind++;
      end
      close_all();
      if (lpw_model_find_position(0, inst) >= 0)
        error($sformatf("%s: the position stays allocated after its orders closed", name));
    end
  end
  $display("%s: readback ahead %0d, between %0d, behind %0d, right behind A with B next %0d", name,
           ahead, between, behind, exact);
  $display("%s: readback position - grant of A%s", name, hits_text(place));
  if (exact == 0) error($sformatf("%s: the readback never took the position right behind A", name));
  if (ahead == 0 || behind == 0) error($sformatf("%s: the sweep missed a side of the pair", name));
  check_state(4);
endtask

task automatic test_readback_alloc();
  directed_setup(4);
  readback_alloc_case(300, 64'd10, 4, 7, 10);
  readback_alloc_case(301, 64'd2_147_483_648, 4, 2_147_483_645, 1);
endtask

// The same pair under full header and report load. Ports 2 to 7 send random traffic on sessions
// 0 to 6 for accounts 1 to 3 with the feed at full rate, and the sessions answer with fills and
// noise. Ports 0 and 1 keep a header staged with fillers for session 9, which take a slot and no
// lane, and then send A and B for session 7, which port 1 maps to account 0 and which no other
// traffic uses. The command is written a swept number of cycles after the grant of the filler
// ahead of A, so the empty slot the arbiter leaves for it falls at every distance from A, among
// them the slot between A and B.
task automatic test_readback_alloc_load();
  int unsigned others[$];
  int unsigned inst;
  int index, exact, between, rounds;
  int place[int];
  longint skips0;
  string name;
  name = "readback behind allocation under load";
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 64;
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
  sessions_used = 7;
  sess[7].answer = 0;
  sess[7].noise_pct = 0;
  software.set_session(1, 7, 1, 0);
  for (int s = 0; s < 7; s++) software.set_session(4, s, 1, 1);  // account 0 trades only A and B
  software.set_limits(0, 64'd1_000_000_000_000, 64'd100_000_000, 64'd10, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
  commit();
  foreach (software.inst_ids[i]) others.push_back(software.inst_ids[i]);
  inst = lone_set_instrument(0, 300, others, 1);
  if (inst == 0) begin
    error($sformatf("%s: no instrument with a set of its own", name));
    return;
  end
  place_plain(inst);
  axil_sync();
  void'(software.inst_ids.pop_back());  // kept out of the random traffic
  index = (lpw_model_pos_hash(inst, 0) & (PosSets - 1)) * 4;
  axil.write(RegTblSel, TBL_POSITION);
  axil.write(RegTblIndex, index);
  axil_sync();

  feed.rate_pct = 100;
  feed.unknown_pct = 0;
  feed_on = 1;
  gen_budget = gen_count + 1_000_000;
  for (int p = 2; p < 8; p++) gen_on[p] = 1;
  repeat (600) @(negedge clk);
  skips0  = lpw_model_ring_stat(0);
  exact   = 0;
  between = 0;
  for (int round = 0; round < rounds; round++) begin
    longint sa, sb, ga, gb, g0, seq, position, limit;
    int unsigned ta, tb;
    logic [511:0] data;
    for (int k = 0; k < 3; k++) begin
      void'(send_msg(
          0, make_order(MSG_CANCEL, 8'd9, 0, 0, 32'h7E00_0000 + k, 0, 0, 0, client_of(0))
      ));
      void'(send_msg(
          1, make_order(MSG_CANCEL, 8'd9, 0, 0, 32'h7E10_0000 + k, 0, 0, 0, client_of(1))
      ));
    end
    ta = dir_token++;
    tb = dir_token++;
    sa = send_new(0, 7, 1, 0, ta, inst, 4, 10);
    sb = send_new(1, 7, 1, 0, tb, inst, 7, 10);

    g0 = -1;
    for (limit = 0; limit < 3000; limit++) begin
      g0 = lpw_model_last_grant(0, seq);
      if (g0 >= 0 && seq == sa - 1) break;
      g0 = -1;
      @(negedge clk);
    end
    if (g0 < 0) begin
      error($sformatf("%s, round %0d: the filler ahead of A was never granted", name, round));
      break;
    end
    repeat (round % 16) @(negedge clk);
    readback_flush();
    axil.results.delete();
    readback_command_q(table_words_of(TBL_POSITION));
    axil_sync();
    data = software.pop_words(table_words_of(TBL_POSITION));
    readback_compare($sformatf("%s, round %0d", name, round), index, data, position);

    for (
        limit = 0;
        limit < 3000 && !(dut_reason.exists(key_of(0, sa)) && dut_reason.exists(key_of(1, sb)));
        limit++
    )
    @(negedge clk);
    ga = grant_of(0, sa);
    gb = grant_of(1, sb);
    if (ga < 0 || gb < 0) begin
      error($sformatf("%s, round %0d: no verdict for A or B", name, round));
      break;
    end
    readback_pair_expect($sformatf("%s, round %0d", name, round), 0, sa, 1, sb, inst,
                         ga < gb ? 4 : 7, position, data);
    if (position >= 0) place[int'(position-ga)]++;
    if (position == ga + 2 && gb == ga + 4) exact++;
    if (position > (ga < gb ? ga : gb) && position < (ga < gb ? gb : ga)) between++;

    if (dut_accept[key_of(0, sa)]) report(7, RPT_CANCEL_ACK, 0, ta, 0, 0);
    if (dut_accept[key_of(1, sb)]) report(7, RPT_CANCEL_ACK, 0, tb, 0, 0);
    for (limit = 0; limit < 3000 && lpw_model_find_position(0, inst) >= 0; limit++) @(negedge clk);
    if (lpw_model_find_position(0, inst) >= 0) begin
      error($sformatf(
            "%s, round %0d: the position stays allocated after its cancel ack", name, round));
      break;
    end
  end
  set_traffic(0);
  feed.rate_pct = 0;
  drain();
  $display(
      "%s: %0d rounds, readback between A and B %0d, right behind A with B next %0d, %0d slots left empty",
      name, rounds, between, exact, lpw_model_ring_stat(0) - skips0);
  $display("%s: readback position - grant of A%s", name, hits_text(place));
  if (exact == 0) error($sformatf("%s: the readback never took the position right behind A", name));
  if (lpw_model_ring_stat(0) == skips0)
    error($sformatf("%s: the load never made the arbiter wait", name));
  check_state(NumAccounts < 8 ? NumAccounts : 8);
endtask

// RECORD AND POSITION READBACK THROUGH AN ORDER'S LIFE
// Quiet readbacks, each compared with the model: a new order, whose new terms equal its current
// ones, an accepted replace, its ack, an exchange reject of a second replace, a close by a fill
// while a cancel is pending and a close by an unsolicited cancel while a replace is pending (state
// 2, both terms (F, 0), walker entry zero), the pointer once freed, and a position way before and
// after its only order is cancelled, when it must read as zero in every bit.
import "DPI-C" function int lpw_model_record_ptr(
  int session,
  int token
);

task automatic model_readback(string name, int table_id, int index, output logic [511:0] data);
  int model_table, model_index, specified, words;
  longint last_cycle;
  string text;
  readback_flush();
  words = table_words_of(table_id);
  axil.results.delete();
  axil.write(RegTblSel, table_id);
  axil.write(RegTblIndex, index);
  readback_command_q(words);
  axil_sync();
  data = software.pop_words(words);
  model_table = -1;
  for (int wait_cycles = 0; wait_cycles < 40; wait_cycles++) begin
    if (lpw_model_readback_pop(model_table, model_index, last_cycle, specified)) break;
    model_table = -1;
    @(negedge clk);
  end
  if (model_table != table_id || model_index != index) begin
    error($sformatf("%s: table %0d index %0d, the model took %0d of table %0d", name, table_id,
                    index, model_index, model_table));
    return;
  end
  text = entry_diff(words, data);
  if (text != "") error($sformatf("%s: table %0d index %0d:%s", name, table_id, index, text));
endtask

task automatic record_state_check(string name, int ptr, int state);
  logic [511:0] data;
  model_readback(name, TBL_RECORD, ptr, data);
  if (data[322:321] != 2'(state))
    error($sformatf("%s: record %0d reads state %0d, expected %0d", name, ptr, data[322:321],
                    state));
  if (state != 0 && !data[320] && (data[126:95] != data[221:190] || data[94:32] != data[189:127]))
    error($sformatf("%s: record %0d without a replace pending reads new terms (%0d, %0d), terms (%0d, %0d)",
                    name, ptr, data[126:95], data[94:32], data[221:190], data[189:127]));
  if (state == 2 && data[365:352] != '0)
    error($sformatf("%s: closed record %0d reads walker entry %h", name, ptr, data[365:352]));
endtask

task automatic test_readback_record_states();
  int unsigned first, second, third;
  int ptr, ptr_third, position;
  logic [511:0] data;
  directed_setup(4);

  // new order, replace, ack, rejected replace
  first = dir_token++;
  void'(send_new(0, 0, 0, 0, first, 100, 50, 10));
  drain();
  ptr = lpw_model_record_ptr(0, int'(first));
  if (ptr < 0) error("record states: the first order is not live in the model");
  record_state_check("record states, new order", ptr, 1);
  void'(send_replace(0, 0, 0, first, 100, 70, 12));
  drain();
  record_state_check("record states, replace pending", ptr, 1);
  report(0, RPT_REPLACE_ACK, 0, first, 0, 0);
  drain();
  record_state_check("record states, replace acked", ptr, 1);
  void'(send_replace(0, 0, 0, first, 100, 60, 9));
  drain();
  report(0, RPT_EXCH_REJECT, MSG_REPLACE, first, 0, 0);
  drain();
  record_state_check("record states, replace rejected", ptr, 1);

  // closed by fills with a cancel pending, then freed by the cancel ack
  report(0, RPT_FILL, 0, first, 10, 0);
  void'(send_cancel(0, 0, first));
  drain();
  report(0, RPT_FILL, 0, first, 60, 0);
  drain();
  record_state_check("record states, closed with a cancel pending", ptr, 2);
  report(0, RPT_CANCEL_ACK, 0, first, 0, 0);
  drain();
  record_state_check("record states, freed", ptr, 0);

  // closed by an unsolicited cancel with a replace pending, then freed by the replace ack
  third = dir_token++;
  void'(send_new(2, 2, 1, 0, third, 114, 20, 10));
  drain();
  ptr_third = lpw_model_record_ptr(2, int'(third));
  void'(send_replace(2, 2, 1, third, 114, 30, 10));
  drain();
  report(2, RPT_UNSOL_CANCEL, 0, third, 0, 0);
  drain();
  record_state_check("record states, closed with a replace pending", ptr_third, 2);
  report(2, RPT_REPLACE_ACK, 0, third, 0, 0);
  drain();
  record_state_check("record states, freed after the replace ack", ptr_third, 0);

  // a position way before and after its only order ends
  second = dir_token++;
  void'(send_new(1, 1, 0, 0, second, 107, 5, 10));
  drain();
  position = lpw_model_find_position(1, 107);
  if (position < 0) error("record states: the second order has no position in the model");
  model_readback("record states, position in use", TBL_POSITION, position, data);
  void'(send_cancel(1, 1, second));
  drain();
  report(1, RPT_CANCEL_ACK, 0, second, 0, 0);
  drain();
  model_readback("record states, position freed", TBL_POSITION, position, data);
  if (data[255:0] != '0)
    error($sformatf("record states: free way %0d reads %h", position, data[255:0]));
  check_state(4);
  close_all();
  check_state(4);
endtask

task automatic run_readback_test(string name, output bit found);
  found = 1;
  case (name)
    "readback_alloc": test_readback_alloc();
    "readback_alloc_load": test_readback_alloc_load();
    "readback_record_states": test_readback_record_states();
    default: found = 0;
  endcase
endtask
