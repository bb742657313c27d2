// Position tag and state RAMs, account state RAM and firm register of the serializer.
`include "lpw_assert.svh"

module lpw_exposure_rams #(
    parameter  int unsigned NumAccounts = lpw_pkg::NumAccounts,
    parameter  int unsigned PosSets     = lpw_pkg::PosSets,
    parameter  int unsigned TagW        = 1,
    parameter  int unsigned StateW      = 1,
    parameter  int unsigned AcctW       = 1,
    parameter  int unsigned TagGroups   = 2,
    parameter  int unsigned StateGroups = 8,
    localparam int unsigned SetAW       = (PosSets > 1) ? $clog2(PosSets) : 1,
    localparam int unsigned AcctAW      = (NumAccounts > 1) ? $clog2(NumAccounts) : 1
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         init_i,
    input  logic        [                11:0]           init_addr_i,
    // reads
    input  logic                                         tag_re_i,
    input  logic        [           SetAW-1:0]           tag_raddr_i,
    output logic        [lpw_pkg::PosWays-1:0][TagW-1:0] tag_rdata_o,
    output logic        [lpw_pkg::PosWays-1:0]           tag_rvalid_o,
    input  logic                                         state_re_i,
    input  logic        [           SetAW-1:0]           state_raddr_i,
    output logic        [          StateW-1:0]           state_rdata_o,
    output logic                                         state_rvalid_o,
    input  logic                                         acct_re_i,
    input  logic        [          AcctAW-1:0]           acct_raddr_i,
    output logic        [           AcctW-1:0]           acct_rdata_o,
    output logic                                         acct_rvalid_o,
    output logic signed [  lpw_pkg::WordW-1:0]           firm_q_o,
    // writes from the result register
    input  logic                                         tag_we_i,
    input  logic        [           SetAW-1:0]           tag_waddr_i,
    input  logic        [lpw_pkg::PosWayW-1:0]           tag_wway_i,
    input  logic        [            TagW-1:0]           tag_wdata_i,
    input  logic                                         state_we_i,
    input  logic        [           SetAW-1:0]           state_waddr_i,
    input  logic        [          StateW-1:0]           state_wdata_i,
    input  logic                                         acct_we_i,
    input  logic        [          AcctAW-1:0]           acct_waddr_i,
    input  logic        [           AcctW-1:0]           acct_wdata_i,
    input  logic                                         firm_we_i,
    input  logic signed [  lpw_pkg::WordW-1:0]           firm_wdata_i
);

  import lpw_pkg::*;

  // INIT SWEEP
  // The sweep clears every word through the write ports, and the firm total
  // is a register.
  logic [PosWays-1:0] tag_we;
  logic [  SetAW-1:0] tag_waddr;
  logic [   TagW-1:0] tag_wdata;
  logic               state_we;
  logic [  SetAW-1:0] state_waddr;
  logic [ StateW-1:0] state_wdata;
  logic               acct_we;
  logic [ AcctAW-1:0] acct_waddr;
  logic [  AcctW-1:0] acct_wdata;

  always_comb begin
    tag_we             = '0;
    tag_we[tag_wway_i] = tag_we_i;
    tag_waddr          = tag_waddr_i;
    tag_wdata          = tag_wdata_i;
    state_we           = state_we_i;
    state_waddr        = state_waddr_i;
    state_wdata        = state_wdata_i;
    acct_we            = acct_we_i;
    acct_waddr         = acct_waddr_i;
    acct_wdata         = acct_wdata_i;
    if (init_i) begin
      tag_we      = {PosWays{32'(init_addr_i) < PosSets}};
      tag_waddr   = init_addr_i[SetAW-1:0];
      tag_wdata   = '0;
      state_we    = 32'(init_addr_i) < PosSets;
      state_waddr = init_addr_i[SetAW-1:0];
      state_wdata = '0;
      acct_we     = 32'(init_addr_i) < NumAccounts;
      acct_waddr  = init_addr_i[AcctAW-1:0];
      acct_wdata  = '0;
    end
  end

  // RAMS
  for (genvar w = 0; w < PosWays; w++) begin : g_tag_way
    lpw_ram_1r1w #(
        .Depth      (PosSets),
        .Width      (TagW),
        .Pipelined  (1'b1),
        .MacroGroups(TagGroups)
    ) u_tag_ram (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .re_i    (tag_re_i),
        .raddr_i (tag_raddr_i),
        .rdata_o (tag_rdata_o[w]),
        .rvalid_o(tag_rvalid_o[w]),
        .we_i    (tag_we[w]),
        .waddr_i (tag_waddr),
        .wdata_i (tag_wdata)
    );
  end

  lpw_ram_1r1w #(
      .Depth      (PosSets),
      .Width      (StateW),
      .Pipelined  (1'b1),
      .MacroGroups(StateGroups)
  ) u_state_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (state_re_i),
      .raddr_i (state_raddr_i),
      .rdata_o (state_rdata_o),
      .rvalid_o(state_rvalid_o),
      .we_i    (state_we),
      .waddr_i (state_waddr),
      .wdata_i (state_wdata)
  );

  lpw_ram_1r1w #(
      .Depth      (NumAccounts),
      .Width      (AcctW),
      .Pipelined  (1'b1),
      .MacroGroups(1)
  ) u_acct_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (acct_re_i),
      .raddr_i (acct_raddr_i),
      .rdata_o (acct_rdata_o),
      .rvalid_o(acct_rvalid_o),
      .we_i    (acct_we),
      .waddr_i (acct_waddr),
      .wdata_i (acct_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      firm_q_o <= '0;
    end else if (init_i) begin
      firm_q_o <= '0;
    end else if (firm_we_i) begin
      firm_q_o <= firm_wdata_i;
    end
  end

  // ASSERTIONS
  `LPW_ASSERT(NoWriteDuringInit_A, !init_i || !(tag_we_i || state_we_i || acct_we_i || firm_we_i))

endmodule
