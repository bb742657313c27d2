// Session lanes, final-beat hold, late aborts and reject streams.
`include "lpw_assert.svh"

module lpw_egress #(
    parameter int unsigned PayloadDepth     = lpw_pkg::PayloadDepth,
    parameter int unsigned RejFifoDepth     = lpw_pkg::RejFifoDepth,
    parameter int unsigned CancelQueueDepth = lpw_pkg::CancelQueueDepth
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    input  logic                                                                  init_i,
    input  logic                  [      lpw_pkg::TimeW-1:0]                      time_i,
    input  logic                  [                    31:0]                      stall_limit_i,
    // grant from ingress, in G
    input  logic                                                                  grant_i,
    input  logic                  [      lpw_pkg::PortW-1:0]                      grant_port_i,
    input  logic                                                                  grant_forward_i,
    input  logic                  [   lpw_pkg::SessionW-1:0]                      grant_session_i,
    // payload from ingress
    input  logic                  [   lpw_pkg::NumPorts-1:0]                      pay_valid_i,
    output logic                  [   lpw_pkg::NumPorts-1:0]                      pay_ready_o,
    input  logic                  [   lpw_pkg::NumPorts-1:0][ lpw_pkg::BeatW-1:0] pay_data_i,
    input  logic                  [   lpw_pkg::NumPorts-1:0]                      pay_last_i,
    // verdict, in V
    input  logic                                                                  verdict_valid_i,
    input  lpw_pkg::verdict_t                                                     verdict_i,
    // reject credit toward the arbiter
    output logic                  [   lpw_pkg::NumPorts-1:0]                      rej_credit_ok_o,
    // walker cancels, one queue per lane
    input  logic                                                                  kill_active_i,
    input  logic                                                                  kill_event_i,
    input  logic                  [lpw_pkg::NumSessions-1:0]                      cancel_valid_i,
    output logic                  [lpw_pkg::NumSessions-1:0]                      cancel_ready_o,
    input  logic                  [lpw_pkg::NumSessions-1:0][lpw_pkg::TokenW-1:0] cancel_token_i,
    // release after a late abort, toward the execution path
    output logic                                                                  release_valid_o,
    output lpw_pkg::release_req_t                                                 release_o,
    input  logic                                                                  release_ready_i,
    output logic                                                                  late_abort_o,
    // session order out
    output logic                  [lpw_pkg::NumSessions-1:0]                      sess_tvalid_o,
    input  logic                  [lpw_pkg::NumSessions-1:0]                      sess_tready_i,
    output logic                  [lpw_pkg::NumSessions-1:0][ lpw_pkg::BeatW-1:0] sess_tdata_o,
    output logic                  [lpw_pkg::NumSessions-1:0]                      sess_tlast_o,
    output logic                  [lpw_pkg::NumSessions-1:0]                      sess_tuser_o,
    // strategy reject out
    output logic                  [   lpw_pkg::NumPorts-1:0]                      rej_tvalid_o,
    input  logic                  [   lpw_pkg::NumPorts-1:0]                      rej_tready_i,
    output logic                  [   lpw_pkg::NumPorts-1:0][ lpw_pkg::BeatW-1:0] rej_tdata_o,
    output logic                  [   lpw_pkg::NumPorts-1:0]                      rej_tlast_o
);

  import lpw_pkg::*;
  localparam int unsigned MsgDepth = (PayloadDepth >= HeaderBeats) ? PayloadDepth / HeaderBeats : 1;
  localparam int unsigned VerdictDepth = MsgDepth + 2;
  localparam int unsigned RejLevelW = $clog2(RejFifoDepth + 1);

  // Route of a granted message as its port queues hold it
  typedef struct packed {
    logic                forward;
    logic [SessionW-1:0] session;
  } route_t;

  typedef struct packed {
    logic                accept;
    logic [SessionW-1:0] session;
  } lane_verdict_t;

  // LANE SIGNALS
  logic          [NumSessions-1:0][              NumPorts-1:0] start_req;
  logic          [NumSessions-1:0][              NumPorts-1:0] lane_start;
  logic          [NumSessions-1:0][              NumPorts-1:0] lane_pop;
  logic          [NumSessions-1:0][              NumPorts-1:0] lane_discard;
  logic          [NumSessions-1:0][                 PortW-1:0] lane_src;
  logic          [NumSessions-1:0]                             lane_streaming;
  logic          [NumSessions-1:0]                             lane_wait;
  logic          [NumSessions-1:0]                             lane_verdict_valid;
  logic          [NumSessions-1:0]                             lane_verdict_accept;
  logic          [NumSessions-1:0]                             late_req;
  logic          [NumSessions-1:0]                             late_ack;
  msg_kind_e     [NumSessions-1:0]                             late_kind;
  logic          [NumSessions-1:0][                       7:0] late_type;
  logic          [NumSessions-1:0][                       7:0] late_session;
  logic          [NumSessions-1:0][                TokenW-1:0] late_token;

  // PORT SIGNALS
  logic          [   NumPorts-1:0]                             grant_here;
  route_t                                                      grant_route;
  logic          [   NumPorts-1:0]                             start_valid;
  route_t        [   NumPorts-1:0]                             start_head;
  logic          [   NumPorts-1:0]                             start_pop;
  logic          [   NumPorts-1:0]                             start_in_ready;
  logic          [   NumPorts-1:0][    $clog2(MsgDepth+1)-1:0] start_level;
  logic          [   NumPorts-1:0][$clog2(VerdictDepth+1)-1:0] queued_level;
  logic          [   NumPorts-1:0]                             inflight_valid;
  route_t        [   NumPorts-1:0]                             inflight_head;
  logic          [   NumPorts-1:0]                             inflight_in_ready;
  logic          [   NumPorts-1:0][             RejLevelW-1:0] inflight;
  logic          [   NumPorts-1:0]                             verdict_here;
  logic          [   NumPorts-1:0]                             incoming;
  lane_verdict_t                                               incoming_verdict;
  logic          [   NumPorts-1:0]                             queued_valid;
  lane_verdict_t [   NumPorts-1:0]                             queued_head;
  logic          [   NumPorts-1:0]                             queued_in_ready;
  lane_verdict_t [   NumPorts-1:0]                             offered;
  logic          [   NumPorts-1:0]                             offered_valid;
  logic          [   NumPorts-1:0]                             deliver;
  logic          [   NumPorts-1:0]                             discard_q;
  logic          [   NumPorts-1:0]                             busy;
  logic          [   NumPorts-1:0]                             drop_start;
  logic          [   NumPorts-1:0][             RejLevelW-1:0] rej_level;
  logic          [   NumPorts-1:0]                             rej_push;
  reject_msg_t   [   NumPorts-1:0]                             rej_msg;
  logic          [   NumPorts-1:0]                             late_room;
  logic          [   NumPorts-1:0]                             late_push;

  assign grant_route = '{forward: grant_forward_i, session: grant_session_i};
  assign incoming_verdict = '{
          accept: verdict_i.accept,
          session: inflight_head[verdict_i.port].session
      };

  // PER-PORT QUEUES
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign grant_here[p]   = grant_i && (grant_port_i == PortW'(p));
    assign verdict_here[p] = verdict_valid_i && (verdict_i.port == PortW'(p));

    // granted messages not yet started on a lane or dropped
    lpw_fifo #(
        .Width($bits(route_t)),
        .Depth(MsgDepth)
    ) u_start_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (grant_here[p]),
        .in_ready_o (start_in_ready[p]),
        .in_data_i  (grant_route),
        .out_valid_o(start_valid[p]),
        .out_ready_i(start_pop[p]),
        .out_data_o (start_head[p]),
        .level_o    (start_level[p])
    );

    // granted messages whose verdict has not been given
    lpw_fifo #(
        .Width($bits(route_t)),
        .Depth(RejFifoDepth)
    ) u_inflight_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (grant_here[p]),
        .in_ready_o (inflight_in_ready[p]),
        .in_data_i  (grant_route),
        .out_valid_o(inflight_valid[p]),
        .out_ready_i(verdict_here[p]),
        .out_data_o (inflight_head[p]),
        .level_o    (inflight[p])
    );

    // verdicts of forwarded messages not yet taken by their lane
    assign incoming[p] = verdict_here[p] && inflight_head[p].forward;
    assign offered_valid[p] = queued_valid[p] || incoming[p];
    assign offered[p] = queued_valid[p] ? queued_head[p] : incoming_verdict;
    assign deliver[p] = offered_valid[p] && lane_wait[offered[p].session] &&
        (lane_src[offered[p].session] == PortW'(p));

    lpw_fifo #(
        .Width($bits(lane_verdict_t)),
        .Depth(VerdictDepth)
    ) u_verdict_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (incoming[p] && !(deliver[p] && !queued_valid[p])),
        .in_ready_o (queued_in_ready[p]),
        .in_data_i  (incoming_verdict),
        .out_valid_o(queued_valid[p]),
        .out_ready_i(deliver[p] && queued_valid[p]),
        .out_data_o (queued_head[p]),
        .level_o    (queued_level[p])
    );

    // port FIFO head: started on a lane, dropped or discarded
    always_comb begin
      busy[p] = 1'b0;
      for (int l = 0; l < NumSessions; l++) begin
        busy[p] |= lane_streaming[l] && (lane_src[l] == PortW'(p));
      end
    end

    assign drop_start[p] = start_valid[p] && !start_head[p].forward && !discard_q[p] && !busy[p];

    for (genvar l = 0; l < NumSessions; l++) begin : g_request
      assign start_req[l][p] = start_valid[p] && start_head[p].forward &&
          (start_head[p].session == SessionW'(l)) && !discard_q[p] && !busy[p] && pay_valid_i[p];
    end

    always_comb begin
      start_pop[p]   = drop_start[p];
      pay_ready_o[p] = discard_q[p];
      for (int l = 0; l < NumSessions; l++) begin
        start_pop[p] |= lane_start[l][p];
        pay_ready_o[p] |= lane_pop[l][p];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        discard_q[p] <= 1'b0;
      end else begin
        if (discard_q[p] && pay_valid_i[p] && pay_last_i[p]) begin
          discard_q[p] <= 1'b0;
        end
        for (int l = 0; l < NumSessions; l++) begin
          if (lane_discard[l][p]) begin
            discard_q[p] <= 1'b1;
          end
        end
        if (drop_start[p]) begin
          discard_q[p] <= 1'b1;
        end
      end
    end

    // REJECT STREAM
    // Verdict rejects have the cycle; a late abort waits for a cycle without one.
    assign rej_credit_ok_o[p] = (32'(rej_level[p]) + 32'(inflight[p]) + 2) <= RejFifoDepth;
    assign late_room[p] = !verdict_here[p] &&
        ((32'(rej_level[p]) + 32'(inflight[p]) + 1) <= RejFifoDepth);

    always_comb begin
      rej_push[p] = 1'b0;
      rej_msg[p] = '0;
      rej_msg[p].reject_type = RejectMsgType;
      rej_msg[p].time_ns = time_i;
      if (verdict_here[p] && !verdict_i.accept) begin
        rej_push[p]         = 1'b1;
        rej_msg[p].session  = verdict_i.session;
        rej_msg[p].reason   = verdict_i.reason;
        rej_msg[p].msg_type = verdict_i.msg_type;
        rej_msg[p].token    = verdict_i.token;
      end
      for (int l = 0; l < NumSessions; l++) begin
        if (late_ack[l] && (lane_src[l] == PortW'(p))) begin
          rej_push[p]         = 1'b1;
          rej_msg[p].session  = late_session[l];
          rej_msg[p].reason   = RSN_LATE_ABORT;
          rej_msg[p].msg_type = late_type[l];
          rej_msg[p].token    = late_token[l];
        end
      end
    end

    lpw_egress_reject #(
        .RejFifoDepth(RejFifoDepth)
    ) u_reject (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .push_i    (rej_push[p]),
        .push_msg_i(rej_msg[p]),
        .level_o   (rej_level[p]),
        .tvalid_o  (rej_tvalid_o[p]),
        .tready_i  (rej_tready_i[p]),
        .tdata_o   (rej_tdata_o[p]),
        .tlast_o   (rej_tlast_o[p])
    );

    assign late_push[p] = |(late_ack & lane_port_match(PortW'(p)));

    `LPW_ASSERT(StartQueueNoOverflow_A, !grant_here[p] || start_in_ready[p])
    `LPW_ASSERT(InflightNoOverflow_A, !grant_here[p] || inflight_in_ready[p])
    `LPW_ASSERT(VerdictHasGrant_A, !verdict_here[p] || inflight_valid[p])
    `LPW_ASSERT(VerdictQueueNoOverflow_A,
                !(incoming[p] && !(deliver[p] && !queued_valid[p])) || queued_in_ready[p])
    `LPW_ASSERT(DroppedIsRejected_A,
                !(verdict_here[p] && !inflight_head[p].forward) || !verdict_i.accept)
    `LPW_ASSERT(StartLevelBound_A, 32'(start_level[p]) <= MsgDepth)
    `LPW_ASSERT(QueuedLevelBound_A, 32'(queued_level[p]) <= VerdictDepth)
    `LPW_ASSERT(OneRejectPush_A, !(late_push[p] && verdict_here[p]))
  end

  function automatic logic [NumSessions-1:0] lane_port_match(input logic [PortW-1:0] port);
    logic [NumSessions-1:0] match;
    for (int l = 0; l < NumSessions; l++) begin
      match[l] = (lane_src[l] == port);
    end
    return match;
  endfunction

  // KILL BARRIER
  // A lane sends cancels only after the messages granted to it up to the kill
  // have started. Per port and lane we count granted messages not yet started,
  // copy the count at a kill, and take it down as those messages start. Port
  // order makes the first starts after the kill the ones granted before it.
  // The kill event comes one cycle after the kill and its copy counts from the
  // cycle after that, so in the event cycle the live count holds the lane.
  localparam int unsigned WaitingW = $clog2(MsgDepth + 1);

  logic [   NumPorts-1:0][NumSessions-1:0][WaitingW-1:0] waiting_q;
  logic [   NumPorts-1:0][NumSessions-1:0][WaitingW-1:0] before_kill_q;
  logic [NumSessions-1:0]                                barrier_ok;

  for (genvar p = 0; p < NumPorts; p++) begin : g_barrier_port
    for (genvar l = 0; l < NumSessions; l++) begin : g_barrier_lane
      logic                arrive;
      logic                leave;
      logic [WaitingW-1:0] waiting_d;

      assign arrive = grant_here[p] && grant_forward_i && (grant_session_i == SessionW'(l));
      assign leave = lane_start[l][p];
      assign waiting_d = waiting_q[p][l] + WaitingW'(arrive) - WaitingW'(leave);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          waiting_q[p][l]     <= '0;
          before_kill_q[p][l] <= '0;
        end else begin
          waiting_q[p][l] <= waiting_d;
          if (kill_event_i) begin
            before_kill_q[p][l] <= waiting_d;
          end else if (leave && (before_kill_q[p][l] != '0)) begin
            before_kill_q[p][l] <= before_kill_q[p][l] - 1'b1;
          end
        end
      end

      `LPW_ASSERT(WaitingBound_A, 32'(waiting_q[p][l]) <= MsgDepth)
      `LPW_ASSERT(BeforeKillBound_A, before_kill_q[p][l] <= waiting_q[p][l])
    end
  end

  always_comb begin
    for (int l = 0; l < NumSessions; l++) begin
      barrier_ok[l] = 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        barrier_ok[l] &= (before_kill_q[p][l] == '0) && !(kill_event_i && (waiting_q[p][l] != '0));
      end
    end
  end

  // SESSION LANES
  for (genvar l = 0; l < NumSessions; l++) begin : g_lane
    logic [PortW-1:0] src;

    assign src = lane_src[l];
    assign lane_verdict_valid[l] = deliver[src] && (offered[src].session == SessionW'(l));
    assign lane_verdict_accept[l] = offered[src].accept;

    lpw_egress_lane #(
        .Session         (SessionW'(l)),
        .CancelQueueDepth(CancelQueueDepth)
    ) u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .init_i          (init_i),
        .stall_limit_i   (stall_limit_i),
        .start_req_i     (start_req[l]),
        .pay_valid_i     (pay_valid_i),
        .pay_data_i      (pay_data_i),
        .pay_last_i      (pay_last_i),
        .start_o         (lane_start[l]),
        .pop_o           (lane_pop[l]),
        .discard_o       (lane_discard[l]),
        .src_o           (lane_src[l]),
        .streaming_o     (lane_streaming[l]),
        .wait_verdict_o  (lane_wait[l]),
        .verdict_valid_i (lane_verdict_valid[l]),
        .verdict_accept_i(lane_verdict_accept[l]),
        .late_req_o      (late_req[l]),
        .late_ack_i      (late_ack[l]),
        .late_kind_o     (late_kind[l]),
        .late_type_o     (late_type[l]),
        .late_session_o  (late_session[l]),
        .late_token_o    (late_token[l]),
        .barrier_ok_i    (barrier_ok[l]),
        .kill_active_i   (kill_active_i),
        .cancel_valid_i  (cancel_valid_i[l]),
        .cancel_ready_o  (cancel_ready_o[l]),
        .cancel_token_i  (cancel_token_i[l]),
        .tvalid_o        (sess_tvalid_o[l]),
        .tready_i        (sess_tready_i[l]),
        .tdata_o         (sess_tdata_o[l]),
        .tlast_o         (sess_tlast_o[l]),
        .tuser_o         (sess_tuser_o[l])
    );
  end

  // LATE ABORTS
  // One release a cycle, taken round robin over the lanes. The release
  // register frees when the execution path takes its request.
  logic         [NumSessions-1:0] late_eligible;
  logic         [   SessionW-1:0] late_rr_q;
  logic                           late_found;
  logic         [   SessionW-1:0] late_pick;
  logic                           release_valid_q;
  release_req_t                   release_q;
  logic                           late_abort_q;

  always_comb begin
    for (int l = 0; l < NumSessions; l++) begin
      late_eligible[l] = late_req[l] && late_room[lane_src[l]] &&
          (!release_valid_q || release_ready_i);
    end
    late_found = 1'b0;
    late_pick  = '0;
    for (int k = NumSessions - 1; k >= 0; k--) begin
      logic [SessionW-1:0] index;
      index = late_rr_q + SessionW'(k);
      if (late_eligible[index]) begin
        late_found = 1'b1;
        late_pick  = index;
      end
    end
    late_ack = '0;
    late_ack[late_pick] = late_found;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_rr_q       <= '0;
      release_valid_q <= 1'b0;
      release_q       <= '0;
      late_abort_q    <= 1'b0;
    end else begin
      late_abort_q <= late_found;
      if (release_valid_q && release_ready_i) begin
        release_valid_q <= 1'b0;
      end
      if (late_found) begin
        late_rr_q         <= late_pick + 1'b1;
        release_valid_q   <= 1'b1;
        release_q.port    <= lane_src[late_pick];
        release_q.session <= late_pick;
        release_q.kind    <= late_kind[late_pick];
        release_q.token   <= late_token[late_pick];
      end
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_o = release_q;
  assign late_abort_o = late_abort_q;

  // Verdict fields used by the core and audit only
  logic unused_verdict;

  assign unused_verdict = ^{verdict_i.kind, verdict_i.fail_closed, verdict_i.credit_used};

  // ASSERTIONS
  `LPW_ASSERT_NEXT(ReleaseStable_A, release_valid_o && !release_ready_i,
                   release_valid_o && (release_o == $past(release_o)))
  `LPW_ASSERT(NoCancelReadyInInit_A, !(init_i && (cancel_ready_o != '0)))
  `LPW_ASSERT_KNOWN(VerdictValidKnown_A, verdict_valid_i)
  `LPW_ASSERT_KNOWN(GrantKnown_A, grant_i)

endmodule
