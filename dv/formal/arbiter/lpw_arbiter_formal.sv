// Proof harness of the header arbiter with every input left free.
`include "lpw_assert.svh"

module lpw_arbiter_formal (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         init_i,
    input logic                         phase_i,
    input logic [lpw_pkg::NumPorts-1:0] staged_i,
    input logic [lpw_pkg::NumPorts-1:0] rej_credit_ok_i,
    input logic                         audit_ok_i,
    input logic                         readback_i
);

  import lpw_pkg::*;

  // RESET AT THE START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // DESIGN
  logic                grant;
  logic [   PortW-1:0] grant_port;
  logic [NumPorts-1:0] grant_onehot;

  lpw_hdr_arbiter u_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_i         (init_i),
      .phase_i        (phase_i),
      .staged_i       (staged_i),
      .rej_credit_ok_i(rej_credit_ok_i),
      .audit_ok_i     (audit_ok_i),
      .readback_i     (readback_i),
      .grant_o        (grant),
      .grant_port_o   (grant_port),
      .grant_onehot_o (grant_onehot)
  );

  // CHECKER
  lpw_hdr_arbiter_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_i         (init_i),
      .phase_i        (phase_i),
      .staged_i       (staged_i),
      .rej_credit_ok_i(rej_credit_ok_i),
      .audit_ok_i     (audit_ok_i),
      .readback_i     (readback_i),
      .grant_i        (grant),
      .grant_port_i   (grant_port),
      .grant_onehot_i (grant_onehot)
  );

endmodule
