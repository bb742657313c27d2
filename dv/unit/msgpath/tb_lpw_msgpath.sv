// Testbench for ingress and egress together, with the core replaced by a verdict model.
`timescale 1ns / 100ps

module tb_lpw_msgpath;

  import lpw_pkg::*;
  import msgpath_tb_pkg::*;

  parameter int unsigned PayloadDepth = 64;
  parameter int unsigned RejFifoDepth = 8;
  parameter int unsigned CancelQueueDepth = 16;

  localparam int InitLength = 12;
  localparam longint Watchdog = 600000;
  localparam logic [7:0] CancelTokenTag = 8'hFF;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #5 clk = !clk;

  logic                                       rst_n;
  logic                                       init;
  logic                                       phase;
  logic         [      TimeW-1:0]             time_now;
  logic         [           31:0]             stall_limit;
  logic         [   NumPorts-1:0]             strat_tvalid;
  logic         [   NumPorts-1:0]             strat_tready;
  logic         [   NumPorts-1:0][ BeatW-1:0] strat_tdata;
  logic         [   NumPorts-1:0]             strat_tlast;
  logic         [   NumPorts-1:0]             rej_credit_ok;
  logic                                       audit_ok;
  logic                                       grant;
  logic         [      PortW-1:0]             grant_port;
  logic                                       grant_forward;
  logic         [   SessionW-1:0]             grant_session;
  logic                                       op_valid;
  op_t                                        op;
  logic         [   NumPorts-1:0]             pay_valid;
  logic         [   NumPorts-1:0]             pay_ready;
  logic         [   NumPorts-1:0][ BeatW-1:0] pay_data;
  logic         [   NumPorts-1:0]             pay_last;
  logic                                       verdict_valid;
  verdict_t                                   verdict;
  logic                                       kill_active;
  logic                                       kill_event;
  logic         [NumSessions-1:0]             cancel_valid;
  logic         [NumSessions-1:0]             cancel_ready;
  logic         [NumSessions-1:0][TokenW-1:0] cancel_token;
  logic                                       release_valid;
  release_req_t                               release_req;
  logic                                       release_ready;
  logic                                       late_abort;
  logic         [NumSessions-1:0]             sess_tvalid;
  logic         [NumSessions-1:0]             sess_tready;
  logic         [NumSessions-1:0][ BeatW-1:0] sess_tdata;
  logic         [NumSessions-1:0]             sess_tlast;
  logic         [NumSessions-1:0]             sess_tuser;
  logic         [   NumPorts-1:0]             rej_tvalid;
  logic         [   NumPorts-1:0]             rej_tready;
  logic         [   NumPorts-1:0][ BeatW-1:0] rej_tdata;
  logic         [   NumPorts-1:0]             rej_tlast;

  lpw_ingress #(
      .PayloadDepth(PayloadDepth)
  ) u_ingress (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_i         (init),
      .phase_i        (phase),
      .strat_tvalid_i (strat_tvalid),
      .strat_tready_o (strat_tready),
      .strat_tdata_i  (strat_tdata),
      .strat_tlast_i  (strat_tlast),
      .rej_credit_ok_i(rej_credit_ok),
      .audit_ok_i     (audit_ok),
      .readback_i     (1'b0),
      .kill_global_i  (1'b0),
      .kill_session_i ('0),
      .bank_i         (1'b0),
      .grant_o        (grant),
      .grant_port_o   (grant_port),
      .grant_forward_o(grant_forward),
      .grant_session_o(grant_session),
      .op_valid_o     (op_valid),
      .op_o           (op),
      .pay_valid_o    (pay_valid),
      .pay_ready_i    (pay_ready),
      .pay_data_o     (pay_data),
      .pay_last_o     (pay_last)
  );

  lpw_egress #(
      .PayloadDepth    (PayloadDepth),
      .RejFifoDepth    (RejFifoDepth),
      .CancelQueueDepth(CancelQueueDepth)
  ) u_egress (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_i         (init),
      .time_i         (time_now),
      .stall_limit_i  (stall_limit),
      .grant_i        (grant),
      .grant_port_i   (grant_port),
      .grant_forward_i(grant_forward),
      .grant_session_i(grant_session),
      .pay_valid_i    (pay_valid),
      .pay_ready_o    (pay_ready),
      .pay_data_i     (pay_data),
      .pay_last_i     (pay_last),
      .verdict_valid_i(verdict_valid),
      .verdict_i      (verdict),
      .rej_credit_ok_o(rej_credit_ok),
      .kill_active_i  (kill_active),
      .kill_event_i   (kill_event),
      .cancel_valid_i (cancel_valid),
      .cancel_ready_o (cancel_ready),
      .cancel_token_i (cancel_token),
      .release_valid_o(release_valid),
      .release_o      (release_req),
      .release_ready_i(release_ready),
      .late_abort_o   (late_abort),
      .sess_tvalid_o  (sess_tvalid),
      .sess_tready_i  (sess_tready),
      .sess_tdata_o   (sess_tdata),
      .sess_tlast_o   (sess_tlast),
      .sess_tuser_o   (sess_tuser),
      .rej_tvalid_o   (rej_tvalid),
      .rej_tready_i   (rej_tready),
      .rej_tdata_o    (rej_tdata),
      .rej_tlast_o    (rej_tlast)
  );

  // TESTBENCH STATE
  typedef struct {
    logic [BeatW-1:0] data;
    logic             last;
    logic             user;
    longint           cycle;
  } out_beat_t;

  typedef struct {
    logic [TokenW-1:0] token;
    longint            push_cycle;
    tb_msg             barrier[$];
  } cancel_t;

  string test_name;
  int seed;
  int msgs_per_port;
  int errors = 0;
  longint cycle = 0;
  longint init_end;
  int init_left;
  bit in_reset;
  int reset_count = 0;
  longint reset_at[2];  // resets that every reset run has
  int drain = 0;

  // stimulus
  tb_msg todo[NumPorts][$];
  tb_msg current[NumPorts];
  int beat_index[NumPorts];
  int gap_left[NumPorts];
  bit presenting[NumPorts];
  int valid_percent;
  int sess_ready_percent;
  int rej_ready_percent;
  int release_ready_percent;
  int accept_percent;
  int gap_percent;
  int hold_session;  // session whose tready is held low, or -1
  bit one_at_a_time;

  // expectations
  tb_msg by_token[logic [TokenW-1:0]];
  tb_msg all_msgs[$];
  verdict_t verdict_at[longint];
  tb_msg verdict_msg_at[longint];
  tb_msg rejects_due[NumPorts][$];
  int rej_level[NumPorts];
  longint inflight_v[NumPorts][$];
  tb_msg routed[NumSessions][$];  // forwarded messages granted to a lane, not yet out
  int out_count[logic [TokenW-1:0]];
  int late_reject_count[logic [TokenW-1:0]];
  int release_count[logic [TokenW-1:0]];
  bit cut_seen[logic [TokenW-1:0]];
  longint first_valid[logic [TokenW-1:0]];
  int last_start_seq[NumPorts];
  int late_abort_pulses = 0;
  int releases = 0;
  int cuts = 0;
  int stall_cuts = 0;
  int exact_checks = 0;
  int credit_low_cycles = 0;
  bit release_seen_valid = 1'b0;  // release valid in an earlier cycle without being taken

  // monitors
  out_beat_t sess_beats[NumSessions][$];
  longint sess_beat0_valid[NumSessions];
  longint sess_final_valid[NumSessions];
  logic [BeatW-1:0] rej_beat0[NumPorts];
  bit rej_half[NumPorts];
  longint rej_expect_cycle[NumPorts];
  logic [TokenW-1:0] rej_expect_token[NumPorts];

  // walker cancels
  cancel_t cancel_pending[NumSessions][$];  // pushed, not yet seen
  int cancel_seq = 0;
  int cancels_seen = 0;
  tb_msg kill_barrier[NumSessions][$];

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // STIMULUS
  function automatic shape_e random_shape();
    int weights[] = '{35, 10, 30, 4, 4, 4, 3, 3, 4, 3};
    int rejstall_weights[] = '{20, 5, 20, 2, 2, 2, 2, 2, 35, 10};
    if (test_name == "latency" || test_name == "walker") return ShapeNew;
    if (test_name == "rejstall") return shape_e'(pick_weighted(rejstall_weights));
    return shape_e'(pick_weighted(weights));
  endfunction

  function automatic void build_traffic();
    for (int p = 0; p < NumPorts; p++) begin
      int ports = (test_name == "latency") ? 1 : NumPorts;
      if (p >= ports) continue;
      for (int i = 0; i < msgs_per_port; i++) begin
        int session = int'($urandom_range(0, NumSessions - 1));
        tb_msg m;
        if (test_name == "walker") session = 0;
        m = make_msg(p, i, random_shape(), session);
        if ((m.shape == ShapeNew || m.shape == ShapeReplace) && int'($urandom_range(
                0, 99
            )) < gap_percent) begin
          m.gap_beat = int'($urandom_range(4, 7));
          m.gap_len = ($urandom_range(0, 1) == 0) ? int'($urandom_range(1, 15)) :
              int'($urandom_range(int'(stall_limit) + 60, int'(stall_limit) + 200));
        end
        todo[p].push_back(m);
      end
    end
  endfunction

  function automatic bit port_quiet(int p);
    foreach (all_msgs[i]) begin
      tb_msg m = all_msgs[i];
      if (m.port == p && m.sent && !m.granted) return 1'b0;
      if (m.port == p && m.granted && ingress_reason(
              m
          ) == RSN_ACCEPT && out_count.exists(
              m.token()
          ) == 0) begin
        return 1'b0;
      end
      if (m.port == p && m.granted && cycle <= m.v_cycle + 4) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drive();
    rst_n = !in_reset;
    init = in_reset || (init_left > 0);
    phase = !init && ((cycle - init_end) % 2 == 1);
    time_now = 64'(cycle);

    for (int p = 0; p < NumPorts; p++) begin
      if (current[p] == null && todo[p].size() != 0 && !in_reset && (!one_at_a_time || port_quiet(
              p
          ))) begin
        current[p] = todo[p].pop_front();
        beat_index[p] = 0;
        gap_left[p] = 0;
        all_msgs.push_back(current[p]);
        by_token[current[p].token()] = current[p];
      end
      if (!presenting[p] && current[p] != null) begin
        if (gap_left[p] > 0) begin
          gap_left[p]--;
        end else if (int'($urandom_range(0, 99)) < valid_percent) begin
          presenting[p] = 1'b1;
        end
      end
      strat_tvalid[p] = presenting[p];
      strat_tdata[p]  = presenting[p] ? current[p].beats[beat_index[p]] : '0;
      strat_tlast[p]  = presenting[p] && (beat_index[p] == current[p].len - 1);
      rej_tready[p]   = int'($urandom_range(0, 99)) < rej_ready_percent;
      // one strategy stops reading its rejects for a while
      if (test_name == "backpressure" && p == 3 && cycle >= 500 && cycle < 4000)
        rej_tready[p] = 1'b0;
    end

    for (int s = 0; s < NumSessions; s++) begin
      sess_tready[s] = int'($urandom_range(0, 99)) < sess_ready_percent;
      if (s == hold_session) sess_tready[s] = 1'b0;
    end
    release_ready = int'($urandom_range(0, 99)) < release_ready_percent;
    audit_ok = (test_name == "latency") || (int'($urandom_range(0, 99)) < 95);

    // verdict of this cycle
    verdict_valid = verdict_at.exists(cycle);
    verdict = verdict_valid ? verdict_at[cycle] : '0;
  endtask

  // VERDICT MODEL
  function automatic void take_op();
    tb_msg m;
    verdict_t v = '0;
    reason_e reject_reasons[] = '{
        RSN_SESSION_DISABLED,
        RSN_KILL_GLOBAL,
        RSN_CREDIT_LIMIT,
        RSN_DUP_TOKEN
    };
    if (!by_token.exists(op.hdr.token)) begin
      fail($sformatf("op for unknown token %h", op.hdr.token));
      return;
    end
    m = by_token[op.hdr.token];
    if (m.granted) fail("message granted twice");
    m.granted = 1'b1;
    m.g_cycle = cycle - 1;
    m.v_cycle = m.g_cycle + 10 + longint'(op.hold);
    if (m.v_cycle != m.h_cycle + 12 + 2 * ((m.g_cycle - m.h_cycle - 1) / 2)) begin
      fail("verdict cycle is not H + 12 + 2n");
    end
    if (op.framing_reason != RSN_ACCEPT) begin
      m.accept = 1'b0;
      m.reason = op.framing_reason;
    end else if (int'($urandom_range(0, 99)) < accept_percent) begin
      m.accept = 1'b1;
      m.reason = RSN_ACCEPT;
    end else begin
      m.accept = 1'b0;
      m.reason = reject_reasons[$urandom_range(0, reject_reasons.size()-1)];
    end
    v.port = op.port;
    v.accept = m.accept;
    v.reason = m.reason;
    v.kind = op.kind;
    v.session = op.hdr.session;
    v.msg_type = op.hdr.msg_type;
    v.token = op.hdr.token;
    verdict_at[m.v_cycle] = v;
    verdict_msg_at[m.v_cycle] = m;
    inflight_v[m.port].push_back(m.v_cycle);
    if (ingress_reason(m) == RSN_ACCEPT) routed[m.session_byte()].push_back(m);
  endfunction

  // EXPECTED SESSION OUTPUT
  function automatic void expected_beats(tb_msg m, bit cut_at_gap, ref out_beat_t beats[$]);
    int n;
    beats.delete();
    if (cut_at_gap) begin
      for (int b = 0; b < m.gap_beat; b++) beats.push_back('{m.beats[b], 1'b0, 1'b0, 0});
      beats.push_back('{'0, 1'b1, 1'b1, 0});
      return;
    end
    case (m.shape)
      ShapeOrderEarlyEnd: n = m.len;
      ShapeOrderLong: n = 8;
      default: n = m.len;
    endcase
    for (int b = 0; b < n; b++) beats.push_back('{m.beats[b], 1'b0, 1'b0, 0});
    beats[n-1].last = 1'b1;
    beats[n-1].user = (m.shape == ShapeOrderEarlyEnd || m.shape == ShapeOrderLong) ? 1'b1 :
        !m.accept;
  endfunction

  function automatic bit beats_match(ref out_beat_t got[$], ref out_beat_t want[$]);
    if (got.size() != want.size()) return 1'b0;
    foreach (got[i]) begin
      if (got[i].data !== want[i].data || got[i].last !== want[i].last ||
          got[i].user !== want[i].user) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit is_cut(tb_msg m);
    return m.shape == ShapeOrderEarlyEnd || m.shape == ShapeOrderLong || cut_seen.exists(m.token());
  endfunction

  task automatic session_message(int s);
    out_beat_t got[$] = sess_beats[s];
    out_beat_t want[$];
    logic [TokenW-1:0] token = got[0].data[63:32];
    tb_msg m;

    // walker cancel
    if (token[31:24] == CancelTokenTag) begin
      cancel_t c;
      cancels_seen++;
      if (cancel_pending[s].size() == 0 || cancel_pending[s][0].token != token) begin
        fail($sformatf("session %0d cancel %h out of order", s, token));
        return;
      end
      c = cancel_pending[s].pop_front();
      if (got.size() != 4 || got[0].data !== {token, 8'd0, 8'd0, 8'(s), MSG_CANCEL} ||
          got[1].data !== '0 || got[3].last !== 1'b1 || got[3].user !== 1'b0) begin
        fail($sformatf("session %0d cancel %h malformed", s, token));
      end
      foreach (c.barrier[i]) begin
        if (!out_count.exists(c.barrier[i].token())) begin
          fail($sformatf(
               "cancel %h overtook message %h granted before its kill", token, c.barrier[i].token()
               ));
        end
      end
      return;
    end

    if (!by_token.exists(token)) begin
      fail($sformatf("session %0d message with unknown token %h", s, token));
      return;
    end
    m = by_token[token];
    if (out_count.exists(token)) fail($sformatf("message %h forwarded twice", token));
    out_count[token] = 1;
    if (!m.granted) fail($sformatf("message %h forwarded without a grant", token));
    if (ingress_reason(m) != RSN_ACCEPT)
      fail($sformatf("message %h should not be forwarded", token));
    if (m.session_byte() != 8'(s)) fail($sformatf("message %h on session %0d", token, s));
    if (m.seq <= last_start_seq[m.port]) begin
      fail($sformatf("port %0d message %0d started after %0d", m.port, m.seq, last_start_seq[m.port]
           ));
    end

    // lane must hold the message until its header was granted
    if (sess_beat0_valid[s] < m.g_cycle + 3) begin
      fail($sformatf(
           "message %h beat 0 at %0d before G+3 (G %0d)", token, sess_beat0_valid[s], m.g_cycle));
    end

    expected_beats(m, 1'b0, want);
    if (!beats_match(got, want)) begin
      out_beat_t cut_want[$];
      if (m.gap_beat >= 0 && m.gap_len > int'(stall_limit)) expected_beats(m, 1'b1, cut_want);
      if (cut_want.size() != 0 && beats_match(got, cut_want)) begin
        cut_seen[token] = 1'b1;
        stall_cuts++;
      end else begin
        fail($sformatf(
             "session %0d message %h (%s, accept %b) has %0d beats, wrong content",
             s,
             token,
             m.shape.name(),
             m.accept,
             got.size()
             ));
        foreach (got[i]) $display("  got  %h %b %b", got[i].data, got[i].last, got[i].user);
        foreach (want[i]) $display("  want %h %b %b", want[i].data, want[i].last, want[i].user);
      end
    end
    if (is_cut(m)) cuts++;

    // final beat held until V
    if (!is_cut(m) && sess_final_valid[s] < m.v_cycle + 1) begin
      fail($sformatf(
           "message %h final beat at %0d before V+1 (V %0d)", token, sess_final_valid[s], m.v_cycle
           ));
    end
    first_valid[token]  = sess_beat0_valid[s];
    m.final_valid_cycle = sess_final_valid[s];

    if (test_name == "latency") begin
      exact_checks++;
      if (sess_beat0_valid[s] != m.g_cycle + 3) begin
        fail($sformatf("idle lane: beat 0 at G+%0d", sess_beat0_valid[s] - m.g_cycle));
      end
      if (!is_cut(m) && m.gap_beat < 0 && sess_final_valid[s] != m.v_cycle + 1) begin
        fail($sformatf("final beat at V+%0d", sess_final_valid[s] - m.v_cycle));
      end
      // a stall cut comes exactly stall_limit cycles after the last beat taken
      if (cut_seen.exists(
              token
          ) && got[got.size()-1].cycle - got[got.size()-2].cycle != longint'(stall_limit)) begin
        fail($sformatf(
             "stall cut %0d cycles after the last beat, limit %0d",
             got[got.size()-1].cycle - got[got.size()-2].cycle,
             stall_limit
             ));
      end
    end

    for (int i = 0; i < routed[s].size(); i++) begin
      if (routed[s][i] == m) begin
        routed[s].delete(i);
        break;
      end
    end
  endtask

  // MONITORS
  task automatic sample ();
    if (in_reset || init) begin
      if (strat_tready !== '0) fail("strategy tready high in reset or init");
      if (cancel_ready !== '0) fail("cancel ready high in reset or init");
      if (sess_tvalid !== '0 || rej_tvalid !== '0 || release_valid !== 1'b0) begin
        fail("output valid in reset or init");
      end
    end

    // late-abort reject pushed in the previous cycle
    if (late_abort) begin
      late_abort_pulses++;
      rej_level[release_req.port]++;
    end

    // an op seen in G+1 is in flight from this cycle on
    if (op_valid === 1'b1) take_op();

    // reject credit, from the level and in-flight counts of the model
    for (int p = 0; p < NumPorts; p++) begin
      bit want;
      while (inflight_v[p].size() != 0 && inflight_v[p][0] < cycle)
      void'(inflight_v[p].pop_front());
      want = (RejFifoDepth - rej_level[p] - inflight_v[p].size()) >= 2;
      if (!in_reset && !want) credit_low_cycles++;
      if (!in_reset && rej_credit_ok[p] !== want) begin
        fail($sformatf(
             "port %0d credit %b, model %b (level %0d inflight %0d)",
             p,
             rej_credit_ok[p],
             want,
             rej_level[p],
             inflight_v[p].size()
             ));
      end
    end

    // verdicts given in this cycle
    if (verdict_valid) begin
      tb_msg m = verdict_msg_at[cycle];
      if (!m.accept) begin
        if (rej_level[m.port] == 0 && !rej_tvalid[m.port]) begin
          rej_expect_cycle[m.port] = cycle + 1;
          rej_expect_token[m.port] = m.token();
        end
        rejects_due[m.port].push_back(m);
        rej_level[m.port]++;
      end
      verdict_at.delete(cycle);
      verdict_msg_at.delete(cycle);
    end

    // strategy ports
    for (int p = 0; p < NumPorts; p++) begin
      if (strat_tvalid[p] && strat_tready[p]) begin
        tb_msg m = current[p];
        if (beat_index[p] == header_last_beat(m)) m.h_cycle = cycle;
        presenting[p] = 1'b0;
        beat_index[p]++;
        if (beat_index[p] == m.len) begin
          m.sent = 1'b1;
          current[p] = null;
        end else if (beat_index[p] == m.gap_beat) begin
          gap_left[p] = m.gap_len;
        end
      end
    end

    // session ports
    for (int s = 0; s < NumSessions; s++) begin
      if (sess_tvalid[s] && sess_beats[s].size() == 0 && sess_beat0_valid[s] < 0) begin
        sess_beat0_valid[s] = cycle;
      end
      if (sess_tvalid[s] && sess_tlast[s] && sess_final_valid[s] < 0) sess_final_valid[s] = cycle;
      if (sess_tvalid[s] && sess_tready[s]) begin
        sess_beats[s].push_back('{sess_tdata[s], sess_tlast[s], sess_tuser[s], cycle});
        if (sess_tlast[s]) begin
          session_message(s);
          sess_beats[s].delete();
          sess_beat0_valid[s] = -1;
          sess_final_valid[s] = -1;
        end
      end
    end

    // reject ports
    for (int p = 0; p < NumPorts; p++) begin
      if (rej_expect_cycle[p] == cycle) begin
        exact_checks++;
        if (!rej_tvalid[p] || rej_tdata[p][63:32] !== rej_expect_token[p]) begin
          fail($sformatf("port %0d reject beat 0 not valid in V+1", p));
        end
      end
      if (rej_tvalid[p] && rej_tready[p]) begin
        if (!rej_half[p]) begin
          rej_beat0[p] = rej_tdata[p];
          rej_half[p]  = 1'b1;
          if (rej_tlast[p]) fail("reject tlast on beat 0");
        end else begin
          logic [TokenW-1:0] token = rej_beat0[p][63:32];
          reason_e reason = reason_e'(rej_beat0[p][21:16]);
          rej_half[p] = 1'b0;
          rej_level[p]--;
          if (!rej_tlast[p]) fail("reject without tlast on beat 1");
          if (rej_beat0[p][7:0] != RejectMsgType) fail("reject type byte");
          if (reason == RSN_LATE_ABORT) begin
            if (!by_token.exists(token)) fail($sformatf("late abort for unknown token %h", token));
            else begin
              tb_msg m = by_token[token];
              late_reject_count[token] = late_reject_count.exists(token) ?
                  late_reject_count[token] + 1 : 1;
              if (m.port != p) fail("late abort on the wrong port");
              if (rej_beat0[p][15:8] != m.session_byte() || rej_beat0[p][31:24] != m.type_byte())
                fail("late abort reject fields");
            end
          end else if (rejects_due[p].size() == 0) begin
            fail($sformatf("port %0d unexpected reject %h", p, rej_beat0[p]));
          end else begin
            tb_msg m = rejects_due[p].pop_front();
            logic [BeatW-1:0] want0 = {
              m.token(), m.type_byte(), 2'b00, m.reason, m.session_byte(), RejectMsgType
            };
            if (rej_beat0[p] !== want0 || rej_tdata[p] !== 64'(m.v_cycle)) begin
              fail($sformatf(
                   "port %0d reject %h/%0d, expected %h/%0d",
                   p,
                   rej_beat0[p],
                   rej_tdata[p],
                   want0,
                   m.v_cycle
                   ));
            end
          end
        end
      end
    end

    // release toward the execution path
    if (release_valid && release_ready) begin
      logic [TokenW-1:0] token = release_req.token;
      releases++;
      if (!by_token.exists(token)) begin
        fail($sformatf("release for unknown token %h", token));
      end else begin
        tb_msg m = by_token[token];
        release_count[token] = release_count.exists(token) ? release_count[token] + 1 : 1;
        if (int'(release_req.port) != m.port || release_req.session != m.session_byte()[2:0] ||
            release_req.kind != kind_of(
                m.type_byte()
            )) begin
          fail($sformatf("release fields for %h", token));
        end
        if (test_name == "latency") begin
          longint issue = (m.final_valid_cycle > m.v_cycle + 1) ? m.final_valid_cycle :
              m.v_cycle + 1;
          exact_checks++;
          if (!release_seen_valid && cycle != issue + 1) begin
            fail($sformatf(
                 "release at %0d, expected %0d (cut valid %0d, V %0d)",
                 cycle,
                 issue + 1,
                 m.final_valid_cycle,
                 m.v_cycle
                 ));
          end
        end
      end
      release_seen_valid = 1'b0;
    end

    if (release_valid && !release_ready) release_seen_valid = 1'b1;

    // walker cancels
    for (int s = 0; s < NumSessions; s++) begin
      if (cancel_valid[s] && cancel_ready[s]) begin
        cancel_t c;
        c.token = cancel_token[s];
        c.push_cycle = cycle;
        c.barrier = kill_barrier[s];
        cancel_pending[s].push_back(c);
      end
    end
    if (kill_event) begin
      for (int s = 0; s < NumSessions; s++) begin
        kill_barrier[s] = routed[s];
        if (grant && grant_forward && int'(grant_session) == s) begin
          // granted in the kill cycle: the op shows up next cycle, so it is added there
        end
      end
    end
  endtask

  // WALKER STIMULUS
  task automatic drive_walker();
    kill_event = 1'b0;
    for (int s = 0; s < NumSessions; s++) begin
      if (!(cancel_valid[s] && !cancel_ready[s])) begin
        cancel_valid[s] = 1'b0;
      end
    end
    if (in_reset || init) begin
      cancel_valid = '0;
      return;
    end
    if (test_name == "walker") begin
      // session 0 stalls mid-message, a kill lands, a cancel is queued, then the session resumes
      if (cycle - init_end == 150) kill_event = 1'b1;
      if (cycle - init_end == 152) begin
        cancel_valid[0] = 1'b1;
        cancel_token[0] = {CancelTokenTag, 24'(cancel_seq++)};
        kill_active = 1'b1;
      end
      hold_session = (cycle - init_end >= 40 && cycle - init_end < 300) ? 0 : -1;
    end else if (test_name == "random" || test_name == "reset") begin
      if ($urandom_range(0, 999) == 0) kill_event = 1'b1;
      kill_active = ($urandom_range(0, 3) == 0);
      for (int s = 0; s < NumSessions; s++) begin
        if (!cancel_valid[s] && $urandom_range(0, 199) == 0) begin
          cancel_valid[s] = 1'b1;
          cancel_token[s] = {CancelTokenTag, 24'(cancel_seq++)};
        end
      end
    end
  endtask

  function automatic void flush_for_reset();
    for (int p = 0; p < NumPorts; p++) begin
      current[p] = null;
      presenting[p] = 1'b0;
      rejects_due[p].delete();
      rej_level[p] = 0;
      inflight_v[p].delete();
      rej_half[p] = 1'b0;
      rej_expect_cycle[p] = -1;
      last_start_seq[p] = -1;
    end
    for (int s = 0; s < NumSessions; s++) begin
      routed[s].delete();
      sess_beats[s].delete();
      sess_beat0_valid[s] = -1;
      sess_final_valid[s] = -1;
      cancel_pending[s].delete();
      kill_barrier[s].delete();
    end
    // a release cut off by the reset is not counted
    late_abort_pulses = releases;

    // every message started so far is given up
    all_msgs.delete();
    by_token.delete();
    verdict_at.delete();
    verdict_msg_at.delete();
    out_count.delete();
    late_reject_count.delete();
    release_count.delete();
    cut_seen.delete();
  endfunction

  function automatic bit all_done();
    for (int p = 0; p < NumPorts; p++) begin
      if (todo[p].size() != 0 || current[p] != null || rejects_due[p].size() != 0 ||
          rej_level[p] != 0) begin
        return 1'b0;
      end
    end
    for (int s = 0; s < NumSessions; s++) begin
      if (routed[s].size() != 0 || cancel_pending[s].size() != 0 || cancel_valid[s]) return 1'b0;
    end
    if (verdict_at.size() != 0 || release_valid) return 1'b0;
    foreach (all_msgs[i]) begin
      if (!all_msgs[i].granted) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void final_checks();
    foreach (all_msgs[i]) begin
      tb_msg m = all_msgs[i];
      logic [TokenW-1:0] t = m.token();
      bit fwd = (ingress_reason(m) == RSN_ACCEPT);
      bit late = m.accept && fwd && is_cut(m);
      if (fwd != out_count.exists(t)) fail($sformatf("message %h forwarded %0d times", t, fwd));
      if ((late ? 1 : 0) != (late_reject_count.exists(t) ? late_reject_count[t] : 0)) begin
        fail($sformatf("message %h (%s) late-abort rejects wrong", t, m.shape.name()));
      end
      if ((late ? 1 : 0) != (release_count.exists(t) ? release_count[t] : 0)) begin
        fail($sformatf("message %h (%s) releases wrong", t, m.shape.name()));
      end
    end
    if (late_abort_pulses != releases) fail("late_abort pulses differ from releases");
  endfunction

  // MAIN LOOP
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("msgs=%d", msgs_per_port)) msgs_per_port = 250;
    void'($urandom(seed));

    valid_percent = 80;
    sess_ready_percent = 80;
    rej_ready_percent = 70;
    release_ready_percent = 60;
    accept_percent = 60;
    gap_percent = 0;
    hold_session = -1;
    one_at_a_time = 1'b0;
    stall_limit = 1000;
    kill_active = 1'b0;
    kill_event = 1'b0;
    cancel_valid = '0;
    cancel_token = '0;
    case (test_name)
      "latency": begin
        stall_limit = 40;
        gap_percent = 30;
        accept_percent = 70;
        valid_percent = 100;
        sess_ready_percent = 100;
        rej_ready_percent = 100;
        release_ready_percent = 100;
        one_at_a_time = 1'b1;
        msgs_per_port = 60;
      end
      "stall": begin
        stall_limit   = 40;
        gap_percent   = 40;
        msgs_per_port = 120;
      end
      "backpressure": begin
        sess_ready_percent = 25;
        rej_ready_percent = 20;
        release_ready_percent = 20;
        accept_percent = 50;
      end
      "rejstall": begin
        rej_ready_percent = 3;
        accept_percent = 50;
        msgs_per_port = 150;
      end
      "walker": begin
        msgs_per_port  = 4;
        accept_percent = 100;
      end
      default: ;
    endcase

    for (int p = 0; p < NumPorts; p++) begin
      current[p] = null;
      presenting[p] = 1'b0;
      rej_level[p] = 0;
      rej_half[p] = 1'b0;
      rej_expect_cycle[p] = -1;
      last_start_seq[p] = -1;
    end
    for (int s = 0; s < NumSessions; s++) begin
      sess_beat0_valid[s] = -1;
      sess_final_valid[s] = -1;
    end
    build_traffic();
    reset_at[0] = longint'($urandom_range(300, 1200));
    reset_at[1] = longint'($urandom_range(1500, 2500));

    // reset is low from time zero, so the first rising edge applies it
    rst_n = 1'b0;
    init = 1'b1;
    in_reset = 1'b1;
    init_left = InitLength;
    init_end = 0;

    forever begin
      @(negedge clk);
      if (cycle == 3) in_reset = 1'b0;
      if (test_name == "reset" && !in_reset && (cycle == reset_at[0] || cycle == reset_at[1] || $urandom_range(
              0, 2999
          ) == 0)) begin
        in_reset = 1'b1;
        reset_count++;
        flush_for_reset();
      end else if (in_reset && cycle > 3 && $urandom_range(0, 2) == 0) begin
        in_reset  = 1'b0;
        init_left = InitLength;
      end
      drive_walker();
      drive();
      #1;
      sample ();
      @(posedge clk);
      cycle++;
      if (!in_reset && init_left > 0) begin
        init_left--;
        if (init_left == 0) init_end = cycle;
      end
      // keep the ports running for a while after the last expected event
      if (all_done() && !in_reset && init_left == 0) drain++;
      else drain = 0;
      if (drain == 100) break;
      if (cycle > Watchdog) begin
        fail("watchdog: traffic did not finish");
        break;
      end
    end

    final_checks();
    if (test_name == "stall" && stall_cuts == 0) fail("no stall cut happened");
    if ((test_name == "random" || test_name == "backpressure") && releases == 0) begin
      fail("no late abort happened");
    end
    if (test_name == "walker" && cancels_seen == 0) fail("no walker cancel seen");
    if ((test_name == "backpressure" || test_name == "rejstall") && credit_low_cycles == 0) begin
      fail("reject credit never ran out");
    end
    if (test_name == "reset" && reset_count == 0) fail("no reset happened");

    if (errors == 0) begin
      $display(
          "TEST PASSED: %s seed %0d: %0d cycles, %0d cuts (%0d stall), %0d releases, %0d cancels, %0d exact timing checks, %0d resets",
          test_name, seed, cycle, cuts, stall_cuts, releases, cancels_seen, exact_checks,
          reset_count);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %s seed %0d", errors, test_name, seed);
      $fatal(1);
    end
  end

endmodule
