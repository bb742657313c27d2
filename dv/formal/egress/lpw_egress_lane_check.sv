// Port-level framing checker of one egress lane, for the proof and for simulation.
`include "lpw_assert.svh"

module lpw_egress_lane_check #(
    parameter logic [lpw_pkg::SessionW-1:0] Session = '0,
    parameter int unsigned CancelQueueDepth = lpw_pkg::CancelQueueDepth
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    // queue side
    input logic [lpw_pkg::NumPorts-1:0]                     start_req_i,
    input logic [lpw_pkg::NumPorts-1:0]                     start_i,
    input logic [lpw_pkg::NumPorts-1:0]                     pop_i,
    input logic [lpw_pkg::NumPorts-1:0]                     discard_i,
    input logic [lpw_pkg::NumPorts-1:0][lpw_pkg::BeatW-1:0] pay_data_i,
    input logic [lpw_pkg::NumPorts-1:0]                     pay_last_i,
    input logic [   lpw_pkg::PortW-1:0]                     src_i,
    // verdict and late abort
    input logic                                             wait_verdict_i,
    input logic                                             verdict_valid_i,
    input logic                                             verdict_accept_i,
    input logic                                             late_ack_i,
    // walker cancels
    input logic                                             barrier_ok_i,
    input logic                                             cancel_valid_i,
    input logic                                             cancel_ready_i,
    // session port
    input logic                                             tvalid_i,
    input logic                                             tready_i,
    input logic [   lpw_pkg::BeatW-1:0]                     tdata_i,
    input logic                                             tlast_i,
    input logic                                             tuser_i
);

  import lpw_pkg::*;

  localparam int unsigned CountW = $clog2(CancelQueueDepth + 2);

  logic                start;
  logic [   PortW-1:0] start_port;
  logic                pop;
  logic                launch;
  logic                stall_cut;
  logic [NumPorts-1:0] pop_mask;
  logic [NumPorts-1:0] discard_mask;
  logic [   BeatW-1:0] pop_data;
  logic                pop_last;

  always_comb begin
    start_port = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (start_i[p]) begin
        start_port = PortW'(p);
      end
    end
  end

  // CURRENT MESSAGE
  // Beats taken from the queue since the start, the final beat its type gives,
  // and its verdict as the lane was given it
  logic             open_q;  // started, last beat not yet taken
  logic             started_q;
  logic [PortW-1:0] source_q;  // port of the last message started
  logic [      2:0] index_q;
  logic [      2:0] final_q;
  logic             cut_q;
  logic             verdict_q;
  logic             accept_q;
  logic [      2:0] index;
  logic [      2:0] final_index;
  logic             known;
  logic             at_final;
  logic             ends_now;
  logic             cut_now;
  logic             verdict_now;
  logic             accept_now;

  // A lane that starts from idle takes beat 0 of the new message in the start
  // cycle, before src_i follows the pick, so that pop is checked against the
  // started port and counted as beat 0 of a fresh message.
  assign start        = (start_i != '0);
  assign pop          = (pop_i != '0);
  assign launch       = pop && !open_q;
  assign pop_mask     = open_q ? (NumPorts'(1) << src_i) : start_i;
  assign discard_mask = open_q ? (NumPorts'(1) << src_i) : '0;
  assign stall_cut    = (discard_i != '0) && !pop;
  assign pop_data     = open_q ? pay_data_i[src_i] : pay_data_i[start_port];
  assign pop_last     = open_q ? pay_last_i[src_i] : pay_last_i[start_port];

  // A launched beat counts against a new message, not the one that ended
  assign index        = launch ? '0 : index_q;
  assign final_index  = launch ? '1 : final_q;
  assign known        = open_q && verdict_q;
  assign at_final     = (index == final_index);
  assign ends_now     = pop && (pop_last || at_final);
  assign cut_now      = (pop && (pop_last != at_final)) || stall_cut;
  assign verdict_now  = known || verdict_valid_i;
  assign accept_now   = known ? accept_q : verdict_accept_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      started_q <= 1'b0;
      source_q  <= '0;
      index_q   <= '0;
      final_q   <= '1;
      cut_q     <= 1'b0;
      verdict_q <= 1'b0;
      accept_q  <= 1'b0;
    end else begin
      if (verdict_valid_i) begin
        verdict_q <= 1'b1;
        accept_q  <= verdict_accept_i;
      end
      if (pop) begin
        index_q <= index + 1'b1;
        if (index == '0) begin
          final_q <= 3'(beats_of(kind_of(pop_data[7:0])) - 1);
        end
      end
      if (ends_now || stall_cut) begin
        open_q <= 1'b0;
      end
      if (cut_now) begin
        cut_q <= 1'b1;
      end

      // next message, with its launched beat 0 already counted above
      if (start) begin
        open_q    <= !(launch && ends_now);
        started_q <= 1'b1;
        source_q  <= start_port;
        cut_q     <= launch && cut_now;
        verdict_q <= 1'b0;
        if (!launch) begin
          index_q <= '0;
          final_q <= '1;
        end
      end
    end
  end

  // NEXT BEAT OUT
  // The beat the session port must show next. A final beat that ends the
  // message waits for its verdict, and a stall cut sends a zero beat.
  logic             held_q;
  logic             out_new;
  logic             next_valid_q;
  logic [BeatW-1:0] next_data_q;
  logic             next_last_q;
  logic             next_user_q;
  logic             next_wait_q;

  assign out_new = tvalid_i && !held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      next_valid_q <= 1'b0;
      next_data_q  <= '0;
      next_last_q  <= 1'b0;
      next_user_q  <= 1'b0;
      next_wait_q  <= 1'b0;
    end else begin
      held_q <= tvalid_i && !tready_i;
      if (out_new) begin
        next_valid_q <= 1'b0;
      end
      if (next_wait_q && verdict_valid_i) begin
        next_wait_q <= 1'b0;
        next_user_q <= !verdict_accept_i;
      end
      if (pop) begin
        next_valid_q <= 1'b1;
        next_data_q  <= pop_data;
        next_last_q  <= pop_last || at_final;
        next_user_q  <= cut_now || (ends_now && verdict_now && !accept_now);
        next_wait_q  <= ends_now && !cut_now && !verdict_now;
      end else if (stall_cut) begin
        next_valid_q <= 1'b1;
        next_data_q  <= '0;
        next_last_q  <= 1'b1;
        next_user_q  <= 1'b1;
        next_wait_q  <= 1'b0;
      end
    end
  end

  // CANCEL FRAMES
  // A beat that no queue gave is a walker cancel of four beats
  logic              strategy_open_q;
  logic              cancel_open_q;
  logic [       2:0] cancel_beat_q;
  logic [CountW-1:0] cancels_q;  // taken by the lane and not yet begun on the port
  logic              cancel_beat;
  logic [ BeatW-1:0] cancel_head;
  logic              cancel_last;
  logic [ BeatW-1:0] cancel_data;

  assign cancel_beat = out_new && !next_valid_q;
  assign cancel_last = (cancel_beat_q == 3'(CancelBeats - 1));
  assign cancel_data = (cancel_beat_q == '0) ? cancel_head : '0;
  assign cancel_head = {32'(tdata_i[63:32]), 16'd0, 8'(Session), MSG_CANCEL};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strategy_open_q <= 1'b0;
      cancel_open_q   <= 1'b0;
      cancel_beat_q   <= '0;
      cancels_q       <= '0;
    end else begin
      if (out_new && next_valid_q) begin
        strategy_open_q <= !tlast_i;
      end
      if (cancel_beat) begin
        cancel_open_q <= !tlast_i;
        cancel_beat_q <= tlast_i ? '0 : cancel_beat_q + 1'b1;
      end
      cancels_q <= cancels_q + CountW'(cancel_valid_i && cancel_ready_i) -
          CountW'(cancel_beat && (cancel_beat_q == '0));
    end
  end

  // LANE FREED AFTER A CUT
  // A cut message holds its lane until the verdict is known and, for an accepted
  // message, its late abort is taken. The lane must start a waiting request in
  // the next cycle. Only that first cycle is checked, because a walker cancel
  // that starts in it is not seen here.
  logic freed_q;
  logic freed_once_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q      <= 1'b0;
      freed_once_q <= 1'b0;
    end else begin
      freed_q <= cut_q && verdict_q && (!accept_q || late_ack_i) && !freed_q && !freed_once_q &&
          (start_i == '0);
      if (start_i != '0) begin
        freed_once_q <= 1'b0;
      end else if (freed_q) begin
        freed_once_q <= 1'b1;
      end
    end
  end

  // LAUNCH
  // A start with no message open and no final beat waiting for its verdict is
  // a start from idle. It takes beat 0 at once unless the output register
  // holds a beat that the session port does not take in that cycle.
  logic idle_start;

  assign idle_start = start && !open_q && !next_wait_q && (!tvalid_i || tready_i);

  // ASSERTIONS
  `LPW_ASSERT(StartOnePort_A, (start_i & (start_i - 1'b1)) == '0)
  `LPW_ASSERT(PopFromSource_A, ((pop_i & ~pop_mask) == '0) && ((discard_i & ~discard_mask) == '0))
  `LPW_ASSERT_IMPL(PopOnlyInMessage_A, pop, open_q || idle_start)
  `LPW_ASSERT_IMPL(LaunchOnIdleStart_A, idle_start, pop_i == start_i)
  `LPW_ASSERT_IMPL(SourceIsPick_A, started_q, src_i == source_q)
  `LPW_ASSERT_IMPL(StartOnlyWhenClosed_A, start, !open_q || (ends_now && !cut_now))
  `LPW_ASSERT_IMPL(NoBeatOverwritten_A, pop || stall_cut, !next_valid_q || out_new)
  `LPW_ASSERT_IMPL(FinalHeldForVerdict_A, out_new && next_valid_q, !next_wait_q)
  `LPW_ASSERT_IMPL(BeatInOrder_A, out_new && next_valid_q,
                   (tdata_i == next_data_q) && (tlast_i == next_last_q) && !cancel_open_q)
  `LPW_ASSERT_IMPL(AbortExactly_A, out_new && next_valid_q && tlast_i, tuser_i == next_user_q)
  `LPW_ASSERT_IMPL(CancelNotInMessage_A, cancel_beat,
                   !strategy_open_q && (cancels_q != '0 || cancel_beat_q != '0))
  `LPW_ASSERT_IMPL(CancelFrame_A, cancel_beat,
                   !tuser_i && (tlast_i == cancel_last) && (tdata_i == cancel_data))
  `LPW_ASSERT_IMPL(UserOnlyOnLast_A, tvalid_i && tuser_i, tlast_i)
  `LPW_ASSERT_IMPL(CutFreesLane_A,
                   freed_q && (start_req_i != '0) && ((cancels_q == '0) || !barrier_ok_i),
                   start_i != '0)
  `LPW_ASSERT(VerdictWhileWaiting_A, !verdict_valid_i || wait_verdict_i)
  `LPW_COVER(CutThenFreed_C, freed_q && (start_i != '0))
  `LPW_COVER(RejectedFinal_C, out_new && next_valid_q && tlast_i && tuser_i && !cut_q)

endmodule
