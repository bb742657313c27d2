// Formal environment of the exposure store with free order, report and readback ops.
`include "lpw_assert.svh"

module lpw_exposure_fv #(
  parameter  int unsigned NumAccounts = 4,
  parameter  int unsigned PosSets     = 4,
  parameter  int unsigned NumInst     = 4,
  localparam int unsigned SetAW       = (PosSets > 1) ? $clog2(PosSets) : 1,
  localparam int unsigned AcctAW      = (NumAccounts > 1) ? $clog2(NumAccounts) : 1,
  localparam int unsigned InstAW      = $clog2(NumInst),
  localparam int unsigned QtyShapeW   = 5,
  localparam int unsigned LoShapeW    = 5,
  localparam int unsigned HiShapeW    = 3
) (
  input logic                                      clk_i,
  // tag read of a new order (G)
  input logic                                      tag_valid_i,
  input logic               [           SetAW-1:0] tag_set_i,
  // order op, state request (G+4)
  input logic                                      ord_valid_i,
  input lpw_pkg::msg_kind_e                        ord_kind_i,
  input logic                                      ord_known_i,
  input logic               [          AcctAW-1:0] ord_account_i,
  input logic               [          InstAW-1:0] ord_inst_i,
  input logic               [           SetAW-1:0] ord_rec_set_i,
  input logic               [lpw_pkg::PosWayW-1:0] ord_rec_way_i,
  // order op, cycle 1
  input logic                                      ord_live_i,
  input logic                                      ord_side_i,
  input logic               [       QtyShapeW-1:0] ord_qty_i,
  input logic               [       QtyShapeW-1:0] ord_rec_qty_i,
  input logic               [        LoShapeW-1:0] ord_notional_lo_i,
  input logic               [        HiShapeW-1:0] ord_notional_hi_i,
  input logic               [        LoShapeW-1:0] ord_rec_notional_lo_i,
  input logic               [        HiShapeW-1:0] ord_rec_notional_hi_i,
  input logic               [        LoShapeW-1:0] ord_own_lim_lo_i,
  input logic               [        LoShapeW-1:0] ord_credit_lim_lo_i,
  input logic               [        LoShapeW-1:0] ord_firm_lim_lo_i,
  input logic               [        HiShapeW-1:0] ord_own_lim_hi_i,
  input logic               [        HiShapeW-1:0] ord_credit_lim_hi_i,
  input logic               [        HiShapeW-1:0] ord_firm_lim_hi_i,
  // order op, cycle 2
  input logic                                      ord_pass_i,
  input logic                                      ord_waive_i,
  input logic                                      rate_sess_fail_i,
  input logic                                      rate_acct_fail_i,
  input logic                                      rate_acct_move_i,
  input logic               [  lpw_pkg::TimeW-1:0] rate_acct_tat_i,
  // report op, state request (R+4)
  input logic                                      rpt_valid_i,
  input logic               [          AcctAW-1:0] rpt_account_i,
  input logic               [           SetAW-1:0] rpt_set_i,
  input logic               [lpw_pkg::PosWayW-1:0] rpt_way_i,
  // report op, cycle 1 (R+8)
  input logic                                      rpt_live_i,
  input logic                                      rpt_unexpected_i,
  input logic                                      rpt_side_i,
  input logic                                      rpt_ends_i,
  input logic               [       QtyShapeW-1:0] rpt_own_dec_i,
  input logic               [       QtyShapeW-1:0] rpt_other_dec_i,
  input logic               [        HiShapeW-1:0] rpt_credit_dec_hi_i,
  input logic               [        LoShapeW-1:0] rpt_credit_dec_lo_i,
  // readback
  input logic                                      tbl_valid_i,
  input logic                                      tbl_write_i,
  input logic               [                 1:0] tbl_select_i,
  input logic               [                15:0] tbl_index_i
);

  import lpw_pkg::*;

  localparam int unsigned SweepCycles = (NumAccounts > PosSets) ? NumAccounts : PosSets;

  // RESET, INIT SWEEP AND PHASE
  // Reset is asserted in the first cycle only, and the sweep and phase follow
  // the top level.
  logic        first_q = 1'b1;
  logic        rst_ni;
  logic        init_q;
  logic [11:0] init_addr_q;
  logic        phase_q;

  always_ff @(posedge clk_i) first_q <= 1'b0;
  assign rst_ni = !first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
      phase_q     <= 1'b0;
    end else begin
      if (init_q) begin
        init_addr_q <= init_addr_q + 12'd1;
        if (init_addr_q == 12'(SweepCycles - 1)) init_q <= 1'b0;
      end
      phase_q <= !init_q && !phase_q;
    end
  end

  // INSTRUMENTS AND POSITION SETS
  // Instrument IDs and the set of each (account, instrument) are free but fixed
  // for the run, so every hash and every ID pattern is covered.
  logic [InstIdW-1:0] inst_id_q[NumInst];
  logic [SetAW-1:0] set_map_q[NumAccounts][NumInst];

  always_ff @(posedge clk_i) begin
    inst_id_q <= inst_id_q;
    set_map_q <= set_map_q;
  end

  for (genvar i = 0; i < NumInst; i++) begin : g_inst
    for (genvar j = 0; j < i; j++) begin : g_pair
      `LPW_ASSUME_AT(InstDistinct_M, inst_id_q[i] != inst_id_q[j], clk_i, 1'b1)
    end
  end

  // ORDERS IN FLIGHT
  // kind and account of the orders between the state request and cycle 1
  logic      [4:1] ord_q;
  msg_kind_e [4:1] kind_q;
  logic      [4:1] known_q;
  logic      c1_order_q;
  msg_kind_e c1_kind_q;
  logic      c1_known_q;
  logic      c2_order_q;
  logic      ord_acct;
  logic      ord_apply;
  logic      ord_replace;

  // DATA VALUES
  // Each free 32-bit half is built from a few free bits: the top bit, one run
  // through the middle and the low bits (the low half also frees bit 31). A run
  // of equal bits passes or stops a carry as a wider value would, so carries
  // into and out of each half, the sign, 2^63 - 1 and -2^63 can all be formed.
  // Full 64-bit values made the solver too slow past a depth of 12.
  function automatic logic [31:0] lo_half(input logic [LoShapeW-1:0] f);
    return {f[4], {28{f[3]}}, f[2:0]};
  endfunction

  function automatic logic [31:0] hi_half(input logic [HiShapeW-1:0] f);
    return {f[2], {30{f[1]}}, f[0]};
  endfunction

  function automatic logic [QtyW-1:0] qty(input logic [QtyShapeW-1:0] f);
    return {f[4], {28{f[3]}}, f[2:0]};
  endfunction

  logic        [ QtyW-1:0] ord_qty;
  logic        [ QtyW-1:0] ord_rec_qty;
  logic        [WordW-2:0] ord_notional;
  logic        [WordW-2:0] ord_rec_notional;
  logic        [WordW-1:0] ord_own_lim;
  logic        [WordW-1:0] ord_credit_lim;
  logic        [WordW-1:0] ord_firm_lim;
  rpt_amount_t             rpt_amount;

  // The store and the checker take the same shaped values. A notional is
  // below 2^63, so its top bit is left out.
  assign ord_qty          = qty(ord_qty_i);
  assign ord_rec_qty      = c1_kind_q == KIND_REPLACE ? qty(ord_rec_qty_i) : '0;
  assign ord_notional     = {hi_half(ord_notional_hi_i)[30:0], lo_half(ord_notional_lo_i)};
  assign ord_rec_notional = c1_kind_q == KIND_REPLACE ?
                            {hi_half(ord_rec_notional_hi_i)[30:0], lo_half(ord_rec_notional_lo_i)} : '0;
  assign ord_own_lim      = {hi_half(ord_own_lim_hi_i), lo_half(ord_own_lim_lo_i)};
  assign ord_credit_lim   = {hi_half(ord_credit_lim_hi_i), lo_half(ord_credit_lim_lo_i)};
  assign ord_firm_lim     = {hi_half(ord_firm_lim_hi_i), lo_half(ord_firm_lim_lo_i)};

  always_comb begin
    rpt_amount            = '0;
    rpt_amount.ends       = rpt_ends_i;
    rpt_amount.own_dec    = qty(rpt_own_dec_i);
    rpt_amount.other_dec  = qty(rpt_other_dec_i);
    rpt_amount.credit_dec = {hi_half(rpt_credit_dec_hi_i)[30:0], lo_half(rpt_credit_dec_lo_i)};
  end

  // ORDER OP
  // The fields follow the core's order checks: the tag is (account, instrument),
  // a new order's set is the hash of its tag and a replace or cancel carries the
  // set and way of its record.
  logic                         ord_rd_valid;
  logic                         is_new;
  logic                         is_replace;
  logic                         rd_pos;
  logic          [AccountW-1:0] rd_account;
  position_tag_t                rd_tag;
  logic          [ PosSetW-1:0] rd_set;

  assign ord_rd_valid = ord_valid_i && !init_q && !phase_q;
  assign is_new       = ord_kind_i == KIND_NEW;
  assign is_replace   = ord_kind_i == KIND_REPLACE;
  assign rd_pos       = ord_known_i && (is_new || is_replace);
  assign rd_account   = ord_known_i ? AccountW'(ord_account_i) : '0;
  assign rd_tag       = '{account: rd_account, instrument: inst_id_q[ord_inst_i]};
  assign rd_set       = PosSetW'(is_new ? set_map_q[ord_account_i][ord_inst_i] : ord_rec_set_i);

  // Tags are read in even cycles, four cycles ahead of the state request
  logic tag_rd_valid;

  assign tag_rd_valid = tag_valid_i && !init_q && !phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_q      <= '0;
      kind_q     <= {4{KIND_INVALID}};
      known_q    <= '0;
      c2_order_q <= 1'b0;
    end else begin
      ord_q      <= {ord_q[3:1], ord_rd_valid};
      kind_q     <= {kind_q[3:1], ord_kind_i};
      known_q    <= {known_q[3:1], ord_known_i};
      c2_order_q <= c1_order_q;
    end
  end

  assign c1_order_q = ord_q[4];
  assign c1_kind_q  = kind_q[4];
  assign c1_known_q = known_q[4];

  // A new order's account comes from the session configuration and cannot be
  // lost after G+4. A cancel or replace loses it when its record closed.
  assign ord_acct    = c1_known_q && (c1_kind_q == KIND_NEW || ord_live_i);
  assign ord_apply   = ord_acct && (c1_kind_q == KIND_NEW || c1_kind_q == KIND_REPLACE);
  assign ord_replace = c1_kind_q == KIND_REPLACE;

  // REPORT OP
  // The state request comes in an odd cycle and the effect four cycles later
  logic        rpt_rd_valid;
  logic  [4:1] rpt_q;
  logic        rpt_effect_valid;
  rpt_effect_t rpt_effect;

  assign rpt_rd_valid = rpt_valid_i && !init_q && phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_q <= '0;
    end else begin
      rpt_q <= {rpt_q[3:1], rpt_rd_valid};
    end
  end

  assign rpt_effect_valid = rpt_q[4];

  always_comb begin
    rpt_effect            = '0;
    rpt_effect.live       = rpt_live_i;
    rpt_effect.unexpected = rpt_unexpected_i;
    rpt_effect.side       = rpt_side_i;
  end

  // READBACK
  // The control block holds one command at a time and sends none during the sweep.
  logic     rb_busy;
  logic     tbl_req_valid;
  tbl_req_t tbl_req;
  tbl_id_e  tbl_table;

  always_comb begin
    case (tbl_select_i)
      2'd0: tbl_table = TBL_POSITION;
      2'd1: tbl_table = TBL_ACCOUNT_ST;
      2'd2: tbl_table = TBL_FIRM_ST;
      default: tbl_table = TBL_SESSION_ST;
    endcase
  end

  assign tbl_req_valid = tbl_valid_i && !init_q && !rb_busy;

  always_comb begin
    tbl_req          = '0;
    tbl_req.write    = tbl_write_i;
    tbl_req.table_id = tbl_table;
    tbl_req.index    = tbl_index_i;
  end

  // STORE
  logic                   rate_valid;
  logic     [  TimeW-1:0] rate_acct_base;
  logic                   ord_res_valid;
  logic                   ord_accept;
  logic                   ord_set_full;
  logic                   ord_overflow;
  logic                   ord_pos_limit;
  logic                   ord_credit_limit;
  logic                   ord_firm_limit;
  logic                   ord_rate_session;
  logic                   ord_rate_account;
  logic     [PosSetW-1:0] ord_pos_set;
  logic     [PosWayW-1:0] ord_pos_way;
  logic     [  WordW-2:0] ord_credit_used;
  logic                   tbl_rsp_valid;
  tbl_rsp_t               tbl_rsp;
  logic                   saturation;
  logic                   position_free;

  assign rate_valid = c2_order_q;

  lpw_exposure_store #(
    .NumAccounts(NumAccounts),
    .PosSets    (PosSets)
  ) u_store (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_i            (init_q),
    .init_addr_i       (init_addr_q),
    .phase_i           (phase_q),
    .tag_rd_valid_i    (tag_rd_valid),
    .tag_rd_set_i      (PosSetW'(tag_set_i)),
    .ord_rd_valid_i    (ord_rd_valid),
    .ord_rd_new_i      (is_new),
    .ord_rd_pos_i      (rd_pos),
    .ord_rd_set_i      (rd_set),
    .ord_rd_way_i      (ord_rec_way_i),
    .ord_rd_tag_i      (rd_tag),
    .ord_rd_acct_i     (ord_known_i),
    .ord_rd_account_i  (rd_account),
    .rpt_rd_valid_i    (rpt_rd_valid),
    .rpt_rd_account_i  (AccountW'(rpt_account_i)),
    .rpt_rd_set_i      (PosSetW'(rpt_set_i)),
    .rpt_rd_way_i      (rpt_way_i),
    .ord_acct_i        (ord_acct),
    .ord_apply_i       (ord_apply),
    .ord_replace_i     (ord_replace),
    .ord_side_i        (ord_side_i),
    .ord_qty_i         (ord_qty),
    .ord_rec_qty_i     (ord_rec_qty),
    .ord_notional_i    (ord_notional),
    .ord_rec_notional_i(ord_rec_notional),
    .ord_own_lim_i     (ord_own_lim),
    .ord_credit_lim_i  (ord_credit_lim),
    .ord_firm_lim_i    (ord_firm_lim),
    .ord_pass_i        (ord_pass_i),
    .ord_waive_i       (ord_waive_i),
    .rate_acct_tat_o   (rate_acct_base),
    .rate_valid_i      (rate_valid),
    .rate_sess_fail_i  (rate_sess_fail_i),
    .rate_acct_fail_i  (rate_acct_fail_i),
    .rate_acct_move_i  (rate_acct_move_i),
    .rate_acct_tat_i   (rate_acct_tat_i),
    .rate_sess_tat_i   ('0),
    .ord_res_valid_o   (ord_res_valid),
    .ord_accept_o      (ord_accept),
    .ord_set_full_o    (ord_set_full),
    .ord_overflow_o    (ord_overflow),
    .ord_pos_limit_o   (ord_pos_limit),
    .ord_credit_limit_o(ord_credit_limit),
    .ord_firm_limit_o  (ord_firm_limit),
    .ord_rate_session_o(ord_rate_session),
    .ord_rate_account_o(ord_rate_account),
    .ord_pos_set_o     (ord_pos_set),
    .ord_pos_way_o     (ord_pos_way),
    .ord_credit_used_o (ord_credit_used),
    .rpt_effect_valid_i(rpt_effect_valid),
    .rpt_effect_i      (rpt_effect),
    .rpt_amount_i      (rpt_amount),
    .tbl_req_valid_i   (tbl_req_valid),
    .tbl_req_i         (tbl_req),
    .tbl_rsp_valid_o   (tbl_rsp_valid),
    .tbl_rsp_o         (tbl_rsp),
    .saturation_o      (saturation),
    .position_free_o   (position_free)
  );

  // SHADOW
  // The RAM arrays, the firm register and the RAM write ports are taken by
  // hierarchical reference.
  localparam int unsigned TagW = $bits(position_tag_t);
  localparam int unsigned StateSetW = PosWays + PosWays * $bits(position_state_t);

  logic [     TagW-1:0] tag_mem           [PosWays][PosSets];
  logic [StateSetW-1:0] state_mem         [    PosSets];
  logic [        127:0] acct_mem          [NumAccounts];
  logic                 tag_read_ok;
  logic                 report_target_ok;
  logic                 replace_target_ok;
  logic                 new_count_ok;

  for (genvar s = 0; s < PosSets; s++) begin : g_set_mem
    assign tag_mem[0][s] = u_store.u_rams.g_tag_way[0].u_tag_ram.g_flops.mem_q[s];
    assign tag_mem[1][s] = u_store.u_rams.g_tag_way[1].u_tag_ram.g_flops.mem_q[s];
    assign tag_mem[2][s] = u_store.u_rams.g_tag_way[2].u_tag_ram.g_flops.mem_q[s];
    assign tag_mem[3][s] = u_store.u_rams.g_tag_way[3].u_tag_ram.g_flops.mem_q[s];
    assign state_mem[s]  = u_store.u_rams.u_state_ram.g_flops.mem_q[s];
  end

  for (genvar a = 0; a < NumAccounts; a++) begin : g_acct_mem
    assign acct_mem[a] = u_store.u_rams.u_acct_ram.g_flops.mem_q[a];
  end

  lpw_exposure_check #(
    .NumAccounts(NumAccounts),
    .PosSets    (PosSets)
  ) u_check (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_i              (init_q),
    .phase_i             (phase_q),
    .tag_rd_valid_i      (tag_rd_valid),
    .tag_rd_set_i        (PosSetW'(tag_set_i)),
    .ord_rd_valid_i      (ord_rd_valid),
    .ord_rd_new_i        (is_new),
    .ord_rd_pos_i        (rd_pos),
    .ord_rd_set_i        (rd_set),
    .ord_rd_way_i        (ord_rec_way_i),
    .ord_rd_tag_i        (rd_tag),
    .ord_rd_acct_i       (ord_known_i),
    .ord_rd_account_i    (rd_account),
    .rpt_rd_valid_i      (rpt_rd_valid),
    .rpt_rd_account_i    (AccountW'(rpt_account_i)),
    .rpt_rd_set_i        (PosSetW'(rpt_set_i)),
    .rpt_rd_way_i        (rpt_way_i),
    .ord_acct_i          (ord_acct),
    .ord_apply_i         (ord_apply),
    .ord_replace_i       (ord_replace),
    .ord_side_i          (ord_side_i),
    .ord_qty_i           (ord_qty),
    .ord_rec_qty_i       (ord_rec_qty),
    .ord_notional_i      (ord_notional),
    .ord_rec_notional_i  (ord_rec_notional),
    .ord_own_lim_i       (ord_own_lim),
    .ord_credit_lim_i    (ord_credit_lim),
    .ord_firm_lim_i      (ord_firm_lim),
    .rpt_effect_valid_i  (rpt_effect_valid),
    .rpt_effect_i        (rpt_effect),
    .rpt_amount_i        (rpt_amount),
    .ord_pass_i          (ord_pass_i),
    .ord_waive_i         (ord_waive_i),
    .rate_sess_fail_i    (rate_sess_fail_i),
    .rate_acct_fail_i    (rate_acct_fail_i),
    .rate_acct_move_i    (rate_acct_move_i),
    .rate_acct_tat_i     (rate_acct_tat_i),
    .tbl_req_valid_i     (tbl_req_valid),
    .tbl_req_i           (tbl_req),
    .rate_acct_tat_o_i   (rate_acct_base),
    .ord_res_valid_o_i   (ord_res_valid),
    .ord_accept_o_i      (ord_accept),
    .ord_set_full_o_i    (ord_set_full),
    .ord_overflow_o_i    (ord_overflow),
    .ord_pos_limit_o_i   (ord_pos_limit),
    .ord_credit_limit_o_i(ord_credit_limit),
    .ord_firm_limit_o_i  (ord_firm_limit),
    .ord_rate_session_o_i(ord_rate_session),
    .ord_rate_account_o_i(ord_rate_account),
    .ord_pos_set_o_i     (ord_pos_set),
    .ord_pos_way_o_i     (ord_pos_way),
    .ord_credit_used_o_i (ord_credit_used),
    .tbl_rsp_valid_o_i   (tbl_rsp_valid),
    .tbl_rsp_o_i         (tbl_rsp),
    .saturation_o_i      (saturation),
    .position_free_o_i   (position_free),
    .tag_mem_i           (tag_mem),
    .state_mem_i         (state_mem),
    .acct_mem_i          (acct_mem),
    .firm_reg_i          (u_store.u_rams.firm_q_o),
    .tag_we_i            (u_store.u_rams.tag_we_i),
    .tag_waddr_i         (u_store.u_rams.tag_waddr_i),
    .tag_wway_i          (u_store.u_rams.tag_wway_i),
    .tag_wdata_i         (u_store.u_rams.tag_wdata_i),
    .state_we_i          (u_store.u_rams.state_we_i),
    .state_waddr_i       (u_store.u_rams.state_waddr_i),
    .state_wdata_i       (u_store.u_rams.state_wdata_i),
    .acct_we_i           (u_store.u_rams.acct_we_i),
    .acct_waddr_i        (u_store.u_rams.acct_waddr_i),
    .acct_wdata_i        (u_store.u_rams.acct_wdata_i),
    .firm_we_i           (u_store.u_rams.firm_we_i),
    .firm_wdata_i        (u_store.u_rams.firm_wdata_i),
    .tag_read_ok_o       (tag_read_ok),
    .report_target_ok_o  (report_target_ok),
    .replace_target_ok_o (replace_target_ok),
    .new_count_ok_o      (new_count_ok),
    .rb_busy_o           (rb_busy)
  );

  // ENVIRONMENT
  // A new order's tags are read four cycles ahead at its set. A report that
  // is live in its cycle 1 acts on a live order, whose position stays
  // allocated with its account and counts it. A replace passes only while its
  // order is live on the position of its record, with the same instrument. No
  // position holds more live orders than there are records.
  `LPW_ASSUME_AT(TagRead_M, tag_read_ok, clk_i, rst_ni)
  `LPW_ASSUME_AT(ReportTarget_M, report_target_ok, clk_i, rst_ni)
  `LPW_ASSUME_AT(ReplaceTarget_M, replace_target_ok, clk_i, rst_ni)
  `LPW_ASSUME_AT(LiveCount_M, new_count_ok, clk_i, rst_ni)

  // FORWARDING COVERS
  // A new order keeps which tag writes of its own key reached it, counted from
  // its tag read in G, until its results in serializer cycle 2. Orders write
  // their tags in even offsets only: G and G+2 come through the write history
  // at the state request, G+4 with the request, G+6 in the read pipeline and
  // G+8 in cycle 1.
  localparam int unsigned FwdStages = 5;  // state request to cycle 2

  logic                        tag_we;
  logic          [SetAW-1:0]   tag_waddr;
  position_tag_t               tag_wdata;
  logic          [3:0]         hist_we_q;  // [0] one cycle ago
  logic          [SetAW-1:0]   hist_set_q[4];
  position_tag_t               hist_tag_q[4];
  logic          [FwdStages:0] fwd_valid;
  logic          [SetAW-1:0]   fwd_set  [FwdStages+1];
  position_tag_t               fwd_key  [FwdStages+1];
  logic          [8:0]         fwd_seen [FwdStages+1];  // bit d: a write of the key in G+d
  logic          [FwdStages:1] fwd_valid_q;
  logic          [SetAW-1:0]   fwd_set_q [1:FwdStages];
  position_tag_t               fwd_key_q [1:FwdStages];
  logic          [8:0]         fwd_seen_q[1:FwdStages];

  assign tag_we    = u_store.u_rams.tag_we_i;
  assign tag_waddr = u_store.u_rams.tag_waddr_i;
  assign tag_wdata = position_tag_t'(u_store.u_rams.tag_wdata_i);

  always_comb begin
    fwd_valid[0] = ord_rd_valid && is_new && rd_pos;
    fwd_set[0]   = SetAW'(rd_set);
    fwd_key[0]   = rd_tag;
    fwd_seen[0]  = '0;
    for (int k = 0; k < 4; k++) begin
      fwd_seen[0][3-k] = hist_we_q[k] && (hist_set_q[k] == fwd_set[0]) && (hist_tag_q[k] == rd_tag);
    end
    fwd_seen[0][4] = tag_we && (tag_waddr == fwd_set[0]) && (tag_wdata == rd_tag);
    for (int k = 1; k <= FwdStages; k++) begin
      fwd_valid[k] = fwd_valid_q[k];
      fwd_set[k]   = fwd_set_q[k];
      fwd_key[k]   = fwd_key_q[k];
      fwd_seen[k]  = fwd_seen_q[k];
      if (k < FwdStages) begin
        fwd_seen[k][4+k] = tag_we && (tag_waddr == fwd_set_q[k]) && (tag_wdata == fwd_key_q[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_we_q   <= '0;
      fwd_valid_q <= '0;
    end else begin
      hist_we_q   <= {hist_we_q[2:0], tag_we};
      fwd_valid_q <= fwd_valid[FwdStages-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    hist_set_q[0] <= tag_waddr;
    hist_tag_q[0] <= tag_wdata;
    for (int k = 1; k < 4; k++) begin
      hist_set_q[k] <= hist_set_q[k-1];
      hist_tag_q[k] <= hist_tag_q[k-1];
    end
    for (int k = 1; k <= FwdStages; k++) begin
      fwd_set_q[k]  <= fwd_set[k-1];
      fwd_key_q[k]  <= fwd_key[k-1];
      fwd_seen_q[k] <= fwd_seen[k-1];
    end
  end

  logic fwd_result;

  assign fwd_result = fwd_valid[FwdStages] && ord_res_valid;

  `LPW_COVER_AT(TagWriteAtRead_C, fwd_result && fwd_seen[FwdStages][0], clk_i, rst_ni)
  `LPW_COVER_AT(TagWriteHeld_C, fwd_result && fwd_seen[FwdStages][2], clk_i, rst_ni)
  `LPW_COVER_AT(TagWriteAtRequest_C, fwd_result && fwd_seen[FwdStages][4], clk_i, rst_ni)
  `LPW_COVER_AT(TagWriteInPipeline_C, fwd_result && fwd_seen[FwdStages][6], clk_i, rst_ni)
  `LPW_COVER_AT(TagWriteInCycle1_C, fwd_result && fwd_seen[FwdStages][8], clk_i, rst_ni)

endmodule
