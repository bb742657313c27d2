// Position tag and state RAMs, account state RAM, firm register and readback port of the serializer.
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
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       init_i,
    input  logic              [                        11:0]           init_addr_i,
    // reads
    input  logic                                                       tag_re_i,
    input  logic              [                   SetAW-1:0]           tag_raddr_i,
    output logic              [        lpw_pkg::PosWays-1:0][TagW-1:0] tag_rdata_o,
    output logic              [        lpw_pkg::PosWays-1:0]           tag_rvalid_o,
    input  logic                                                       state_re_i,
    input  logic              [                   SetAW-1:0]           state_raddr_i,
    output logic              [                  StateW-1:0]           state_rdata_o,
    output logic                                                       state_rvalid_o,
    input  logic                                                       acct_re_i,
    input  logic              [                  AcctAW-1:0]           acct_raddr_i,
    output logic              [                   AcctW-1:0]           acct_rdata_o,
    output logic                                                       acct_rvalid_o,
    output logic signed       [          lpw_pkg::WordW-1:0]           firm_q_o,
    // writes from the result register
    input  logic                                                       tag_we_i,
    input  logic              [                   SetAW-1:0]           tag_waddr_i,
    input  logic              [        lpw_pkg::PosWayW-1:0]           tag_wway_i,
    input  logic              [                    TagW-1:0]           tag_wdata_i,
    input  logic                                                       state_we_i,
    input  logic              [                   SetAW-1:0]           state_waddr_i,
    input  logic              [                  StateW-1:0]           state_wdata_i,
    input  logic                                                       acct_we_i,
    input  logic              [                  AcctAW-1:0]           acct_waddr_i,
    input  logic              [                   AcctW-1:0]           acct_wdata_i,
    input  logic                                                       firm_we_i,
    input  logic signed       [          lpw_pkg::WordW-1:0]           firm_wdata_i,
    // table access
    input  logic                                                       tbl_req_valid_i,
    input  lpw_pkg::tbl_req_t                                          tbl_req_i,
    output logic                                                       tbl_rsp_valid_o,
    output lpw_pkg::tbl_rsp_t                                          tbl_rsp_o,
    output logic                                                       rb_pending_o,
    output lpw_pkg::tbl_req_t                                          rb_req_o,
    input  logic                                                       rb_issue_i,
    input  logic                                                       rb_done_i,
    input  logic              [lpw_pkg::TblDataWords*32-1:0]           rb_rdata_i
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

  // READBACK REQUESTS
  logic        rb_bad;
  logic        own_table;
  logic [15:0] rb_index;

  assign own_table = tbl_req_i.table_id inside {TBL_ACCOUNT_ST, TBL_POSITION, TBL_FIRM_ST,
                                                 TBL_SESSION_ST};
  assign rb_index = tbl_req_i.index;

  always_comb begin
    rb_bad = tbl_req_i.write;
    case (tbl_req_i.table_id)
      TBL_ACCOUNT_ST: rb_bad |= 32'(rb_index) >= NumAccounts;
      TBL_POSITION:   rb_bad |= 32'(rb_index) >= PosSets * PosWays;
      TBL_SESSION_ST: rb_bad |= 32'(rb_index) >= NumSessions;
      default:        rb_bad |= rb_index != '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_pending_o    <= 1'b0;
      rb_req_o        <= '0;
      tbl_rsp_valid_o <= 1'b0;
      tbl_rsp_o       <= '0;
    end else begin
      tbl_rsp_valid_o <= 1'b0;
      if (tbl_req_valid_i && own_table) begin
        if (rb_bad) begin
          tbl_rsp_valid_o <= 1'b1;
          tbl_rsp_o       <= '{error: 1'b1, rdata: '0};
        end else begin
          rb_pending_o <= 1'b1;
          rb_req_o     <= tbl_req_i;
        end
      end else if (rb_issue_i) begin
        rb_pending_o <= 1'b0;
      end
      if (rb_done_i) begin
        tbl_rsp_valid_o <= 1'b1;
        tbl_rsp_o       <= '{error: 1'b0, rdata: rb_rdata_i};
      end
    end
  end

  // ASSERTIONS
  `LPW_ASSERT(IssueOnlyWhenPending_A, !rb_issue_i || rb_pending_o)
  `LPW_ASSERT(NoWriteDuringInit_A, !init_i || !(tag_we_i || state_we_i || acct_we_i || firm_we_i))
  `LPW_ASSERT_KNOWN(ResponseKnown_A, tbl_rsp_valid_o)

endmodule
