// Payload buffer of one strategy port, one queue per destination session.
`include "lpw_assert.svh"

module lpw_egress_voq #(
    parameter  int unsigned VoqDepth = lpw_pkg::VoqDepth,
    parameter  int unsigned VoqMsgs  = lpw_pkg::VoqMsgs,
    localparam int unsigned LevelW   = $clog2(VoqDepth + 1),
    localparam int unsigned MsgW     = $clog2(VoqMsgs + 1)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // beats from the port input register
    input  logic                                                in_valid_i,
    output logic                                                in_ready_o,
    input  logic [      lpw_pkg::BeatW-1:0]                     in_data_i,
    input  logic                                                in_last_i,
    input  logic                                                in_first_i,
    input  logic                                                in_queued_i,
    input  logic [   lpw_pkg::SessionW-1:0]                     in_session_i,
    input  logic                                                late_ok_i,
    // grant of this port's header, in G
    input  logic                                                grant_i,
    input  logic                                                grant_queued_i,
    input  logic                                                grant_forward_i,
    input  logic [   lpw_pkg::SessionW-1:0]                     grant_session_i,
    // queue heads toward the lanes
    output logic [lpw_pkg::NumSessions-1:0]                     start_req_o,
    input  logic [lpw_pkg::NumSessions-1:0]                     start_i,
    input  logic [lpw_pkg::NumSessions-1:0]                     streaming_i,
    output logic [lpw_pkg::NumSessions-1:0]                     head_valid_o,
    output logic [lpw_pkg::NumSessions-1:0][lpw_pkg::BeatW-1:0] head_data_o,
    output logic [lpw_pkg::NumSessions-1:0]                     head_last_o,
    input  logic [lpw_pkg::NumSessions-1:0]                     pop_i,
    input  logic [lpw_pkg::NumSessions-1:0]                     discard_i
);

  import lpw_pkg::*;

  logic [NumSessions-1:0] beat_room;
  logic [NumSessions-1:0] msg_room;

  // INPUT
  // Room is judged on registered levels, so a beat that leaves a queue makes
  // room only from the next cycle and in_ready_o stays off the lane paths.
  assign in_ready_o = !in_queued_i ||
      (beat_room[in_session_i] && (!in_first_i || (msg_room[in_session_i] && late_ok_i)));

  // SESSION QUEUES
  for (genvar s = 0; s < NumSessions; s++) begin : g_queue
    logic              push;
    logic              fifo_in_ready;
    logic [LevelW-1:0] level;
    logic              take;
    logic [  MsgW-1:0] msgs_q;
    logic              msg_in;
    logic              msg_out;
    logic              start_valid;
    logic              start_forward;
    logic              start_in_ready;
    logic              start_pop;
    logic [  MsgW-1:0] start_level;
    logic              drop;
    logic              discard_q;

    assign push = in_valid_i && in_ready_o && in_queued_i && (in_session_i == SessionW'(s));

    lpw_fifo #(
        .Width(BeatW + 1),
        .Depth(VoqDepth)
    ) u_payload (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (push),
        .in_ready_o (fifo_in_ready),
        .in_data_i  ({in_last_i, in_data_i}),
        .out_valid_o(head_valid_o[s]),
        .out_ready_i(take),
        .out_data_o ({head_last_o[s], head_data_o[s]}),
        .level_o    (level)
    );

    assign beat_room[s] = fifo_in_ready;
    assign msg_room[s]  = (32'(msgs_q) < VoqMsgs);

    // messages from beat 0 in until the last beat leaves
    assign take    = pop_i[s] || (discard_q && head_valid_o[s]);
    assign msg_in  = push && in_first_i;
    assign msg_out = take && head_valid_o[s] && head_last_o[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        msgs_q <= '0;
      end else if (msg_in != msg_out) begin
        msgs_q <= msg_in ? msgs_q + 1'b1 : msgs_q - 1'b1;
      end
    end

    // granted messages not yet started or dropped
    lpw_fifo #(
        .Width(1),
        .Depth(VoqMsgs)
    ) u_start_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (grant_i && grant_queued_i && (grant_session_i == SessionW'(s))),
        .in_ready_o (start_in_ready),
        .in_data_i  (grant_forward_i),
        .out_valid_o(start_valid),
        .out_ready_i(start_pop),
        .out_data_o (start_forward),
        .level_o    (start_level)
    );

    // A message that is not forwarded is dropped once the one ahead has left
    assign drop = start_valid && !start_forward && !discard_q && !streaming_i[s];
    assign start_pop = drop || start_i[s];
    assign start_req_o[s] = start_valid && start_forward && !discard_q && head_valid_o[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        discard_q <= 1'b0;
      end else begin
        if (discard_q && head_valid_o[s] && head_last_o[s]) begin
          discard_q <= 1'b0;
        end
        if (discard_i[s] || drop) begin
          discard_q <= 1'b1;
        end
      end
    end

    `LPW_ASSERT(PushHasRoom_A, !push || fifo_in_ready)
    `LPW_ASSERT(StartQueueNoOverflow_A,
                !(grant_i && grant_queued_i && (grant_session_i == SessionW'(s))) || start_in_ready)
    `LPW_ASSERT(LevelBound_A, 32'(level) <= VoqDepth)
    `LPW_ASSERT(MsgBound_A, 32'(msgs_q) <= VoqMsgs)
    `LPW_ASSERT(StartedIsGranted_A, !start_i[s] || (start_valid && start_forward))
    `LPW_ASSERT(PopFromHead_A, !pop_i[s] || (head_valid_o[s] && !discard_q))
    `LPW_ASSERT(NoDiscardWhileStreaming_A, !(discard_q && streaming_i[s] && !discard_i[s]))
    `LPW_ASSERT(StartLevelBound_A, 32'(start_level) <= VoqMsgs)
    `LPW_COVER(QueueFull_C, !fifo_in_ready)
    `LPW_COVER(MsgLimit_C, !msg_room[s])
  end

  // ASSERTIONS
  `LPW_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `LPW_ASSERT_KNOWN(GrantKnown_A, grant_i)

endmodule
