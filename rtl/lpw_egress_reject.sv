// Reject FIFO and two-beat stream toward one strategy.
`include "lpw_assert.svh"

module lpw_egress_reject #(
    parameter int unsigned RejFifoDepth = lpw_pkg::RejFifoDepth,
    localparam int unsigned LevelW = $clog2(RejFifoDepth + 1)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      push_i,
    input  lpw_pkg::reject_msg_t                      push_msg_i,
    output logic                 [        LevelW-1:0] level_o,
    output logic                 [        LevelW-1:0] level_next_o,
    output logic                                      tvalid_o,
    input  logic                                      tready_i,
    output logic                 [lpw_pkg::BeatW-1:0] tdata_o,
    output logic                                      tlast_o
);

  import lpw_pkg::*;

  logic        in_ready;
  reject_msg_t head;
  logic        beat_q;
  logic        pop;

  // A message counts in the level until its last beat is taken
  lpw_fifo #(
      .Width($bits(reject_msg_t)),
      .Depth(RejFifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i),
      .in_ready_o (in_ready),
      .in_data_i  (push_msg_i),
      .out_valid_o(tvalid_o),
      .out_ready_i(pop),
      .out_data_o (head),
      .level_o    (level_o)
  );

  assign pop = tvalid_o && tready_i && beat_q;
  assign level_next_o = level_o + LevelW'(push_i) - LevelW'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
    end else if (tvalid_o && tready_i) begin
      beat_q <= !beat_q;
    end
  end

  assign tdata_o = beat_q ? head.time_ns : head[BeatW-1:0];
  assign tlast_o = beat_q;

  // ASSERTIONS
  `LPW_ASSERT(NoOverflow_A, !push_i || in_ready)
  `LPW_ASSERT_NEXT(OutStable_A, tvalid_o && !tready_i, tvalid_o && (tdata_o == $past(tdata_o)
                   ) && (tlast_o == $past(tlast_o)))

endmodule
