// RATE AND FEED TESTS

// MODEL VIEWS OF THE CONTROL PORT
import "DPI-C" function int lpw_model_readback_pop(
  output int table_id,
  output int index,
  output longint last_cycle,
  output int specified
);
import "DPI-C" function int lpw_model_table_expect(
  int table_id,
  int index
);
import "DPI-C" function int lpw_model_read_word(int word);
import "DPI-C" function int lpw_model_read_mask(int word);
import "DPI-C" function longint lpw_model_readback_match(
  input int seen[16],
  int last
);
import "DPI-C" function int lpw_model_reg_value(
  int addr,
  output int value
);

localparam longint TimeEpoch = 64'h1_0000;  // a time step of whole epochs keeps time16 on the cycle
localparam int TblSessionSt = 13;

// HELPERS
function automatic void set_account_rate(int account, int unsigned interval, int unsigned burst);
  account_limits_t limits;
  logic [511:0] data;
  limits = '0;
  limits.credit_limit = 64'd1_000_000_000_000;
  limits.long_limit = 64'd100_000_000;
  limits.short_limit = 64'd100_000_000;
  limits.max_notional = 64'sd1 <<< 60;
  limits.min_notional = -(64'sd1 <<< 60);
  limits.max_qty = 1_000_000;
  limits.buy_allow = 1'b1;
  limits.sell_allow = 1'b1;
  limits.type_allow = 8'h7F;
  limits.rate_interval = interval;
  limits.rate_burst = burst;
  data = '0;
  data[$bits(account_limits_t)-1:0] = limits;
  software.tbl_write(TBL_ACCOUNT_LIM, account, data, 14);
endfunction

// Bits of an entry read from the control port that differ from the model's words for it
function automatic string entry_diff(int words, logic [511:0] data);
  string text;
  text = "";
  for (int w = 0; w < 16; w++) begin
    logic [31:0] want, mask;
    want = lpw_model_read_word(w);
    mask = lpw_model_read_mask(w);
    if (mask == 0) continue;
    if (w >= words) text = {text, $sformatf(" word %0d not read", w)};
    else if (((data[32*w+:32] ^ want) & mask) != 0)
      text = {text, $sformatf(" word %0d %h expected %h mask %h", w, data[32*w+:32], want, mask)};
  end
  return text;
endfunction

// Data words that hold each table's entry
function automatic int table_words_of(int table_id);
  case (table_id)
    TBL_INSTRUMENT: return 5;
    TBL_REFPRICE: return 3;
    TBL_ACCOUNT_LIM: return 14;
    TBL_ACCOUNT_ST: return 4;
    TBL_POSITION: return 8;
    TBL_RECORD: return 12;
    TBL_SESSION_CFG, TBL_MODE: return 1;
    default: return 2;
  endcase
endfunction

// Rate buckets of every session and of every account in use, against the model
task automatic check_rate_state(int accounts);
  logic [511:0] data;
  axil.results.delete();
  for (int a = 0; a < accounts; a++) software.tbl_read_q(TBL_ACCOUNT_ST, a, 4);
  for (int s = 0; s < 8; s++) software.tbl_read_q(TblSessionSt, s, 2);
  axil_sync();
  for (int a = 0; a < accounts; a++) begin
    data = software.pop_words(4);
    if (data[127:64] != 64'(lpw_model_account_tat(a)))
      error($sformatf("account %0d rate bucket %0d, expected %0d", a, data[127:64],
                      lpw_model_account_tat(a)));
    if (data[62:0] != 63'(lpw_model_credit(a)))
      error($sformatf("account %0d credit used %0d, expected %0d", a, data[62:0],
                      lpw_model_credit(a)));
  end
  for (int s = 0; s < 8; s++) begin
    data = software.pop_words(2);
    if (data[63:0] != 64'(lpw_model_session_tat(s)))
      error($sformatf("session %0d rate bucket %0d, expected %0d", s, data[63:0],
                      lpw_model_session_tat(s)));
  end
endtask

task automatic check_event(int event_code, string name);
  logic [31:0] value;
  reg_read(RegEventCount + 16'(4 * event_code), value);
  if (value != 32'(lpw_model_event_count(event_code)))
    error($sformatf("EVENT_COUNT %s %0d, expected %0d", name, value,
                    lpw_model_event_count(event_code)));
endtask

task automatic check_feed_events();
  check_event(EVT_MALFORMED_FEED, "MALFORMED_FEED");
  check_event(EVT_FEED_UNKNOWN, "FEED_UNKNOWN");
endtask

// Reference price and entry of one instrument slot, against the model
task automatic check_slot(int slot, string where);
  logic [511:0] data;
  longint price;
  int valid, id;
  axil.results.delete();
  software.tbl_read_q(TBL_REFPRICE, slot, 3);
  software.tbl_read_q(TBL_INSTRUMENT, slot, 2);
  axil_sync();
  data  = software.pop_words(3);
  valid = lpw_model_refprice(slot, price);
  if (data[64] != valid[0] || (valid != 0 && data[63:0] != price))
    error($sformatf("%s: slot %0d price %0d valid %0d, expected %0d valid %0d", where, slot,
                    $signed(data[63:0]), data[64], price, valid));
  data = software.pop_words(2);
  id   = lpw_model_inst_slot(slot);
  if (data[32] != (id >= 0) || (id >= 0 && data[31:0] != 32'(id)))
    error($sformatf("%s: slot %0d holds %0d valid %0d, expected %0d", where, slot, data[31:0],
                    data[32], id));
endtask

function automatic int slot_holding(int unsigned id);
  for (int s = 0; s < 4 * InstBuckets; s++)
    if (software.slot_valid[s] && software.slot_id[s] == id) return s;
  return -1;
endfunction

// A free slot in the other candidate bucket of the instrument in the given slot
function automatic int move_target(int slot);
  int way, bucket;
  way = slot / (InstBuckets * 2);
  bucket = software.bucket_of(software.slot_id[slot], 1 - way);
  for (int s = 0; s < 2; s++)
    if (!software.slot_valid[software.slot_of(1 - way, bucket, s)])
      return software.slot_of(1 - way, bucket, s);
  return -1;
endfunction

function automatic void queue_move(int source, int target);
  axil.write(RegTblSel, TBL_MOVE_INST);
  axil.write(RegTblIndex, 16'(source));
  axil.write(RegTblData, 32'(target));
  axil.write(RegTblCmd, 2);
  axil.poll(RegTblCmd, 32'h8000_0000, 32'h4000_0000);
  software.slot_id[target] = software.slot_id[source];
  software.slot_valid[target] = 1;
  software.slot_valid[source] = 0;
endfunction

task automatic place_collar_instrument(int unsigned id, int unsigned ticks, longint price);
  lpw_tb_inst_t inst;
  inst.id = id;
  inst.lot = 1;
  inst.restricted = 0;
  inst.collar_mode = COLLAR_TICKS;
  inst.collar_ticks = ticks;
  inst.collar_frac = 0;
  inst.ref_valid = 1;
  inst.ref_price = price;
  software.place_instrument(inst);
  axil_sync();
endtask

task automatic feed_now(int unsigned id, longint price);
  feed.push(make_update(id, price));
  drain();
endtask

function automatic int count_seen(longint seqs[$], int port, int reason, bit accept);
  int count;
  count = 0;
  foreach (seqs[i]) begin
    if (dut_reason.exists(key_of(port, seqs[i])) && dut_reason[key_of(port, seqs[i])] == reason &&
        dut_accept[key_of(port, seqs[i])] == accept)
      count++;
  end
  return count;
endfunction

// Random rate parameters for every session and account, drawn so that some orders conform and
// some do not at random traffic rates. Session 0 and account 0 are always on and tight.
task automatic ring_random_setup();
  for (int s = 0; s < 8; s++) begin
    if (s == 0) software.set_session_rate(s, 24 + $urandom_range(24), $urandom_range(48));
    else if ($urandom_range(2) == 0) software.set_session_rate(s, 0, 0);
    else software.set_session_rate(s, 8 + $urandom_range(40), $urandom_range(300));
  end
  for (int a = 0; a < NumAccounts && a < 8; a++) begin
    if (a == 0) set_account_rate(a, 16 + $urandom_range(16), $urandom_range(32));
    else if ($urandom_range(2) == 0) set_account_rate(a, 0, 0);
    else set_account_rate(a, 4 + $urandom_range(24), $urandom_range(200));
  end
  commit();
  feed.rate_pct = 30;
endtask

// The random tests must see both rate reasons and feed prices
task automatic ring_random_report();
  longint session_rejects, account_rejects, prices;
  session_rejects = lpw_model_reject_count(RSN_RATE_SESSION);
  account_rejects = lpw_model_reject_count(RSN_RATE_ACCOUNT);
  prices = lpw_model_ring_stat(1);
  $display("second ring: RATE_SESSION %0d, RATE_ACCOUNT %0d, feed prices written %0d",
           session_rejects, account_rejects, prices);
  if (session_rejects == 0 || account_rejects == 0 || prices == 0)
    error("second ring: a rate reason or the feed was not exercised");
endtask

// RATE REASONS, SESSION AND ACCOUNT
task automatic test_rate_reasons();
  longint s[9];
  directed_setup(4);
  software.set_session_rate(2, 5000, 0);
  set_account_rate(1, 5000, 0);
  set_account_rate(3, 5000, 0);
  commit();
  set_mode_now(3, MODE_MONITOR);

  s[0] = send_new(0, 2, 0, 0, dir_token++, 100, 5, 10);
  s[1] = send_new(2, 2, 0, 0, dir_token++, 100, 5, 10);
  s[2] = send_new(1, 0, 0, 0, dir_token++, 100, 5, 10);
  s[3] = send_new(5, 1, 0, 0, dir_token++, 100, 5, 10);
  s[4] = send_new(1, 2, 0, 0, dir_token++, 100, 5, 10);
  s[5] = send_new(3, 0, 0, 0, dir_token++, 100, 5, 10);
  s[6] = send_new(7, 1, 0, 0, dir_token++, 100, 5, 10);
  s[7] = send_new(7, 2, 0, 0, dir_token++, 100, 5, 10);
  drain();
  expect_reason(0, s[0], RSN_ACCEPT, 1);
  expect_reason(2, s[1], RSN_RATE_SESSION, 0);
  expect_reason(1, s[2], RSN_ACCEPT, 1);
  expect_reason(5, s[3], RSN_RATE_ACCOUNT, 0);
  expect_reason(1, s[4], RSN_RATE_SESSION, 0);
  expect_reason(3, s[5], RSN_ACCEPT, 1);
  expect_reason(7, s[6], RSN_RATE_ACCOUNT, 1);
  expect_reason(7, s[7], RSN_RATE_SESSION, 0);
  check_rate_state(4);
  set_mode_now(3, MODE_ENFORCE);
  close_all();
  check_state(4);
endtask

// BURST UP TO THE TOLERANCE, THEN STEADY CONFORMING TRAFFIC
task automatic test_rate_burst();
  longint burst[$], steady[$];
  int accepted;
  directed_setup(4);
  set_account_rate(2, 40, 200);
  commit();
  for (int i = 0; i < 16; i++) burst.push_back(send_new(2, i % 8, 0, 0, dir_token++, 100, 1, 10));
  drain();
  accepted = count_seen(burst, 2, RSN_ACCEPT, 1);
  $display("rate burst: %0d of 16 back-to-back orders accepted", accepted);
  for (int i = 0; i < 6; i++) expect_reason(2, burst[i], RSN_ACCEPT, 1);
  if (count_seen(burst, 2, RSN_RATE_ACCOUNT, 0) == 0) error("rate burst: no RATE_ACCOUNT seen");
  check_rate_state(4);
  close_all();

  // one order every 48 cycles conforms at an interval of 40 ns
  repeat (300) @(negedge clk);
  for (int i = 0; i < 12; i++) begin
    steady.push_back(send_new(2, i % 8, 0, 0, dir_token++, 100, 1, 10));
    repeat (48) @(negedge clk);
  end
  drain();
  if (count_seen(steady, 2, RSN_ACCEPT, 1) != 12)
    error("rate burst: steady conforming traffic was rejected");
  check_rate_state(4);
  close_all();
  check_state(4);
endtask

// TIME_I JUMPS FORWARD AND STEPS BACK
task automatic test_rate_time_jump();
  longint s[6];
  int early, late;
  directed_setup(4);
  set_account_rate(3, 1000, 0);
  commit();
  s[0] = send_new(3, 0, 0, 0, dir_token++, 100, 1, 10);
  s[1] = send_new(3, 0, 0, 0, dir_token++, 100, 1, 10);
  drain();
  time_step += TimeEpoch;
  s[2] = send_new(3, 0, 0, 0, dir_token++, 100, 1, 10);
  drain();
  time_step -= 2 * TimeEpoch;
  s[3] = send_new(3, 0, 0, 0, dir_token++, 100, 1, 10);
  repeat (1500) @(negedge clk);
  s[4] = send_new(3, 0, 0, 0, dir_token++, 100, 1, 10);
  drain();
  time_step += 2 * TimeEpoch;
  s[5] = send_new(3, 0, 0, 0, dir_token++, 100, 1, 10);
  drain();
  expect_reason(3, s[0], RSN_ACCEPT, 1);
  expect_reason(3, s[1], RSN_RATE_ACCOUNT, 0);
  expect_reason(3, s[2], RSN_ACCEPT, 1);
  expect_reason(3, s[3], RSN_RATE_ACCOUNT, 0);
  expect_reason(3, s[4], RSN_RATE_ACCOUNT, 0);
  expect_reason(3, s[5], RSN_ACCEPT, 1);
  check_rate_state(4);
  close_all();

  // a jump landing in the cycles around the sampling of an order
  early = 0;
  late = 0;
  for (int d = 0; d < 24; d++) begin
    longint sa, sb;
    time_step += TimeEpoch;
    sa = send_new(3, 0, 0, 0, dir_token++, 100, 1, 10);
    drain();
    sb = send_new(3, 0, 0, 0, dir_token++, 100, 1, 10);
    repeat (d) @(negedge clk);
    time_step += TimeEpoch;
    drain();
    if (dut_accept[key_of(3, sb)]) late++;
    else early++;
  end
  $display("rate time jump: second order sampled before the jump %0d times, after %0d", early,
           late);
  if (early == 0 || late == 0) error("rate time jump: the sweep did not reach both sides");
  check_rate_state(4);
  close_all();
  check_state(4);
endtask

// TIME_I WRAPS PAST 2^64
// The bucket moves modulo 2^64 and the compare is on exact integers, so an order just before the
// wrap leaves T small and the next one conforms. Right after the wrap T is ahead again.
task automatic test_rate_time_wrap();
  longint wrap_at;
  longint s[4];
  directed_setup(4);
  set_account_rate(1, 1000, 0);
  commit();
  watchdog = 100000;
  wrap_at = ((cycle >>> 16) + 1) <<< 16;
  if (wrap_at - cycle < 2000) wrap_at += TimeEpoch;
  time_step = -TimeBase - wrap_at;
  while (cycle < wrap_at - 400) @(negedge clk);
  s[0] = send_new(1, 0, 0, 0, dir_token++, 100, 1, 10);
  s[1] = send_new(1, 0, 0, 0, dir_token++, 100, 1, 10);
  drain();
  while (cycle < wrap_at + 100) @(negedge clk);
  s[2] = send_new(1, 0, 0, 0, dir_token++, 100, 1, 10);
  drain();
  repeat (1100) @(negedge clk);
  s[3] = send_new(1, 0, 0, 0, dir_token++, 100, 1, 10);
  drain();
  expect_reason(1, s[0], RSN_ACCEPT, 1);
  expect_reason(1, s[1], RSN_ACCEPT, 1);
  expect_reason(1, s[2], RSN_RATE_ACCOUNT, 0);
  expect_reason(1, s[3], RSN_ACCEPT, 1);
  check_rate_state(4);
  close_all();
  check_state(4);
endtask

// BACK-TO-BACK ORDERS OF ONE ACCOUNT, AND OF ONE SESSION, FROM TWO PORTS
task automatic test_rate_forward();
  int one_each;
  directed_setup(4);
  set_account_rate(0, 100000, 0);
  software.set_session_rate(5, 100000, 0);
  commit();
  one_each = 0;
  for (int d = 0; d < 12; d++) begin
    longint sa, sb, sc, sd;
    time_step += 2 * TimeEpoch;
    even_cycle();
    sa = send_new(0, 0, 0, 0, dir_token++, 100, 1, 10);
    sc = send_new(1, 5, 0, 0, dir_token++, 100, 1, 10);
    repeat (d) @(negedge clk);
    sb = send_new(4, 1, 0, 0, dir_token++, 100, 1, 10);
    sd = send_new(2, 5, 0, 0, dir_token++, 100, 1, 10);
    drain();
    if (dut_accept[key_of(0, sa)] != dut_accept[key_of(4, sb)] &&
        dut_accept[key_of(1, sc)] != dut_accept[key_of(2, sd)])
      one_each++;
    if (count_reason(RSN_RATE_ACCOUNT) == 0) error("rate forward: no RATE_ACCOUNT seen");
  end
  if (one_each != 12) error("rate forward: a pair did not give exactly one accept");
  check_rate_state(4);
  close_all();
  check_state(4);
endtask

// A REJECTED ORDER CONSUMES NO BUCKET
task automatic test_rate_reject_free();
  longint s[6];
  directed_setup(4);
  set_account_rate(1, 5000, 0);
  commit();
  s[0] = send_new(1, 0, 0, 0, dir_token++, 100, 0, 10);
  s[1] = send_new(1, 0, 0, 0, dir_token++, 100, 1, 64'd2_000_000_000_000);
  s[2] = send_new(1, 0, 0, 0, dir_token++, 100, 1, 10);
  s[3] = send_new(1, 0, 0, 0, dir_token++, 100, 1, 10);
  drain();
  check_rate_state(4);
  time_step += TimeEpoch;
  s[4] = send_new(1, 0, 0, 0, dir_token++, 100, 1, 10);
  s[5] = send_new(5, 0, 0, 0, dir_token++, 100, 0, 10);
  drain();
  expect_reason(1, s[0], RSN_QTY_ZERO, 0);
  expect_reason(1, s[1], RSN_CREDIT_LIMIT, 0);
  expect_reason(1, s[2], RSN_ACCEPT, 1);
  expect_reason(1, s[3], RSN_RATE_ACCOUNT, 0);
  expect_reason(1, s[4], RSN_ACCEPT, 1);
  expect_reason(5, s[5], RSN_QTY_ZERO, 0);
  check_rate_state(4);
  close_all();
  check_state(4);
endtask

// COMMIT OF NEW RATE PARAMETERS BETWEEN TWO ORDERS OF ONE PORT
task automatic test_rate_commit();
  int old_seen, new_seen;
  directed_setup(4);
  old_seen = 0;
  new_seen = 0;
  for (int d = 0; d < 24; d++) begin
    longint sa, sb;
    time_step += 2 * TimeEpoch;
    set_account_rate(0, 100000, 0);
    commit();
    void'(send_new(0, 0, 0, 0, dir_token++, 100, 1, 10));
    drain();
    set_account_rate(0, 0, 0);
    axil_sync();
    sa = send_new(0, 0, 0, 0, dir_token++, 100, 1, 10);
    sb = send_new(0, 0, 0, 0, dir_token++, 100, 1, 10);
    repeat (d) @(negedge clk);
    reg_write(RegCtrl, 1);
    drain();
    commit_wait();
    if (dut_accept[key_of(0, sb)]) new_seen++;
    else old_seen++;
    close_all();
  end
  $display("rate commit between orders: old parameters %0d, new parameters %0d", old_seen,
           new_seen);
  if (old_seen == 0 || new_seen == 0) error("rate commit: the sweep did not reach both sides");
  check_rate_state(4);
  check_state(4);
endtask

// A REPLACE IS RATE CHECKED AND A CANCEL IS NOT
task automatic test_rate_replace_cancel();
  longint s[5];
  int unsigned token;
  directed_setup(4);
  set_account_rate(2, 5000, 0);
  software.set_session_rate(3, 5000, 0);
  commit();
  token = dir_token++;
  s[0]  = send_new(2, 0, 0, 0, token, 100, 10, 10);
  drain();
  s[1] = send_replace(2, 0, 0, token, 100, 20, 10);
  s[2] = send_cancel(2, 0, token);
  drain();
  expect_reason(2, s[0], RSN_ACCEPT, 1);
  expect_reason(2, s[1], RSN_RATE_ACCOUNT, 0);
  expect_reason(2, s[2], RSN_ACCEPT, 1);
  close_all();

  // the session bucket of a replace is that of its session
  time_step += TimeEpoch;
  token = dir_token++;
  s[3]  = send_new(1, 3, 0, 0, token, 100, 10, 10);
  drain();
  s[4] = send_replace(1, 3, 0, token, 100, 20, 10);
  void'(send_cancel(1, 3, token));
  drain();
  expect_reason(1, s[3], RSN_ACCEPT, 1);
  expect_reason(1, s[4], RSN_RATE_SESSION, 0);
  check_rate_state(4);
  close_all();
  check_state(4);
endtask

// FEED UPDATES RACING ORDERS OF THE SAME INSTRUMENT
// The collar is 10 ticks. A buy at 520 fails against 500 and passes against 515.
task automatic test_feed_race();
  int old_seen, new_seen;
  directed_setup(4);
  place_collar_instrument(300, 10, 500);
  old_seen = 0;
  new_seen = 0;
  for (int d = -8; d <= 10; d++) begin
    longint so;
    feed_now(300, 500);
    even_cycle();
    if (d < 0) begin
      feed.push(make_update(300, 515));
      repeat (-d) @(negedge clk);
      so = send_new(0, 0, 0, 0, dir_token++, 300, 1, 520);
    end else begin
      so = send_new(0, 0, 0, 0, dir_token++, 300, 1, 520);
      repeat (d) @(negedge clk);
      feed.push(make_update(300, 515));
    end
    drain();
    if (dut_accept[key_of(0, so)]) new_seen++;
    else old_seen++;
    close_all();
  end
  $display("feed race: old price %0d times, new price %0d times", old_seen, new_seen);
  if (old_seen == 0 || new_seen == 0) error("feed race: the sweep did not reach both prices");
  check_slot(slot_holding(300), "feed race");
  check_feed_events();
  check_state(4);
endtask

// FEED UPDATE DURING A HOST MOVE OF ITS INSTRUMENT
task automatic test_feed_move();
  int source, target;
  longint orders[$];
  directed_setup(4);
  place_collar_instrument(301, 10, 500);
  for (int d = 0; d < 16; d++) begin
    feed_now(301, 500);
    source = slot_holding(301);
    target = move_target(source);
    if (target < 0) begin
      error("feed move: no free slot to move to");
      break;
    end
    even_cycle();
    for (int i = 0; i < 6; i++) orders.push_back(send_new(0, i, 0, 0, dir_token++, 301, 1, 520));
    queue_move(source, target);
    repeat (d) @(negedge clk);
    feed.push(make_update(301, 515 + d));
    axil_sync();
    drain();
    check_slot(source, "feed move source");
    check_slot(target, "feed move target");
    close_all();
  end
  if (count_seen(orders, 0, RSN_ACCEPT, 1) == 0 || count_seen(orders, 0, RSN_COLLAR, 0) == 0)
    error("feed move: orders did not see both prices");
  check_feed_events();
  check_state(4);
endtask

// HOST PRICE WRITE AND INSTRUMENT REMOVAL AGAINST A FEED UPDATE ON ONE SLOT
task automatic test_feed_host_write();
  lpw_tb_inst_t inst;
  logic [511:0] data;
  longint price;
  int slot, host_last, feed_last, lost, landed;
  directed_setup(4);
  place_collar_instrument(303, 10, 500);
  slot = slot_holding(303);
  inst.id = 303;
  inst.lot = 1;
  inst.restricted = 0;
  inst.collar_mode = COLLAR_TICKS;
  inst.collar_ticks = 10;
  inst.collar_frac = 0;
  inst.ref_valid = 1;
  inst.ref_price = 500;
  host_last = 0;
  feed_last = 0;
  lost = 0;
  landed = 0;
  for (int d = 0; d < 20; d++) begin
    feed_now(303, 500);
    data = '0;
    data[63:0] = 64'd600;
    data[64] = 1'b1;
    software.tbl_write(TBL_REFPRICE, slot, data, 3);
    repeat (d) @(negedge clk);
    feed.push(make_update(303, 515));
    axil_sync();
    drain();
    check_slot(slot, "host price write");
    void'(send_new(0, d % 8, 0, 0, dir_token++, 303, 1, 530));
    drain();
    void'(lpw_model_refprice(slot, price));
    if (price == 600) host_last++;
    else feed_last++;
  end
  for (int d = 0; d < 20; d++) begin
    longint unknown;
    unknown = lpw_model_event_count(EVT_FEED_UNKNOWN);
    data = '0;
    software.tbl_write(TBL_INSTRUMENT, slot, data, 6);
    software.slot_valid[slot] = 0;
    repeat (d) @(negedge clk);
    feed.push(make_update(303, 520 + d));
    axil_sync();
    drain();
    check_slot(slot, "instrument removal");
    if (lpw_model_event_count(EVT_FEED_UNKNOWN) != unknown) lost++;
    else landed++;
    software.write_inst_slot(slot, inst);
    axil_sync();
  end
  $display("feed host write: host price last %0d, feed price last %0d; removal first %0d, update first %0d",
           host_last, feed_last, lost, landed);
  if (host_last == 0 || feed_last == 0 || lost == 0 || landed == 0)
    error("feed host write: the sweep did not reach both orders");
  check_feed_events();
  close_all();
  check_state(4);
endtask

// UNKNOWN INSTRUMENT, MALFORMED UPDATES, AND A FIRST PRICE
task automatic test_feed_unknown();
  lpw_tb_inst_t inst;
  lpw_tb_msg_t msg;
  longint s[3];
  directed_setup(4);
  inst.id = 302;
  inst.lot = 1;
  inst.restricted = 0;
  inst.collar_mode = COLLAR_TICKS;
  inst.collar_ticks = 10;
  inst.collar_frac = 0;
  inst.ref_valid = 0;
  inst.ref_price = 0;
  software.place_instrument(inst);
  axil_sync();
  s[0] = send_new(0, 0, 0, 0, dir_token++, 302, 1, 500);
  drain();
  feed_now(32'hFEED_0001, 400);
  feed_now(302, 495);
  msg = make_update(302, 900);
  msg.last_at = 0;
  feed.push(msg);
  msg = make_update(302, 900);
  msg.beats.push_back(64'h1);
  msg.gaps.push_back(0);
  msg.last_at = 2;
  feed.push(msg);
  msg = make_update(302, 900);
  msg.beats[0][7:0] = 8'h20;
  feed.push(msg);
  feed.push(make_update(32'hFEED_0002, 400));
  drain();
  s[1] = send_new(0, 0, 0, 0, dir_token++, 302, 1, 500);
  s[2] = send_new(0, 0, 0, 0, dir_token++, 302, 1, 510);
  drain();
  expect_reason(0, s[0], RSN_NO_REF_PRICE, 0);
  expect_reason(0, s[1], RSN_ACCEPT, 1);
  expect_reason(0, s[2], RSN_COLLAR, 0);
  check_slot(slot_holding(302), "feed unknown");
  check_feed_events();
  if (lpw_model_event_count(EVT_FEED_UNKNOWN) != 2 || lpw_model_event_count(EVT_MALFORMED_FEED) != 3)
    error("feed unknown: the model did not count two unknown and three malformed updates");
  close_all();
  check_state(4);
endtask

// BACK-TO-BACK UPDATES AT FULL ORDER AND REPORT RATE
task automatic test_feed_full_rate();
  longint first_cycle, first_sent, window, updates;
  pct_new = 50;
  pct_cancel = 25;
  pct_error = 0;
  fill_bg_pct = 150;
  for (int p = 0; p < 8; p++) begin
    sess[p].delay_max = 8;
    sess[p].fill_pct  = 90;
  end
  setup_default(6);
  feed.rate_pct = 100;
  feed.unknown_pct = 10;
  gen_budget = gen_count + 6000;
  set_traffic(1);
  repeat (1000) @(negedge clk);
  first_cycle = cycle;
  first_sent  = feed.sent;
  repeat (6000) @(negedge clk);
  window  = cycle - first_cycle;
  updates = feed.sent - first_sent;
  set_traffic(0);
  feed.rate_pct = 0;
  drain();
  $display("feed full rate: %0d updates in %0d cycles", updates, window);
  if (updates < window / 2 - 1) error("feed full rate: fewer than one update every two cycles");
  check_feed_events();
  check_state(NumAccounts < 8 ? NumAccounts : 8);
endtask

// CANCELS UNDER A DISABLED SESSION CONFIGURATION, IN EVERY MODE AND UNDER KILLS
// A fresh order of port 0 on a session, accepted before the test goes on
task automatic renew_order(int session, output int unsigned token);
  token = dir_token++;
  void'(send_new(0, session, 0, 0, token, 100, 5, 10));
  drain();
endtask

task automatic test_cancel_disabled();
  int unsigned tokens[8];
  longint s[16];
  directed_setup(4);
  for (int i = 0; i < 8; i++) begin
    tokens[i] = dir_token++;
    void'(send_new(0, i, 0, 0, tokens[i], 100, 5, 10));
  end
  drain();

  // entries (0, 0) and (0, 1) disabled
  software.set_session(0, 0, 0, 0);
  software.set_session(0, 1, 0, 0);
  commit();
  s[0] = send_cancel(0, 0, tokens[0]);
  s[1] = send_replace(0, 1, 0, tokens[1], 100, 6, 10);
  s[2] = send_new(0, 1, 0, 0, dir_token++, 100, 5, 10);
  s[3] = send_cancel(0, 1, 32'h0BAD_0001);
  s[4] = send_cancel(0, 1, tokens[1]);
  drain();

  // drain, killed and monitor modes
  set_mode_now(0, MODE_DRAIN);
  s[5] = send_cancel(0, 2, tokens[2]);
  s[6] = send_new(0, 2, 0, 0, dir_token++, 100, 5, 10);
  drain();
  set_mode_now(0, MODE_KILLED);
  s[7] = send_cancel(0, 3, tokens[3]);
  s[8] = send_replace(0, 4, 0, tokens[4], 100, 6, 10);
  drain();
  // The walker cancels every live order of a killed target, so each later
  // phase cancels an order placed after the previous kill was cleared.
  set_mode_now(0, MODE_MONITOR);
  renew_order(4, tokens[4]);
  s[9] = send_cancel(0, 4, tokens[4]);
  drain();
  set_mode_now(0, MODE_ENFORCE);

  // kills by register
  renew_order(5, tokens[5]);
  reg_write(RegKillGlobal, 1);
  s[10] = send_cancel(0, 5, tokens[5]);
  drain();
  reg_write(RegKillGlobal, 0);
  renew_order(6, tokens[6]);
  reg_write(RegKillSession, 8'h40);
  s[11] = send_cancel(0, 6, tokens[6]);
  drain();
  reg_write(RegKillSession, 0);
  renew_order(7, tokens[7]);
  s[12] = send_cancel(0, 7, tokens[7]);
  drain();

  expect_reason(0, s[0], RSN_ACCEPT, 1);
  expect_reason(0, s[1], RSN_SESSION_DISABLED, 0);
  expect_reason(0, s[2], RSN_SESSION_DISABLED, 0);
  expect_reason(0, s[3], RSN_UNKNOWN_TOKEN, 0);
  expect_reason(0, s[4], RSN_ACCEPT, 1);
  expect_reason(0, s[5], RSN_ACCEPT, 1);
  expect_reason(0, s[6], RSN_DRAIN, 0);
  expect_reason(0, s[7], RSN_ACCEPT, 1);
  expect_reason(0, s[8], RSN_KILL_ACCOUNT, 0);
  expect_reason(0, s[9], RSN_ACCEPT, 1);
  expect_reason(0, s[10], RSN_ACCEPT, 1);
  expect_reason(0, s[11], RSN_ACCEPT, 1);
  expect_reason(0, s[12], RSN_ACCEPT, 1);
  software.set_session(0, 0, 1, 0);
  software.set_session(0, 1, 1, 0);
  commit();
  close_all();
  check_state(4);
endtask

// READBACK UNDER FULL LOAD COMPLETES WITHIN THE BOUND
// Busy must read 0 by W + 30. A poll issued in c samples busy in c + 2 or later.
task automatic test_readback_bound();
  int tables[4] = '{TBL_ACCOUNT_ST, TBL_POSITION, TBL_FIRM_ST, TBL_RECORD};
  longint skips0, written, issued, worst;
  logic [31:0] value;
  pct_new = 50;
  pct_cancel = 25;
  pct_error = 0;
  fill_bg_pct = 150;
  for (int p = 0; p < 8; p++) begin
    sess[p].delay_max = 8;
    sess[p].fill_pct  = 90;
  end
  setup_default(6);
  feed.rate_pct = 50;
  skips0 = lpw_model_ring_stat(0);
  gen_budget = gen_count + 4000;
  set_traffic(1);
  repeat (1000) @(negedge clk);
  worst = 0;
  for (int i = 0; i < 40; i++) begin
    reg_write(RegTblSel, tables[i % 4]);
    reg_write(RegTblIndex, i % 4);
    axil.write(RegTblCmd, 1);
    axil_sync();
    written = last_write_cycle;
    do begin
      issued = cycle;
      reg_read(RegTblCmd, value);
      if (value[31] && issued + 2 >= written + 30)
        error($sformatf("readback %0d: busy at cycle %0d or later, written in %0d", i,
                        issued + 2, written));
    end while (value[31] && cycle - written < 2000);
    if (issued - written > worst) worst = issued - written;
    repeat ($urandom_range(40)) @(negedge clk);
  end
  set_traffic(0);
  feed.rate_pct = 0;
  drain();
  $display("readback bound: %0d slots left empty, last poll of a readback %0d cycles after it",
           lpw_model_ring_stat(0) - skips0, worst);
  if (lpw_model_ring_stat(0) == skips0) error("readback bound: the load never made the arbiter wait");
  check_state(NumAccounts < 8 ? NumAccounts : 8);
endtask

// READBACK VALUES UNDER FULL LOAD
// Each readback of exposure, rate state or a record takes the state after every op serialized
// ahead of its slot. The model takes the same state at the slot it predicts, and the data words
// must match it while orders, reports and feed updates run at full rate. Every other position
// readback picks a free way, which must read as zero, and records are compared in every state,
// closed ones and new terms without a replace pending included.
task automatic test_readback_values();
  int tables[5] = '{TBL_ACCOUNT_ST, TBL_POSITION, TBL_FIRM_ST, TblSessionSt, TBL_RECORD};
  int table_id, index, words, model_table, model_index, specified, compared, moved;
  int closed_records, settled_terms, free_ways;
  longint skips0, last_cycle, seen_short, seen_long, written;
  logic [511:0] data;
  string text;
  pct_new = 50;
  pct_cancel = 25;
  pct_error = 0;
  fill_bg_pct = 150;
  for (int p = 0; p < 8; p++) begin
    sess[p].delay_max = 8;
    sess[p].fill_pct  = 90;
  end
  setup_default(6);
  ring_random_setup();
  feed.rate_pct = 50;
  skips0 = lpw_model_ring_stat(0);
  gen_budget = gen_count + 6000;
  set_traffic(1);
  repeat (1000) @(negedge clk);
  compared = 0;
  closed_records = 0;
  settled_terms = 0;
  free_ways = 0;
  moved = 0;
  for (int i = 0; i < 100; i++) begin
    int live, account, instrument;
    bit want_valid;
    table_id = tables[i % 5];
    case (table_id)
      TBL_ACCOUNT_ST: index = (i / 5) % (NumAccounts < 8 ? NumAccounts : 8);
      TBL_POSITION: begin
        want_valid = (i / 5) % 2 == 0;
        index = $urandom_range(PosSets * 4 - 1);
        for (int k = 0; k < PosSets * 4; k++) begin
          if (lpw_model_position((index + k) % (PosSets * 4), seen_long, seen_short, live, account,
                                 instrument) == int'(want_valid)) begin
            index = (index + k) % (PosSets * 4);
            break;
          end
        end
      end
      TblSessionSt: index = (i / 5) % 8;
      TBL_RECORD: begin
        index = $urandom_range(255);
        for (int k = 0; k < 256; k++) begin
          if (lpw_model_record_session((index + k) % 256) >= 0) begin
            index = (index + k) % 256;
            break;
          end
        end
      end
      default: index = 0;
    endcase
    while (lpw_model_readback_pop(model_table, model_index, last_cycle, specified)) ;
    words = table_words_of(table_id);
    axil.results.delete();
    axil.write(RegTblSel, table_id);
    axil.write(RegTblIndex, index);
    axil.write(RegTblCmd, 1);
    axil_sync();
    written = last_write_cycle;
    axil.poll(RegTblCmd, 32'h8000_0000, 32'h4000_0000);
    for (int w = 0; w < words; w++) axil.read(RegTblData + 16'(4 * w));
    axil_sync();
    data = software.pop_words(words);
    for (int wait_cycles = 0; wait_cycles < 40; wait_cycles++) begin
      if (lpw_model_readback_pop(model_table, model_index, last_cycle, specified)) break;
      model_table = -1;
      @(negedge clk);
    end
    if (model_table < 0) begin
      error($sformatf("readback %0d: table %0d index %0d has no slot in the model", i, table_id,
                      index));
      continue;
    end
    if (model_table != table_id || model_index != index) begin
      error($sformatf("readback %0d: the model took table %0d index %0d, expected %0d %0d", i,
                      model_table, model_index, table_id, index));
      continue;
    end
    if (!specified) begin
      error($sformatf("readback %0d: table %0d index %0d is not specified in the model", i,
                      table_id, index));
      continue;
    end
    text = entry_diff(words, data);
    if (text != "") begin
      int seen[16];
      for (int w = 0; w < 16; w++) seen[w] = data[32*w+:32];
      error($sformatf(
            "readback %0d: table %0d index %0d, command in %0d, the model takes it after the ops serialized up to cycle %0d:%s; the data matches the model's state after cycles %0d to %0d",
            i, table_id, index, written, last_cycle, text, lpw_model_readback_match(seen, 0),
            lpw_model_readback_match(seen, 1)));
    end
    compared++;
    if (data[127:0] != 0) moved++;
    if (table_id == TBL_RECORD && data[322:321] == 2) closed_records++;
    if (table_id == TBL_RECORD && data[322:321] != 0 && !data[320]) settled_terms++;
    if (table_id == TBL_POSITION && !data[224]) free_ways++;
    repeat ($urandom_range(30)) @(negedge clk);
  end
  set_traffic(0);
  feed.rate_pct = 0;
  drain();
  $display("readback values: %0d compared, %0d non-zero, %0d closed records, %0d records without a replace pending, %0d free ways, %0d slots left empty",
           compared, moved, closed_records, settled_terms, free_ways, lpw_model_ring_stat(0) - skips0);
  if (settled_terms == 0) error("readback values: no record without a replace pending was compared");
  if (free_ways == 0) error("readback values: no free position way was compared");
  if (lpw_model_ring_stat(0) == skips0)
    error("readback values: the load never made the arbiter wait");
  if (moved < 40) error("readback values: fewer than 40 readbacks returned a non-zero entry");
  check_state(NumAccounts < 8 ? NumAccounts : 8);
  check_rate_state(NumAccounts < 8 ? NumAccounts : 8);
endtask

// FEED PORT WITH RANDOM ORDERS
task automatic run_feed_port();
  feed.rate_pct = 50;
  feed.malformed_pct = 10;
  feed.gap_pct = 20;
  run_random(300, 300, 0, 0);
  feed.rate_pct = 0;
  drain();
  check_feed_events();
  if (lpw_model_ring_stat(1) == 0) error("feed port: no price was written");
endtask

task automatic run_ring_test(string name, output bit found);
  found = 1;
  case (name)
    "rate_reasons": test_rate_reasons();
    "rate_burst": test_rate_burst();
    "rate_time_jump": test_rate_time_jump();
    "rate_forward": test_rate_forward();
    "rate_time_wrap": test_rate_time_wrap();
    "feed_host_write": test_feed_host_write();
    "rate_reject_free": test_rate_reject_free();
    "rate_commit": test_rate_commit();
    "rate_replace_cancel": test_rate_replace_cancel();
    "feed_race": test_feed_race();
    "feed_move": test_feed_move();
    "feed_unknown": test_feed_unknown();
    "feed_full_rate": test_feed_full_rate();
    "cancel_disabled": test_cancel_disabled();
    "readback_bound": test_readback_bound();
    "readback_values": test_readback_values();
    default: run_reset_test_named(name, found);
  endcase
endtask
