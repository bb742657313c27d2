// One strategy port: beat counting, header staging, checks and payload routing.
`include "lpw_assert.svh"

module lpw_ingress_port (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        init_i,
    input  logic                                        phase_i,
    // strategy order in
    input  logic                                        tvalid_i,
    output logic                                        tready_o,
    input  logic                [   lpw_pkg::BeatW-1:0] tdata_i,
    input  logic                                        tlast_i,
    // staged header
    output logic                                        staged_o,
    output lpw_pkg::order_hdr_t                         staged_hdr_o,
    output lpw_pkg::reason_e                            staged_reason_o,
    output logic                                        staged_hold_o,
    input  logic                                        grant_i,
    // payload toward the egress queue of its session
    output logic                                        pay_valid_o,
    input  logic                                        pay_ready_i,
    output logic                [   lpw_pkg::BeatW-1:0] pay_data_o,
    output logic                                        pay_last_o,
    output logic                                        pay_first_o,
    output logic                                        pay_queued_o,
    output logic                [lpw_pkg::SessionW-1:0] pay_session_o
);

  import lpw_pkg::*;

  localparam logic [2:0] PastHeader = 3'd4;

  logic enable_q;
  logic transfer;
  logic [2:0] beat_q;
  logic [BeatW-1:0] assembly_q[HeaderBeats];
  logic pending_q;  // complete header waiting for the staging register
  reason_e pending_reason_q;
  logic pending_hold_q;
  logic staged_q;
  order_hdr_t staged_hdr_q;
  reason_e staged_reason_q;
  logic staged_hold_q;
  logic in_valid_q;
  logic [BeatW-1:0] in_data_q;
  logic in_last_q;
  logic in_first_q;
  logic in_queued_q;
  logic [SessionW-1:0] in_session_q;
  logic route_queued_q;  // session of the message in flight, from its beat 0
  logic [SessionW-1:0] route_session_q;

  // PORT READY
  // The input register takes a beat while it is empty or its beat moves on
  // into the egress queue of its session.
  assign tready_o = enable_q && !init_i && (!in_valid_q || pay_ready_i) &&
      !(pending_q && (beat_q != PastHeader));
  assign transfer = tvalid_i && tready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // BEAT COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (transfer) begin
      if (tlast_i) begin
        beat_q <= '0;
      end else if (beat_q != PastHeader) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // HEADER CHECKS
  logic                   header_beat;
  logic                   complete;
  logic       [BeatW-1:0] beats_now   [HeaderBeats];
  order_hdr_t             hdr_now;
  msg_kind_e              kind_now;
  reason_e                reason_now;

  assign header_beat = transfer && (beat_q != PastHeader);
  assign complete = header_beat && (tlast_i || (beat_q == 3'd3));

  // Beats the message never sent read as zero
  always_comb begin
    for (int b = 0; b < HeaderBeats; b++) begin
      if (b < int'(beat_q)) begin
        beats_now[b] = assembly_q[b];
      end else if (b == int'(beat_q)) begin
        beats_now[b] = tdata_i;
      end else begin
        beats_now[b] = '0;
      end
    end
  end

  assign hdr_now  = order_hdr_t'({beats_now[3], beats_now[2], beats_now[1], beats_now[0]});
  assign kind_now = kind_of(hdr_now.msg_type);

  always_comb begin
    if (beat_q != 3'd3) begin
      reason_now = RSN_FRAMING;
    end else if ((kind_now == KIND_CANCEL) && !tlast_i) begin
      reason_now = RSN_FRAMING;
    end else if ((kind_now == KIND_NEW || kind_now == KIND_REPLACE) && tlast_i) begin
      reason_now = RSN_FRAMING;
    end else if (kind_now == KIND_INVALID) begin
      reason_now = RSN_BAD_TYPE;
    end else if (hdr_now.session >= 8'(NumSessions)) begin
      reason_now = RSN_BAD_SESSION;
    end else begin
      reason_now = RSN_ACCEPT;
    end
  end

  // HEADER ASSEMBLY
  always_ff @(posedge clk_i) begin
    if (header_beat) begin
      for (int b = 0; b < HeaderBeats; b++) begin
        if (complete || (b == int'(beat_q))) begin
          assembly_q[b] <= beats_now[b];
        end
      end
    end
  end

  // STAGING
  // A header that completes while the previous one still waits is parked in
  // the assembly registers and moves up in the cycle that one is granted.
  logic stage_free;

  assign stage_free = !staged_q || grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q  <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      if (complete && stage_free) begin
        staged_q <= 1'b1;
      end else if (pending_q && stage_free) begin
        staged_q  <= 1'b1;
        pending_q <= 1'b0;
      end else begin
        if (grant_i) begin
          staged_q <= 1'b0;
        end
        if (complete) begin
          pending_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (complete && stage_free) begin
      staged_hdr_q    <= hdr_now;
      staged_reason_q <= reason_now;
      staged_hold_q   <= phase_i;
    end else if (pending_q && stage_free) begin
      staged_hdr_q    <= order_hdr_t'({assembly_q[3], assembly_q[2], assembly_q[1], assembly_q[0]});
      staged_reason_q <= pending_reason_q;
      staged_hold_q   <= pending_hold_q;
    end
    if (complete && !stage_free) begin
      pending_reason_q <= reason_now;
      pending_hold_q   <= phase_i;
    end
  end

  assign staged_o = staged_q;
  assign staged_hdr_o = staged_hdr_q;
  assign staged_reason_o = staged_reason_q;
  assign staged_hold_o = staged_hold_q;

  // INPUT REGISTER
  logic                first_now;
  logic                queued_now;
  logic [SessionW-1:0] session_now;

  assign first_now   = (beat_q == 3'd0);
  assign queued_now  = first_now ? (tdata_i[15:8] < 8'(NumSessions)) : route_queued_q;
  assign session_now = first_now ? tdata_i[8+:SessionW] : route_session_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q      <= 1'b0;
      route_queued_q  <= 1'b0;
      route_session_q <= '0;
    end else begin
      if (transfer) begin
        in_valid_q <= 1'b1;
      end else if (pay_ready_i) begin
        in_valid_q <= 1'b0;
      end
      if (transfer && first_now) begin
        route_queued_q  <= queued_now;
        route_session_q <= session_now;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (transfer) begin
      in_data_q    <= tdata_i;
      in_last_q    <= tlast_i;
      in_first_q   <= first_now;
      in_queued_q  <= queued_now;
      in_session_q <= session_now;
    end
  end

  assign pay_valid_o   = in_valid_q;
  assign pay_data_o    = in_data_q;
  assign pay_last_o    = in_last_q;
  assign pay_first_o   = in_first_q;
  assign pay_queued_o  = in_queued_q;
  assign pay_session_o = in_session_q;

  // ASSERTIONS
  `LPW_ASSERT(NoReadyInInit_A, !(init_i && tready_o))
  `LPW_ASSERT(TakeOnlyWhenMoving_A, !(transfer && in_valid_q) || pay_ready_i)
  `LPW_ASSERT(NoGrantUnstaged_A, !grant_i || staged_q)
  `LPW_ASSERT_NEXT(InputStable_A, tvalid_i && !tready_o, tvalid_i && (tdata_i == $past(tdata_i)
                   ) && (tlast_i == $past(tlast_i)))
  `LPW_ASSERT_KNOWN(InputValidKnown_A, tvalid_i)
  `LPW_COVER(HeaderParked_C, complete && !stage_free)

endmodule
