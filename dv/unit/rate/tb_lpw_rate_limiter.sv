// Unit testbench of the rate limiter against a bucket model written from the specification.
`timescale 1ns / 100ps

module tb_lpw_rate_limiter;

  import lpw_pkg::*;

  localparam int unsigned NumAccounts = 4;
  localparam int unsigned MaxInFlight = 8;

  // DUT
  logic                                         clk_i = 1'b0;
  logic                                         rst_ni = 1'b0;
  logic            [      TimeW-1:0]            time_i = '0;
  logic                                         op_valid_i = 1'b0;
  op_t                                          op_i = '0;
  logic                                         rate_req_o;
  logic                                         rate_bank_o;
  logic            [   SessionW-1:0]            rate_index_o;
  session_rate_t                                rate_i = '0;
  account_limits_t                              lim_i = '0;
  logic                                         check_i = 1'b0;
  logic            [      TimeW-1:0]            acct_tat_i = '0;
  logic                                         accept_i = 1'b0;
  logic                                         valid_o;
  logic                                         sess_fail_o;
  logic                                         acct_fail_o;
  logic                                         acct_move_o;
  logic            [      TimeW-1:0]            acct_tat_o;
  logic            [NumSessions-1:0][TimeW-1:0] sess_tat_o;

  lpw_rate_limiter dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .time_i      (time_i),
      .op_valid_i  (op_valid_i),
      .op_i        (op_i),
      .rate_req_o  (rate_req_o),
      .rate_bank_o (rate_bank_o),
      .rate_index_o(rate_index_o),
      .rate_i      (rate_i),
      .lim_i       (lim_i),
      .check_i     (check_i),
      .acct_tat_i  (acct_tat_i),
      .accept_i    (accept_i),
      .valid_o     (valid_o),
      .sess_fail_o (sess_fail_o),
      .acct_fail_o (acct_fail_o),
      .acct_move_o (acct_move_o),
      .acct_tat_o  (acct_tat_o),
      .sess_tat_o  (sess_tat_o)
  );

  always #1 clk_i = !clk_i;

  // MODEL STATE
  typedef struct {
    longint unsigned interval;
    longint unsigned burst;
  } param_t;

  typedef struct {
    int              grant;
    int              session;
    int              account;
    bit              bank;
    bit              check;
    bit              waive;
    bit              other_pass;
    longint unsigned t;
  } order_t;

  param_t          sess_param   [          2] [NumSessions];
  param_t          acct_param   [          2] [NumAccounts];
  longint unsigned sess_tat     [NumSessions];
  longint unsigned acct_tat     [NumAccounts];
  bit              active_bank;
  order_t          inflight     [          $];
  int              cyc;
  int              errors;
  int              orders;
  int              sess_rejects;
  int              acct_rejects;
  int              accepts;
  int              waived;
  int              behind_moves;
  int              forwarded;
  string           scenario;
  int              seed;
  int              slots;
  int              last_session;
  int              last_account;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  // Conformance on exact integers: t + B >= T
  function automatic bit conforms(longint unsigned t, longint unsigned burst, longint unsigned tat);
    logic [65:0] lhs;
    logic [65:0] rhs;
    lhs = 66'(t) + 66'(burst);
    rhs = 66'(tat);
    return lhs >= rhs;
  endfunction

  function automatic longint unsigned next_tat(longint unsigned t, longint unsigned interval,
                                               longint unsigned tat);
    return ((tat > t) ? tat : t) + interval;
  endfunction

  // STIMULUS CHOICES
  function automatic longint unsigned pick_interval();
    int r;
    r = $urandom_range(0, 99);
    if (scenario == "extreme") begin
      if (r < 20) return 0;
      if (r < 50) return 64'hFFFF_FFFF - longint'($urandom_range(0, 3));
      return longint'($urandom_range(1, 40));
    end
    if (r < 15) return 0;
    return longint'($urandom_range(1, 12));
  endfunction

  function automatic longint unsigned pick_burst(longint unsigned interval);
    int r;
    r = $urandom_range(0, 99);
    if (scenario == "extreme" && r < 30) return 64'hFFFF_FFFF - longint'($urandom_range(0, 3));
    if (r < 20) return 0;
    if (r < 40) begin
      longint unsigned burst;
      burst = interval * longint'($urandom_range(1, 4));
      return (burst > 64'hFFFF_FFFF) ? interval : burst;
    end
    return longint'($urandom_range(0, 60));
  endfunction

  task automatic write_bank(bit bank);
    for (int s = 0; s < NumSessions; s++) begin
      sess_param[bank][s].interval = pick_interval();
      sess_param[bank][s].burst = pick_burst(sess_param[bank][s].interval);
    end
    for (int a = 0; a < NumAccounts; a++) begin
      acct_param[bank][a].interval = pick_interval();
      acct_param[bank][a].burst = pick_burst(acct_param[bank][a].interval);
    end
  endtask

  // Time moves a few ns a cycle, with jumps in both directions
  function automatic longint unsigned next_time(longint unsigned now);
    int r;
    r = $urandom_range(0, 999);
    if (r < 4) return now - longint'($urandom_range(1, 200));
    if (r < 8) return now + longint'($urandom_range(100, 2000));
    return now + longint'($urandom_range(0, 3));
  endfunction

  // CYCLE LOOP
  // Inputs of a cycle are set at the falling edge ahead of the rising edge that samples them.
  task automatic run();
    int rewrite_at;
    rewrite_at = -1;
    for (int slot = 0; slot < slots || inflight.size() != 0; slot++) begin
      for (int phase = 0; phase < 2; phase++) begin
        @(negedge clk_i);
        cyc++;
        step(slot < slots, rewrite_at);
      end
    end
  endtask

  task automatic step(bit may_grant, inout int rewrite_at);
    op_valid_i = 1'b0;
    op_i       = '0;
    check_i    = 1'b0;
    acct_tat_i = longint'($urandom) << 32 | longint'($urandom);
    accept_i   = 1'b0;
    rate_i     = session_rate_t'({$urandom, $urandom});
    lim_i      = ($bits(account_limits_t))'({16{$urandom}});

    // session bucket registers match the model after every update
    for (int s = 0; s < NumSessions; s++) begin
      if (sess_tat_o[s] !== sess_tat[s]) begin
        fail($sformatf("session %0d bucket %0d, expected %0d", s, sess_tat_o[s], sess_tat[s]));
      end
    end

    // a bank flip between orders, with the new shadow rewritten once no order uses it
    if (may_grant && rewrite_at < cyc && $urandom_range(0, 299) == 0) begin
      active_bank = !active_bank;
      rewrite_at  = cyc + 12;
    end
    if (cyc == rewrite_at) write_bank(!active_bank);

    if (valid_o === 1'b1 && (inflight.size() == 0 || inflight[0].grant + 9 != cyc)) begin
      fail("result without an order in serializer cycle 2");
    end

    foreach (inflight[i]) begin
      order_t o;
      int age;
      o   = inflight[i];
      age = cyc - o.grant;
      case (age)
        1: begin
          op_valid_i        = 1'b1;
          op_i.op_class     = OP_ORDER;
          op_i.bank         = o.bank;
          op_i.hdr.session  = 8'(o.session);
          op_i.hdr.msg_type = ($urandom_range(0, 1) == 1) ? MSG_NEW : MSG_REPLACE;
          op_i.hdr.token    = $urandom;
          op_i.hdr.quantity = $urandom;
        end
        2: begin
          if (rate_req_o !== 1'b1 || rate_bank_o !== o.bank || rate_index_o !== SessionW'(o.session)) begin
            fail($sformatf(
                 "session rate read %b bank %b index %0d, expected bank %b index %0d",
                 rate_req_o,
                 rate_bank_o,
                 rate_index_o,
                 o.bank,
                 o.session
                 ));
          end
        end
        5: begin
          rate_i.rate_interval = 32'(sess_param[o.bank][o.session].interval);
          rate_i.rate_burst    = 32'(sess_param[o.bank][o.session].burst);
        end
        7: begin
          lim_i.rate_interval = 32'(acct_param[o.bank][o.account].interval);
          lim_i.rate_burst    = 32'(acct_param[o.bank][o.account].burst);
        end
        8: begin
          check_i    = o.check;
          acct_tat_i = acct_tat[o.account];
        end
        9: check_result(o);
        default: ;
      endcase
    end
    while (inflight.size() != 0 && cyc - inflight[0].grant >= 9) void'(inflight.pop_front());

    if (rate_req_o === 1'b1) begin
      bit expected;
      expected = 1'b0;
      foreach (inflight[i]) if (cyc - inflight[i].grant == 2) expected = 1'b1;
      if (!expected) fail("session rate read without an order");
    end

    // grant a new order in this even cycle
    if (may_grant && cyc % 2 == 0 && $urandom_range(
            0, 99
        ) < 70 && inflight.size() < MaxInFlight) begin
      order_t o;
      o.grant      = cyc;
      o.bank       = active_bank;
      // consecutive orders often share a session or an account
      o.session    = $urandom_range(0, 99) < 50 ? last_session : $urandom_range(0, NumSessions - 1);
      o.account    = $urandom_range(0, 99) < 50 ? last_account : $urandom_range(0, NumAccounts - 1);
      o.check      = $urandom_range(0, 99) < 85;
      o.waive      = $urandom_range(0, 99) < 20;
      o.other_pass = $urandom_range(0, 99) < 85;
      o.t          = time_i;
      last_session = o.session;
      last_account = o.account;
      inflight.push_back(o);
      orders++;
    end
  endtask

  task automatic check_result(order_t o);
    param_t sp;
    param_t ap;
    bit sess_on;
    bit acct_on;
    bit exp_sess_fail;
    bit exp_acct_fail;
    bit accept;
    longint unsigned exp_acct_next;
    sp = sess_param[o.bank][o.session];
    ap = acct_param[o.bank][o.account];
    sess_on = sp.interval != 0;
    acct_on = ap.interval != 0;
    exp_sess_fail = o.check && sess_on && !conforms(o.t, sp.burst, sess_tat[o.session]);
    exp_acct_fail = o.check && acct_on && !conforms(o.t, ap.burst, acct_tat[o.account]);
    exp_acct_next = next_tat(o.t, ap.interval, acct_tat[o.account]);

    if (valid_o !== 1'b1) fail("no result in serializer cycle 2");
    if (sess_fail_o !== exp_sess_fail) begin
      fail($sformatf(
           "session fail %b, expected %b (t %0d, B %0d, T %0d)",
           sess_fail_o,
           exp_sess_fail,
           o.t,
           sp.burst,
           sess_tat[o.session]
           ));
    end
    if (acct_fail_o !== exp_acct_fail) begin
      fail($sformatf(
           "account fail %b, expected %b (t %0d, B %0d, T %0d)",
           acct_fail_o,
           exp_acct_fail,
           o.t,
           ap.burst,
           acct_tat[o.account]
           ));
    end
    if (acct_move_o !== (o.check && acct_on)) fail($sformatf("account move %b", acct_move_o));
    if (o.check && acct_on && acct_tat_o !== exp_acct_next) begin
      fail($sformatf("account next %0d, expected %0d", acct_tat_o, exp_acct_next));
    end

    // the loop accepts when every other check passes, RATE_SESSION is never waived
    accept   = o.other_pass && !exp_sess_fail && (o.waive || !exp_acct_fail);
    accept_i = accept;
    if (exp_sess_fail) sess_rejects++;
    else if (exp_acct_fail) acct_rejects++;
    if (accept) accepts++;
    if (accept && exp_acct_fail) waived++;
    if (accept && o.check) begin
      if (sess_on) begin
        if (sess_tat[o.session] < o.t) behind_moves++;
        sess_tat[o.session] = next_tat(o.t, sp.interval, sess_tat[o.session]);
      end
      if (acct_on) acct_tat[o.account] = exp_acct_next;
    end
  endtask

  // RESET AND RUN
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", slots)) slots = 20000;
    void'($urandom(seed));
    cyc = -100;
    errors = 0;
    active_bank = 1'b0;
    write_bank(1'b0);
    write_bank(1'b1);
    foreach (sess_tat[s]) sess_tat[s] = 0;
    foreach (acct_tat[a]) acct_tat[a] = 0;
    last_session = 0;
    last_account = 0;
    time_i = (scenario == "extreme") ? 64'hFFFF_FFFF_FFFF_F000 : 64'd1_000_000;

    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);
    cyc = 0;

    // time is set for each cycle before its orders are granted
    fork
      begin : clock_time
        forever begin
          @(posedge clk_i);
          #0.2 time_i = next_time(time_i);
        end
      end
    join_none
    run();
    disable fork;

    $display(
        "orders %0d, accepts %0d, session rejects %0d, account rejects %0d, waived %0d, late moves %0d",
        orders, accepts, sess_rejects, acct_rejects, waived, behind_moves);
    if (sess_rejects == 0 || acct_rejects == 0 || waived == 0 || behind_moves == 0) begin
      fail("a rate case was never reached");
    end
    if (errors == 0)
      $display("TEST PASSED: %0d orders, %0d rate rejects", orders, sess_rejects + acct_rejects);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'd4_000_000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
