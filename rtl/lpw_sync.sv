// Flop synchronizer for asynchronous inputs.
`include "lpw_assert.svh"

module lpw_sync #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] stage_q[Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Stages; s++) begin
        stage_q[s] <= ResetValue;
      end
    end else begin
      stage_q[0] <= d_i;
      for (int s = 1; s < Stages; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  assign q_o = stage_q[Stages-1];

  // ASSERTIONS
  `LPW_ASSERT_STATIC(TwoStages_A, Stages >= 2)
  `LPW_ASSERT_STATIC(WidthPositive_A, Width > 0)

endmodule
