// CONTROL, AUDIT AND CHECK RULES

localparam int CopyEntries = NumAccounts > 64 ? NumAccounts : 64;
localparam int CopyStart = 9;  // C = E + 9
localparam int CopyTail = 4;  // done in C + 2L + 4

// VERDICT RECORDS BY PORT AND TOKEN
// Kept while a test asks for them, so that it can compare the credit used of a record with the
// value it works out itself.
typedef struct {
  int reason;
  int kind;
  bit accept;
  longint credit;
} ctrl_record_t;

bit ctrl_records_on = 0;
ctrl_record_t ctrl_records[longint][$];
logic [63:0] ctrl_beat0;
bit ctrl_second_beat = 0;

always @(negedge clk) begin
  if (!rst_ni) begin
    ctrl_second_beat = 0;
  end else if (ctrl_records_on && aud_tvalid && aud_tready) begin
    if (!ctrl_second_beat) begin
      ctrl_beat0 = aud_tdata;
      ctrl_second_beat = !aud_tlast;
    end else begin
      if (ctrl_beat0[17:16] == 2'd1) begin
        ctrl_record_t record;
        longint key;
        record.reason = int'(ctrl_beat0[29:24]);
        record.kind = int'(ctrl_beat0[31:30]);
        record.accept = aud_tdata[63];
        record.credit = longint'(aud_tdata[62:0]);
        key = key_of(int'(ctrl_beat0[20:18]), longint'(ctrl_beat0[63:32]));
        ctrl_records[key].push_back(record);
      end
      ctrl_second_beat = 0;
    end
  end
end

// Compares the oldest record of a port and token not yet compared
task automatic expect_record(string name, int port, int unsigned token, int reason, int kind,
                             bit accept, longint credit);
  ctrl_record_t record;
  longint key;
  key = key_of(port, longint'(token));
  if (!ctrl_records.exists(key) || ctrl_records[key].size() == 0) begin
    error($sformatf("%s: no verdict record of port %0d token %h", name, port, token));
    return;
  end
  record = ctrl_records[key].pop_front();
  if (record.reason != reason || record.kind != kind || record.accept != accept ||
      record.credit != credit)
    error($sformatf(
          "%s: record reason %0d kind %0d accept %0d credit used %0d, expected %0d %0d %0d %0d",
          name,
          record.reason,
          record.kind,
          record.accept,
          record.credit,
          reason,
          kind,
          accept,
          credit
          ));
endtask

// HELPERS
function automatic longint first_even(longint from);
  return (((from - start_cycle) & 1) == 0) ? from : from + 1;
endfunction

// One STATUS read, with the cycle in which it sampled the register (T + 2 for an address
// accepted in T)
task automatic status_sample(output longint sampled, output logic [31:0] value);
  axil.results.delete();
  axil.read(RegStatus);
  sampled = -1;
  do begin
    @(negedge clk);
    if (axil_arvalid && axil_arready) sampled = cycle + 2;
  end while (!axil.idle());
  value = axil.results.size() != 0 ? axil.results.pop_front() : 32'hDEAD_BEEF;
  if (sampled < 0) error("status sample: read address never accepted");
endtask

task automatic commit_write(output longint written);
  reg_write(RegCtrl, 1);
  written = last_write_cycle;
endtask

// The model's STATUS at a quiet point against the design's
task automatic status_against_model(string name);
  logic [31:0] value;
  longint sampled;
  int expected;
  status_sample(sampled, value);
  if (!lpw_model_reg_value(RegStatus, expected))
    error($sformatf("%s: the model gives no STATUS", name));
  else if (value != 32'(expected))
    error($sformatf("%s: STATUS %h, the model holds %h", name, value, expected));
endtask

// EVENT COUNTERS OF AN INTERNAL RELEASE
// Three accepted messages are cut by their lanes: a new order whose tail ends at beat 4, a new
// order without tlast on beat 7 and a replace whose tail ends at beat 5. Each is late-aborted and
// released, and one new order gets a genuine exchange reject. RELEASE and LATE_ABORT must each
// count the three cuts, REJECT_COUNT37 their rejects, and EXCH_REJECT the genuine reject alone.
task automatic test_ctrl_release_events();
  int addresses[4];
  longint first[4], rise[4];
  string names[4];
  lpw_tb_msg_t msg;
  longint s[5];
  int unsigned resting, rejected;
  logic [31:0] value;
  directed_setup(4);
  addresses = '{
      RegEventCount + 4 * EVT_EXCH_REJECT,
      RegEventCount + 4 * EVT_RELEASE,
      RegEventCount + 4 * EVT_LATE_ABORT,
      RegRejectCount + 4 * RSN_LATE_ABORT
  };
  names = '{"EXCH_REJECT", "RELEASE", "LATE_ABORT", "REJECT_COUNT37"};
  rise = '{1, 3, 3, 3};

  resting  = dir_token++;
  rejected = dir_token++;
  void'(send_new(1, 2, 0, 0, resting, 100, 10, 50));
  void'(send_new(3, 4, 0, 0, rejected, 100, 10, 50));
  drain();
  foreach (addresses[i]) begin
    reg_read(16'(addresses[i]), value);
    first[i] = longint'(value);
  end

  // cuts of two new orders and a replace, and one exchange reject
  msg = make_order(MSG_NEW, 0, 0, 0, dir_token++, 100, 10, 50, client_of(0));
  msg.last_at = 4;
  s[0] = send_msg(0, msg);
  drain();
  msg = make_order(MSG_NEW, 1, 0, 0, dir_token++, 100, 10, 50, client_of(0));
  msg.beats.push_back(64'hEE);
  msg.gaps.push_back(0);
  msg.last_at = 8;
  s[1] = send_msg(0, msg);
  drain();
  msg = make_order(MSG_REPLACE, 2, 0, 0, resting, 100, 30, 50, client_of(1));
  msg.last_at = 5;
  s[2] = send_msg(1, msg);
  drain();
  report(4, RPT_EXCH_REJECT, MSG_NEW, rejected, 0, 0);
  drain();
  expect_reason(0, s[0], RSN_ACCEPT, 1);
  expect_reason(0, s[1], RSN_ACCEPT, 1);
  expect_reason(1, s[2], RSN_ACCEPT, 1);

  foreach (addresses[i]) begin
    reg_read(16'(addresses[i]), value);
    if (longint'(value) - first[i] != rise[i])
      error($sformatf("release events: %s rose by %0d, expected %0d", names[i],
                      longint'(value) - first[i], rise[i]));
  end
  check_event(EVT_EXCH_REJECT, "EXCH_REJECT");
  check_event(EVT_RELEASE, "RELEASE");
  check_event(EVT_LATE_ABORT, "LATE_ABORT");
  close_all();
  check_state(4);
endtask

// TABLE READS CLEAR EVERY BIT OUTSIDE THE ENTRY
// Every writable table gets an entry written from sixteen data words of ones, reserved fields
// included, and rate buckets, a live order and its position give the read-only tables content.
// Before each read every data word is written with ones. After the read every bit outside the
// fields of the table's layout must read as zero, and all sixteen words must equal the model's.
// A read that ends with the error bit must leave the ones in place.
task automatic table_read_ones(int table_id, int index, bit error_expected,
                               output logic [511:0] data, output bit error_seen);
  logic [31:0] command;
  axil.results.delete();
  axil.write(RegTblSel, table_id);
  axil.write(RegTblIndex, index);
  for (int w = 0; w < 16; w++) axil.write(RegTblData + 16'(4 * w), 32'hFFFF_FFFF);
  axil.write(RegTblCmd, 1);
  axil.poll(RegTblCmd, 32'h8000_0000, error_expected ? 32'h0 : 32'h4000_0000);
  axil.read(RegTblCmd);
  for (int w = 0; w < 16; w++) axil.read(RegTblData + 16'(4 * w));
  axil_sync();
  command = software.pop_words(1);
  data = software.pop_words(16);
  error_seen = command[30];
endtask

task automatic table_read_check(string name, int table_id, int index);
  logic [511:0] data;
  bit error_seen;
  string text;
  table_read_ones(table_id, index, 0, data, error_seen);
  if (error_seen) error($sformatf("table read %s: error bit set", name));
  void'(lpw_model_table_expect(table_id, index));
  text = "";
  for (int w = 0; w < 16; w++) begin
    int model_word;
    logic [31:0] outside;
    outside = data[32*w+:32] & ~32'(lpw_model_read_mask(w));
    if (outside != 0) text = {text, $sformatf(" word %0d has %h outside the fields", w, outside)};
    if (!lpw_model_reg_value(RegTblData + 4 * w, model_word))
      text = {text, $sformatf(" word %0d not in the model", w)};
    else if (data[32*w+:32] != 32'(model_word))
      text = {text, $sformatf(" word %0d %h, the model holds %h", w, data[32*w+:32], model_word)};
  end
  if (text != "") error($sformatf("table read %s (table %0d index %0d):%s", name, table_id, index,
                                  text));
endtask

task automatic table_read_error(string name, int table_id, int index);
  logic [511:0] data;
  bit error_seen;
  table_read_ones(table_id, index, 1, data, error_seen);
  if (!error_seen) error($sformatf("table read %s: no error bit", name));
  if (data != '1) error($sformatf("table read %s: data words changed to %h", name, data));
endtask

task automatic test_ctrl_table_read_zero();
  logic [511:0] ones;
  int free_slot, used_slot, position, free_way, record;
  int unsigned token;
  directed_setup(4);
  ones = '1;

  // rate buckets, a live order and its position
  set_account_rate(0, 1000, 5000);
  software.set_session_rate(2, 1000, 5000);
  commit();
  token = dir_token++;
  void'(send_new(0, 2, 1, 3, token, 114, 20, -40));
  drain();
  position = lpw_model_find_position(0, 114);
  record = lpw_model_record_ptr(2, int'(token));
  free_way = -1;
  for (int i = PosSets * 4 - 1; i >= 0 && free_way < 0; i--) begin
    longint long_q, short_q;
    int live, account, instrument;
    if (!lpw_model_position(i, long_q, short_q, live, account, instrument)) free_way = i;
  end
  free_slot = -1;
  used_slot = -1;
  for (int s = 0; s < 4 * InstBuckets; s++) begin
    if (!software.slot_valid[s] && free_slot < 0) free_slot = s;
    if (software.slot_valid[s] && software.slot_id[s] == 100) used_slot = s;
  end
  if (position < 0 || record < 0 || free_way < 0 || free_slot < 0 || used_slot < 0)
    error("table read: the setup did not give every entry the test reads");

  // entries written from words of ones
  software.tbl_write(TBL_INSTRUMENT, free_slot, ones, 16);
  software.tbl_write(TBL_REFPRICE, free_slot, ones, 16);
  software.tbl_write(TBL_SESSION_CFG, 63, ones, 16);
  software.tbl_write(TBL_ACCOUNT_LIM, 3, ones, 16);
  software.tbl_write(TBL_SESSION_RATE, 7, ones, 16);
  software.tbl_write(TBL_FIRM_LIM, 0, ones, 16);
  // mode 1, so that the account is not killed
  software.tbl_write(TBL_MODE, 3, {ones[511:2], 2'b01}, 16);
  axil_sync();

  table_read_check("instrument of ones", TBL_INSTRUMENT, free_slot);
  table_read_check("instrument in use", TBL_INSTRUMENT, used_slot);
  table_read_check("price of ones", TBL_REFPRICE, free_slot);
  table_read_check("price in use", TBL_REFPRICE, used_slot);
  table_read_check("session entry of ones", TBL_SESSION_CFG, 63);
  table_read_check("session entry in use", TBL_SESSION_CFG, 2);
  table_read_check("limits of ones", TBL_ACCOUNT_LIM, 3);
  table_read_check("limits in use", TBL_ACCOUNT_LIM, 0);
  table_read_check("session rate of ones", TBL_SESSION_RATE, 7);
  table_read_check("session rate in use", TBL_SESSION_RATE, 2);
  table_read_check("firm limit of ones", TBL_FIRM_LIM, 0);
  table_read_check("mode of ones", TBL_MODE, 3);
  table_read_check("mode", TBL_MODE, 0);
  table_read_check("account state", TBL_ACCOUNT_ST, 0);
  table_read_check("position in use", TBL_POSITION, position);
  table_read_check("free position way", TBL_POSITION, free_way);
  table_read_check("record in use", TBL_RECORD, record);
  table_read_check("unused record", TBL_RECORD, NumRecords - 1);
  table_read_check("firm state", TBL_FIRM_ST, 0);
  table_read_check("session state", TblSessionSt, 2);
  table_read_error("of a move", TBL_MOVE_INST, 0);
  table_read_error("of an unknown table", 14, 0);
  table_read_error("beyond the session rates", TBL_SESSION_RATE, 8);

  // the setup again
  software.tbl_write(TBL_INSTRUMENT, free_slot, '0, 16);
  software.tbl_write(TBL_REFPRICE, free_slot, '0, 16);
  software.set_session(7, 7, 1, 7 % NumAccounts);
  generous_limits(3);
  software.set_session_rate(7, 0, 0);
  software.set_firm_limit(64'd4_000_000_000_000);
  software.set_mode(3, MODE_ENFORCE);
  axil_sync();
  close_all();
  check_state(4);
endtask

// MODE REGISTERS OF THE ACCOUNTS IN THE BUILD
// MODE3 is the last account of the small build. MODE4 and MODE511 are unmapped there, so a write
// or read answers SLVERR, a read returns zero, and a write of killed changes no account, also
// through the table port. Every account must then still accept an order.
task automatic test_ctrl_mode_range();
  int unmapped[$];
  logic [31:0] value;
  logic [511:0] data;
  bit error_seen;
  longint s[4];
  directed_setup(4);
  set_mode_now(NumAccounts - 1, MODE_MONITOR);
  expect_reg(RegMode + 16'(4 * (NumAccounts - 1)), MODE_MONITOR, "last MODE");
  set_mode_now(NumAccounts - 1, MODE_ENFORCE);
  expect_reg(RegMode + 16'(4 * (NumAccounts - 1)), MODE_ENFORCE, "last MODE");

  unmapped.push_back(NumAccounts);
  if (NumAccounts < 511) unmapped.push_back(511);
  foreach (unmapped[i]) begin
    axil.results.delete();
    axil.write_slverr(RegMode + 16'(4 * unmapped[i]), MODE_KILLED);
    axil.read_slverr(RegMode + 16'(4 * unmapped[i]));
    axil_sync();
    value = axil.results.size() != 0 ? axil.results.pop_front() : 32'hDEAD_BEEF;
    if (value != 0)
      error($sformatf("mode range: MODE%0d read returned %h with SLVERR", unmapped[i], value));
    axil.write(RegTblSel, TBL_MODE);
    axil.write(RegTblIndex, unmapped[i]);
    axil.write(RegTblData, MODE_KILLED);
    axil.write(RegTblCmd, 2);
    axil.poll(RegTblCmd, 32'h8000_0000, 32'h0);
    axil.read(RegTblCmd);
    axil_sync();
    value = axil.results.size() != 0 ? axil.results.pop_front() : 32'h0;
    if (!value[30])
      error($sformatf("mode range: TBL_MODE write of %0d has no error bit", unmapped[i]));
    table_read_ones(TBL_MODE, unmapped[i], 1, data, error_seen);
    if (!error_seen)
      error($sformatf("mode range: TBL_MODE read of %0d has no error bit", unmapped[i]));
  end
  for (int a = 0; a < NumAccounts && a < 8; a++)
    expect_reg(RegMode + 16'(4 * a), MODE_ENFORCE, $sformatf("MODE%0d", a));
  for (int p = 0; p < 4; p++) s[p] = send_new(p, p, 0, 0, dir_token++, 100, 5, 10);
  drain();
  for (int p = 0; p < 4; p++) expect_reason(p, s[p], RSN_ACCEPT, 1);
  close_all();
  check_state(4);
endtask

// CREDIT USED IN THE RECORD OF A FRAMING-GROUP REPLACE
// Account 0 holds one order of 10 at 50, replaced to 12 and acked, so its credit used is 600. A
// replace of the order is rejected with SESSION_DISABLED, first with its entry disabled and then
// with the entry naming an account beyond the table, and with FRAMING for a tail that ends on
// beat 3. Each record carries credit used 0. A new order on the entry beyond the table gets the
// same, while a cancel, which the entry does not stop, shows the account's 600.
task automatic test_ctrl_disabled_credit();
  lpw_tb_msg_t msg;
  int unsigned token, other;
  longint s[8];
  directed_setup(4);
  ctrl_records.delete();
  ctrl_records_on = 1;
  token = dir_token++;
  other = dir_token++;
  s[0] = send_new(0, 0, 0, 0, token, 100, 10, 50);
  drain();
  s[1] = send_replace(0, 0, 0, token, 100, 12, 50);
  drain();
  report(0, RPT_REPLACE_ACK, 0, token, 0, 0);
  drain();

  software.set_session(0, 0, 0, 0);
  commit();
  s[2] = send_replace(0, 0, 0, token, 100, 14, 50);
  drain();
  software.set_session(0, 0, 1, NumAccounts);
  commit();
  s[3] = send_replace(0, 0, 0, token, 100, 14, 50);
  s[4] = send_new(0, 0, 0, 0, other, 100, 10, 50);
  msg = make_order(MSG_REPLACE, 0, 0, 0, token, 100, 14, 50, client_of(0));
  msg.last_at = 3;
  s[5] = send_msg(0, msg);
  s[6] = send_cancel(0, 0, token);
  drain();
  ctrl_records_on = 0;

  expect_reason(0, s[2], RSN_SESSION_DISABLED, 0);
  expect_reason(0, s[3], RSN_SESSION_DISABLED, 0);
  expect_reason(0, s[4], RSN_SESSION_DISABLED, 0);
  expect_reason(0, s[5], RSN_FRAMING, 0);
  expect_reason(0, s[6], RSN_ACCEPT, 1);
  expect_record("new order", 0, token, RSN_ACCEPT, 1, 1, 500);
  expect_record("accepted replace", 0, token, RSN_ACCEPT, 2, 1, 600);
  expect_record("replace, entry disabled", 0, token, RSN_SESSION_DISABLED, 2, 0, 0);
  expect_record("replace, account beyond the table", 0, token, RSN_SESSION_DISABLED, 2, 0, 0);
  expect_record("new order, account beyond the table", 0, other, RSN_SESSION_DISABLED, 1, 0, 0);
  expect_record("replace ending on beat 3", 0, token, RSN_FRAMING, 2, 0, 0);
  expect_record("cancel", 0, token, RSN_ACCEPT, 3, 1, 600);

  software.set_session(0, 0, 1, 0);
  commit();
  close_all();
  check_state(4);
endtask

// CHECKS OF A REPLACE THAT NAMES ANOTHER INSTRUMENT
// Order A rests on instrument 100 (lot 1, no collar) and order B on 114 (lot 10). Each replace
// names another instrument, so REPLACE_MISMATCH (22) fails, and the replace's own instrument
// decides the checks below it: unknown (UNKNOWN_INSTRUMENT, 19), lot 10 (LOT_SIZE, 12), a collar
// of 600 ticks around 500 (COLLAR, 14), restricted (RESTRICTED, 16), a collar with no reference
// price (NO_REF_PRICE, 15), and one that passes them all. B replaced on instrument 100 with a
// quantity of 15 passes the lot check of 100, which its own instrument would fail, and B replaced
// on 114 fails it.
typedef struct {
  int port;
  int unsigned token;
  int unsigned instrument;
  int unsigned qty;
  longint price;
  int reason;
  string name;
} replace_case_t;

task automatic test_ctrl_replace_instrument();
  replace_case_t cases[$];
  longint seqs[$];
  lpw_tb_inst_t inst;
  int unsigned a, b;
  directed_setup(4);
  inst.lot = 1;
  inst.restricted = 1;
  inst.collar_mode = COLLAR_OFF;
  inst.collar_ticks = 0;
  inst.collar_frac = 0;
  inst.ref_valid = 1;
  inst.ref_price = 500;
  inst.id = 207;
  software.place_instrument(inst);
  inst.restricted = 0;
  inst.collar_mode = COLLAR_TICKS;
  inst.collar_ticks = 10;
  inst.ref_valid = 0;
  inst.id = 200;
  software.place_instrument(inst);
  axil_sync();

  a = dir_token++;
  b = dir_token++;
  void'(send_new(0, 0, 0, 0, a, 100, 10, 50));
  void'(send_new(0, 1, 0, 0, b, 114, 10, 50));
  drain();
  cases = '{
      '{0, a, 999, 20, 50, RSN_UNKNOWN_INSTRUMENT, "unknown instrument"},
      '{0, a, 114, 15, 50, RSN_LOT_SIZE, "lot of the replace's instrument"},
      '{0, a, 107, 10, 1200, RSN_COLLAR, "collar of the replace's instrument"},
      '{0, a, 207, 20, 50, RSN_RESTRICTED, "restricted instrument"},
      '{0, a, 200, 20, 50, RSN_NO_REF_PRICE, "instrument without a reference price"},
      '{0, a, 121, 20, 50, RSN_REPLACE_MISMATCH, "instrument that passes"},
      '{0, b, 100, 15, 50, RSN_REPLACE_MISMATCH, "lot of 100 for an order on 114"},
      '{0, b, 114, 15, 50, RSN_LOT_SIZE, "lot of the order's own instrument"}
  };
  foreach (cases[i])
    seqs.push_back(send_replace(cases[i].port, cases[i].token == a ? 0 : 1, 0, cases[i].token,
                                cases[i].instrument, cases[i].qty, cases[i].price));
  drain();
  foreach (cases[i]) begin
    if (!verdict_is(cases[i].port, seqs[i], cases[i].reason))
      error($sformatf("replace instrument, %s: reason %0d, expected %0d", cases[i].name,
                      dut_reason.exists(key_of(cases[i].port, seqs[i])) ?
                      dut_reason[key_of(cases[i].port, seqs[i])] : -1, cases[i].reason));
  end
  close_all();
  check_state(4);
endtask

// A COMMIT COPIES EVERY ENTRY OF THE BANK
// The copy after a flip in E runs from C = E + 9 over L = max(accounts, 64) entries and is done in
// C + 2L + 4, which STATUS[1] shows. Each run writes one commit and reads STATUS back to back from
// a swept delay, so that over the runs every cycle around the flip and the end of the copy is
// sampled. STATUS[4] must change after E and STATUS[1] must read 1 up to the cycle before the
// copy is done and 0 from the cycle after it. In the cycle in which it is done either value is
// taken, and so is either bank in E itself.
//
// The shadow bank is then given entries beyond the accounts that differ from the active ones:
// session entry 63 (port 7, session 7) disabled, session entry 4 (port 0, session 4) on account
// 3 with a credit limit of 100, and a session rate on session 7. One commit makes them active and
// a second one, after the copy, makes the copy active. Orders must then see every one of them.
task automatic copy_run(int delay, int extra_commits, ref int covered[int], input string name);
  longint written[$];
  longint e1, c1, d1, e2, d2, finish, sampled, w;
  logic [31:0] value;
  bit bank0, extra_late, aligned;
  commit_wait();
  status_sample(sampled, value);
  bank0 = value[4];
  commit_write(w);
  written.push_back(w);
  repeat (delay) @(negedge clk);
  e1 = first_even(w + 1);
  c1 = e1 + CopyStart;
  d1 = c1 + 2 * CopyEntries + CopyTail;
  e2 = extra_commits != 0 ? d1 + 1 : -1;
  d2 = extra_commits != 0 ? e2 + CopyStart + 2 * CopyEntries + CopyTail : d1;
  finish = d2 + 2 * CopyEntries + 40;
  extra_late = 0;
  aligned = 0;
  while (cycle < finish) begin
    if (written.size() <= extra_commits && cycle >= c1 + 4 + 40 * (written.size() - 1)) begin
      commit_write(w);
      written.push_back(w);
      if (w < c1 || w > d1 - 2) extra_late = 1;
      continue;
    end

    // The reads come every five cycles, so the delay sets their phase at the end of the copy.
    if (!aligned && cycle >= d2 - 40) begin
      while (cycle < d2 - 30 + delay % 5) @(negedge clk);
      aligned = 1;
    end
    status_sample(sampled, value);

    // busy from the first write until the last copy is done
    if (sampled >= written[0] + 1 && sampled <= d2 - 1 && !value[1])
      error($sformatf("%s: STATUS[1] clear in %0d, commit in %0d, copy done in %0d", name,
                      sampled, written[0], d2));
    if (sampled >= d2 + 1 && value[1])
      error($sformatf("%s: STATUS[1] set in %0d, copy done in %0d", name, sampled, d2));

    // one flip in E1 and, for commits written during the copy, one more at its end
    if (sampled < e1 && value[4] != bank0)
      error($sformatf("%s: bank %0d in %0d before the flip in %0d", name, value[4], sampled, e1));
    if (sampled > e1 && (extra_commits == 0 || sampled < d1) && value[4] == bank0)
      error($sformatf("%s: bank %0d in %0d, flip in %0d", name, value[4], sampled, e1));
    if (extra_commits != 0 && sampled > e2 && value[4] != bank0)
      error($sformatf("%s: bank %0d in %0d, second flip in %0d and no other", name, value[4],
                      sampled, e2));
    covered[int'(sampled - d2)]++;
  end
  if (extra_late)
    error($sformatf("%s: a commit was not written inside the copy from %0d to %0d", name, c1, d1));
  status_against_model(name);
endtask

task automatic test_ctrl_copy_length();
  int covered[int];
  longint s[5];
  directed_setup(4);
  for (int delay = 0; delay < 10; delay++)
    copy_run(delay, 0, covered, $sformatf("copy length, delay %0d", delay));
  for (int offset = -2; offset <= 2; offset++)
    if (!covered.exists(offset))
      error($sformatf("copy length: STATUS never sampled %0d cycles from the end of the copy",
                      offset));

  // entries beyond the accounts
  software.set_session(7, 7, 0, 3);
  software.set_session(0, 4, 1, 3);
  software.set_limits(3, 64'd100, 64'd100_000_000, 64'd100_000_000, 64'sd1 <<< 60,
                      -(64'sd1 <<< 60), 1_000_000, 1, 1, 8'h7F);
  software.set_session_rate(7, 1_000_000_000, 0);
  commit();
  commit();
  s[0] = send_new(7, 7, 0, 0, dir_token++, 100, 5, 10);
  s[1] = send_new(0, 4, 0, 0, dir_token++, 100, 10, 50);
  s[2] = send_new(6, 7, 0, 0, dir_token++, 100, 5, 10);
  s[3] = send_new(6, 7, 0, 0, dir_token++, 100, 5, 10);
  s[4] = send_new(3, 0, 0, 0, dir_token++, 100, 1, 50);
  drain();
  expect_reason(7, s[0], RSN_SESSION_DISABLED, 0);
  expect_reason(0, s[1], RSN_CREDIT_LIMIT, 0);
  expect_reason(6, s[2], RSN_ACCEPT, 1);
  expect_reason(6, s[3], RSN_RATE_SESSION, 0);
  expect_reason(3, s[4], RSN_ACCEPT, 1);

  software.set_session(7, 7, 1, 7 % NumAccounts);
  software.set_session(0, 4, 1, 0);
  generous_limits(3);
  software.set_session_rate(7, 0, 0);
  commit();
  close_all();
  check_state(4);
endtask

// COMMITS WRITTEN WHILE A COPY RUNS
// One, two or three commits are written during the copy of a first commit. Together they flip
// the bank once, at the first slot boundary after the copy is done in D1, and a second copy
// follows. STATUS[1] must stay set through the wait and read 0 only once the second copy is done
// in D2 = D1 + 1 + 9 + 2L + 4, and STATUS[4] must show the first bank again from D1 + 2 to the
// end of the run, one full copy later.
task automatic test_ctrl_commit_once();
  int covered[int];
  longint seq;
  directed_setup(4);
  for (int run = 0; run < 12; run++)
    copy_run(run % 10, 1 + run % 3, covered, $sformatf("commit once, run %0d", run));
  for (int offset = -2; offset <= 2; offset++)
    if (!covered.exists(offset))
      error($sformatf("commit once: STATUS never sampled %0d cycles from the end of the copy",
                      offset));
  seq = send_new(0, 0, 0, 0, dir_token++, 100, 5, 10);
  drain();
  expect_reason(0, seq, RSN_ACCEPT, 1);
  close_all();
  check_state(4);
endtask

task automatic run_ctrl_rules_test(string name, output bit found);
  found = 1;
  case (name)
    "ctrl_release_events": test_ctrl_release_events();
    "ctrl_table_read_zero": test_ctrl_table_read_zero();
    "ctrl_mode_range": test_ctrl_mode_range();
    "ctrl_disabled_credit": test_ctrl_disabled_credit();
    "ctrl_commit_once": test_ctrl_commit_once();
    "ctrl_copy_length": test_ctrl_copy_length();
    "ctrl_replace_instrument": test_ctrl_replace_instrument();
    default: found = 0;
  endcase
endtask
