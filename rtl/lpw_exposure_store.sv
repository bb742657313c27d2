// Exposure store: state RAMs, read pipeline, serializer and readback.
`include "lpw_assert.svh"

module lpw_exposure_store #(
    parameter  int unsigned NumAccounts = lpw_pkg::NumAccounts,
    parameter  int unsigned PosSets     = lpw_pkg::PosSets,
    localparam int unsigned SetAW       = (PosSets > 1) ? $clog2(PosSets) : 1,
    localparam int unsigned AcctAW      = (NumAccounts > 1) ? $clog2(NumAccounts) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_i,
    input logic [11:0] init_addr_i,
    input logic phase_i,
    // position tags of a new order (G)
    input logic tag_rd_valid_i,
    input logic [lpw_pkg::PosSetW-1:0] tag_rd_set_i,
    // order, state request (G+4)
    input logic ord_rd_valid_i,
    input logic ord_rd_new_i,
    input logic ord_rd_pos_i,
    input logic [lpw_pkg::PosSetW-1:0] ord_rd_set_i,
    input logic [lpw_pkg::PosWayW-1:0] ord_rd_way_i,
    input lpw_pkg::position_tag_t ord_rd_tag_i,
    input logic ord_rd_acct_i,
    input logic [lpw_pkg::AccountW-1:0] ord_rd_account_i,
    // report, state request (R+4)
    input logic rpt_rd_valid_i,
    input logic [lpw_pkg::AccountW-1:0] rpt_rd_account_i,
    input logic [lpw_pkg::PosSetW-1:0] rpt_rd_set_i,
    input logic [lpw_pkg::PosWayW-1:0] rpt_rd_way_i,
    // order, serializer cycle 1 (G+8)
    input logic ord_acct_i,
    input logic ord_apply_i,
    input logic ord_replace_i,
    input logic ord_side_i,
    input logic [lpw_pkg::QtyW-1:0] ord_qty_i,
    input logic [lpw_pkg::QtyW-1:0] ord_rec_qty_i,
    input logic [lpw_pkg::WordW-2:0] ord_notional_i,
    input logic [lpw_pkg::WordW-2:0] ord_rec_notional_i,
    input logic [lpw_pkg::WordW-1:0] ord_own_lim_i,
    input logic [lpw_pkg::WordW-1:0] ord_credit_lim_i,
    input logic [lpw_pkg::WordW-1:0] ord_firm_lim_i,
    // order, serializer cycle 2 (G+9)
    input logic ord_pass_i,
    input logic ord_waive_i,
    // rate limiter, account bucket in cycle 1 and results in cycle 2
    output logic [lpw_pkg::TimeW-1:0] rate_acct_tat_o,
    input logic rate_valid_i,
    input logic rate_sess_fail_i,
    input logic rate_acct_fail_i,
    input logic rate_acct_move_i,
    input logic [lpw_pkg::TimeW-1:0] rate_acct_tat_i,
    input logic [lpw_pkg::NumSessions-1:0][lpw_pkg::TimeW-1:0] rate_sess_tat_i,
    // order result in serializer cycle 2 (G+9)
    output logic ord_res_valid_o,
    output logic ord_accept_o,
    output logic ord_set_full_o,
    output logic ord_overflow_o,
    output logic ord_pos_limit_o,
    output logic ord_credit_limit_o,
    output logic ord_firm_limit_o,
    output logic ord_rate_session_o,
    output logic ord_rate_account_o,
    output logic [lpw_pkg::PosSetW-1:0] ord_pos_set_o,
    output logic [lpw_pkg::PosWayW-1:0] ord_pos_way_o,
    output logic [lpw_pkg::WordW-2:0] ord_credit_used_o,
    // report effect and amounts, serializer cycle 1 (R+8)
    input logic rpt_effect_valid_i,
    input lpw_pkg::rpt_effect_t rpt_effect_i,
    input lpw_pkg::rpt_amount_t rpt_amount_i,
    // table access
    input logic tbl_req_valid_i,
    input lpw_pkg::tbl_req_t tbl_req_i,
    output logic tbl_rsp_valid_o,
    output lpw_pkg::tbl_rsp_t tbl_rsp_o,
    // events
    output logic saturation_o,
    output logic position_free_o
);

  import lpw_pkg::*;
  import lpw_exposure_pkg::*;

  // STATE RAMS
  logic                           tag_re;
  logic          [     SetAW-1:0] tag_raddr;
  position_tag_t [   PosWays-1:0] tag_rdata;
  logic          [   PosWays-1:0] tag_rvalid;
  logic                           state_re;
  logic          [     SetAW-1:0] state_raddr;
  state_set_t                     state_rdata;
  logic                           state_rvalid;
  logic                           acct_re;
  logic          [    AcctAW-1:0] acct_raddr;
  acct_state_t                    acct_rdata;
  logic                           acct_rvalid;
  logic signed   [     WordW-1:0] firm_q;
  res_t                           w1;
  res_t                           w2;
  res_t                           w3;
  res_t                           w4;
  logic                           w1_writes;
  tag_write_t                     tag_write;
  tag_write_t    [TagLatency-1:0] tag_hist;
  logic                           rb_issue;
  tbl_req_t                       rb_req;
  rd_stage_t                      s1_d;
  acct_state_t                    acct_q3;
  logic                           s1_tag_key;
  op_id_t                         s2_id;
  state_set_t                     set2;
  acct_state_t                    acct2;
  logic signed   [     WordW-1:0] firm2;

  // Every write comes from the result register
  lpw_exposure_rams #(
      .NumAccounts(NumAccounts),
      .PosSets    (PosSets),
      .TagW       ($bits(position_tag_t)),
      .StateW     ($bits(state_set_t)),
      .AcctW      ($bits(acct_state_t)),
      .TagGroups  (TagGroups),
      .StateGroups(StateGroups)
  ) u_rams (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_i        (init_i),
      .init_addr_i   (init_addr_i),
      .tag_re_i      (tag_re),
      .tag_raddr_i   (tag_raddr),
      .tag_rdata_o   (tag_rdata),
      .tag_rvalid_o  (tag_rvalid),
      .state_re_i    (state_re),
      .state_raddr_i (state_raddr),
      .state_rdata_o (state_rdata),
      .state_rvalid_o(state_rvalid),
      .acct_re_i     (acct_re),
      .acct_raddr_i  (acct_raddr),
      .acct_rdata_o  (acct_rdata),
      .acct_rvalid_o (acct_rvalid),
      .firm_q_o      (firm_q),
      .tag_we_i      (tag_write.valid && !init_i),
      .tag_waddr_i   (tag_write.set[SetAW-1:0]),
      .tag_wway_i    (tag_write.way),
      .tag_wdata_i   (tag_write.tag),
      .state_we_i    (w1.id.valid && w1.writes && w1.id.pos && !init_i),
      .state_waddr_i (w1.id.set[SetAW-1:0]),
      .state_wdata_i (w1.pset),
      .acct_we_i     (w1.id.valid && w1.writes && w1.id.acct && !init_i),
      .acct_waddr_i  (w1.id.account[AcctAW-1:0]),
      .acct_wdata_i  (w1.acct),
      .firm_we_i     (w1.id.valid && w1.writes && !init_i),
      .firm_wdata_i  (w1.firm)
  );

  // READ PIPELINE
  lpw_exposure_read #(
      .NumAccounts(NumAccounts),
      .PosSets    (PosSets)
  ) u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase_i),
      .tag_rd_valid_i  (tag_rd_valid_i),
      .tag_rd_set_i    (tag_rd_set_i),
      .ord_rd_valid_i  (ord_rd_valid_i),
      .ord_rd_new_i    (ord_rd_new_i),
      .ord_rd_pos_i    (ord_rd_pos_i),
      .ord_rd_set_i    (ord_rd_set_i),
      .ord_rd_way_i    (ord_rd_way_i),
      .ord_rd_tag_i    (ord_rd_tag_i),
      .ord_rd_acct_i   (ord_rd_acct_i),
      .ord_rd_account_i(ord_rd_account_i),
      .rpt_rd_valid_i  (rpt_rd_valid_i),
      .rpt_rd_account_i(rpt_rd_account_i),
      .rpt_rd_set_i    (rpt_rd_set_i),
      .rpt_rd_way_i    (rpt_rd_way_i),
      .rb_issue_i      (rb_issue),
      .rb_req_i        (rb_req),
      .tag_re_o        (tag_re),
      .tag_raddr_o     (tag_raddr),
      .tag_rdata_i     (tag_rdata),
      .tag_rvalid_i    (tag_rvalid),
      .state_re_o      (state_re),
      .state_raddr_o   (state_raddr),
      .acct_re_o       (acct_re),
      .acct_raddr_o    (acct_raddr),
      .acct_rdata_i    (acct_rdata),
      .acct_rvalid_i   (acct_rvalid),
      .s2_id_i         (s2_id),
      .w1_i            (w1),
      .w2_i            (w2),
      .w3_i            (w3),
      .w4_i            (w4),
      .w1_writes_i     (w1_writes),
      .tag_write_i     (tag_write),
      .s1_d_o          (s1_d),
      .acct_q3_o       (acct_q3),
      .s1_tag_key_o    (s1_tag_key),
      .tag_hist_o      (tag_hist)
  );

  // SERIALIZER
  lpw_exposure_serializer u_serializer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .phase_i           (phase_i),
      .s1_d_i            (s1_d),
      .acct_q3_i         (acct_q3),
      .s1_tag_key_i      (s1_tag_key),
      .state_rdata_i     (state_rdata),
      .state_rvalid_i    (state_rvalid),
      .firm_i            (firm_q),
      .ord_acct_i        (ord_acct_i),
      .ord_apply_i       (ord_apply_i),
      .ord_replace_i     (ord_replace_i),
      .ord_side_i        (ord_side_i),
      .ord_qty_i         (ord_qty_i),
      .ord_rec_qty_i     (ord_rec_qty_i),
      .ord_notional_i    (ord_notional_i),
      .ord_rec_notional_i(ord_rec_notional_i),
      .ord_own_lim_i     (ord_own_lim_i),
      .ord_credit_lim_i  (ord_credit_lim_i),
      .ord_firm_lim_i    (ord_firm_lim_i),
      .ord_pass_i        (ord_pass_i),
      .ord_waive_i       (ord_waive_i),
      .rate_acct_tat_o   (rate_acct_tat_o),
      .rate_valid_i      (rate_valid_i),
      .rate_sess_fail_i  (rate_sess_fail_i),
      .rate_acct_fail_i  (rate_acct_fail_i),
      .rate_acct_move_i  (rate_acct_move_i),
      .rate_acct_tat_i   (rate_acct_tat_i),
      .ord_res_valid_o   (ord_res_valid_o),
      .ord_accept_o      (ord_accept_o),
      .ord_set_full_o    (ord_set_full_o),
      .ord_overflow_o    (ord_overflow_o),
      .ord_pos_limit_o   (ord_pos_limit_o),
      .ord_credit_limit_o(ord_credit_limit_o),
      .ord_firm_limit_o  (ord_firm_limit_o),
      .ord_rate_session_o(ord_rate_session_o),
      .ord_rate_account_o(ord_rate_account_o),
      .ord_pos_set_o     (ord_pos_set_o),
      .ord_pos_way_o     (ord_pos_way_o),
      .ord_credit_used_o (ord_credit_used_o),
      .rpt_effect_valid_i(rpt_effect_valid_i),
      .rpt_effect_i      (rpt_effect_i),
      .rpt_amount_i      (rpt_amount_i),
      .s2_id_o           (s2_id),
      .set2_o            (set2),
      .acct2_o           (acct2),
      .firm2_o           (firm2),
      .w1_o              (w1),
      .w2_o              (w2),
      .w3_o              (w3),
      .w4_o              (w4),
      .w1_writes_o       (w1_writes),
      .tag_write_o       (tag_write),
      .saturation_o      (saturation_o),
      .position_free_o   (position_free_o)
  );

  // READBACK
  lpw_exposure_readback #(
      .NumAccounts(NumAccounts),
      .PosSets    (PosSets)
  ) u_readback (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_i         (init_i),
      .phase_i        (phase_i),
      .ord_rd_valid_i (ord_rd_valid_i),
      .tbl_req_valid_i(tbl_req_valid_i),
      .tbl_req_i      (tbl_req_i),
      .tbl_rsp_valid_o(tbl_rsp_valid_o),
      .tbl_rsp_o      (tbl_rsp_o),
      .rb_issue_o     (rb_issue),
      .rb_req_o       (rb_req),
      .tag_rdata_i    (tag_rdata),
      .tag_rvalid_i   (tag_rvalid),
      .tag_hist_i     (tag_hist),
      .tag_write_i    (tag_write),
      .s2_id_i        (s2_id),
      .set2_i         (set2),
      .acct2_i        (acct2),
      .firm2_i        (firm2),
      .rate_sess_tat_i(rate_sess_tat_i)
  );

endmodule
