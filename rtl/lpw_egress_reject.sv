// Reject FIFO and two-beat stream toward one strategy.
`include "lpw_assert.svh"

module lpw_egress_reject #(
    parameter int unsigned RejFifoDepth = lpw_pkg::RejFifoDepth,
    localparam int unsigned LevelW = $clog2(RejFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input lpw_pkg::reject_msg_t push_msg_i,
    output logic [LevelW-1:0] level_o,
    output logic [LevelW-1:0] level_drained_o,  // after this cycle's transfer, without its push
    output logic tvalid_o,
    input logic tready_i,
    output logic [lpw_pkg::BeatW-1:0] tdata_o,
    output logic tlast_o
);

  import lpw_pkg::*;

  // A pushed reject spends its first cycle in the input register and then
  // moves into the FIFO, whose head sits in a register. The push and the
  // stream therefore both end and start at flops, and beat 0 is still shown
  // in the cycle after the push.
  logic                     in_valid_q;
  reject_msg_t              in_msg_q;
  logic                     beat_q;
  logic        [LevelW-1:0] level_q;  // messages until their beat 1 is taken

  reject_msg_t              shown;
  logic                     pop;
  logic                     fifo_in_ready;
  logic                     head_valid;
  reject_msg_t              head;
  logic        [LevelW-1:0] fifo_level;

  // STREAM
  assign shown = head_valid ? head : in_msg_q;
  assign tvalid_o = head_valid || in_valid_q;
  assign tdata_o = beat_q ? shown.time_ns : shown[BeatW-1:0];
  assign tlast_o = beat_q;
  assign pop = tvalid_o && tready_i && beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
    end else if (tvalid_o && tready_i) begin
      beat_q <= !beat_q;
    end
  end

  // INPUT REGISTER
  // The message word is loaded in every cycle and used only with its valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_msg_q <= push_msg_i;
  end

  // FIFO WITH HEAD REGISTER
  lpw_fifo #(
      .Width  ($bits(reject_msg_t)),
      .Depth  (RejFifoDepth),
      .HeadReg(1'b1)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_q),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (in_msg_q),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .level_o    (fifo_level)
  );

  // LEVEL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + LevelW'(push_i) - LevelW'(pop);
    end
  end

  assign level_o = level_q;
  assign level_drained_o = level_q - LevelW'(pop);

  // ASSERTIONS
  `LPW_ASSERT_STATIC(DepthForStages_A, RejFifoDepth >= 2)
  `LPW_ASSERT(NoOverflow_A, !push_i || (32'(level_q) < RejFifoDepth))
  `LPW_ASSERT(FifoNoOverflow_A, !in_valid_q || fifo_in_ready)
  `LPW_ASSERT(SecondBeatOfHead_A, !beat_q || head_valid)
  `LPW_ASSERT(LevelSum_A, 32'(level_q) == 32'(fifo_level) + 32'(in_valid_q))
  `LPW_ASSERT_NEXT(OutStable_A, tvalid_o && !tready_i, tvalid_o && (tdata_o == $past(tdata_o)
                   ) && (tlast_o == $past(tlast_o)))

endmodule
