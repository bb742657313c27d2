// Round-robin header arbiter, one grant in each even cycle.
`include "lpw_assert.svh"

module lpw_hdr_arbiter (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         init_i,
    input  logic                         phase_i,
    input  logic [lpw_pkg::NumPorts-1:0] staged_i,
    input  logic [lpw_pkg::NumPorts-1:0] rej_credit_ok_i,
    input  logic                         audit_ok_i,
    input  logic                         readback_i,
    output logic                         grant_o,
    output logic [   lpw_pkg::PortW-1:0] grant_port_o,
    output logic [lpw_pkg::NumPorts-1:0] grant_onehot_o
);

  import lpw_pkg::*;

  logic [   PortW-1:0] rr_q;
  logic                slot;
  logic [NumPorts-1:0] candidates;
  logic [NumPorts-1:0] rotated;
  logic                found;
  logic [   PortW-1:0] offset;
  logic                readback_skip;

  assign slot = !init_i && !phase_i && !readback_skip;
  assign candidates = staged_i & rej_credit_ok_i & {NumPorts{audit_ok_i}};

  // FIRST CANDIDATE FROM THE POINTER
  always_comb begin
    rotated = (candidates >> rr_q) | (candidates << (NumPorts - 32'(rr_q)));
    found   = 1'b0;
    offset  = '0;
    for (int i = NumPorts - 1; i >= 0; i--) begin
      if (rotated[i]) begin
        found  = 1'b1;
        offset = PortW'(i);
      end
    end
  end

  assign grant_o = slot && found;
  assign grant_port_o = rr_q + offset;

  always_comb begin
    grant_onehot_o = '0;
    grant_onehot_o[grant_port_o] = grant_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (grant_o) begin
      rr_q <= grant_port_o + 1'b1;
    end
  end

  // READBACK SLOT
  // A control-port readback needs a read cycle that no order or report uses.
  // After ReadbackSlots granted slots in a row the next order slot is left
  // empty, and a slot without a grant ends the wait on its own.
  localparam int unsigned ReadbackSlots = 4;

  logic       readback_wait_q;
  logic [2:0] readback_count_q;
  logic       even_cycle;

  assign even_cycle = !init_i && !phase_i;
  assign readback_skip = readback_wait_q && (readback_count_q == 3'(ReadbackSlots));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_wait_q  <= 1'b0;
      readback_count_q <= '0;
    end else if (readback_i) begin
      readback_wait_q  <= 1'b1;
      readback_count_q <= '0;
    end else if (even_cycle && readback_wait_q) begin
      if (grant_o) begin
        readback_count_q <= readback_count_q + 1'b1;
      end else begin
        readback_wait_q <= 1'b0;
      end
    end
  end

  // SLOT BOUND
  // Consecutive slots in which a port was a candidate and was passed over.
  // Round robin puts at most seven other ports ahead of it.
  logic [NumPorts-1:0][3:0] wait_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[p] <= '0;
      end else if (slot) begin
        if (candidates[p] && !grant_onehot_o[p]) begin
          wait_q[p] <= (wait_q[p] == 4'hF) ? wait_q[p] : wait_q[p] + 1'b1;
        end else begin
          wait_q[p] <= '0;
        end
      end
    end

    `LPW_ASSERT(EightSlotBound_A,
                !(slot && candidates[p]) || (wait_q[p] < 4'd7) || grant_onehot_o[p])
    `LPW_ASSERT(WaitBelowEight_A, wait_q[p] <= 4'd7)
  end

  // ASSERTIONS
  `LPW_ASSERT(GrantEvenOnly_A, !grant_o || (!phase_i && !init_i))
  `LPW_ASSERT(NoGrantInReadbackSlot_A, !readback_skip || !grant_o)
  `LPW_ASSERT(ReadbackCountBound_A, readback_count_q <= 3'(ReadbackSlots))
  `LPW_ASSERT(GrantIsCandidate_A, !grant_o || candidates[grant_port_o])
  `LPW_ASSERT(GrantWhenCandidate_A, !(slot && (candidates != '0)) || grant_o)
  `LPW_ASSERT_KNOWN(GrantKnown_A, grant_o)
  `LPW_COVER(AllStaged_C, slot && (candidates == '1))
  `LPW_COVER(ReadbackSlot_C, even_cycle && readback_skip)

endmodule
