// Two-cycle serializer for position, account and firm exposure.
`include "lpw_assert.svh"

module lpw_exposure_store #(
  parameter  int unsigned NumAccounts = lpw_pkg::NumAccounts,
  parameter  int unsigned PosSets     = lpw_pkg::PosSets,
  localparam int unsigned SetAW       = (PosSets > 1) ? $clog2(PosSets) : 1,
  localparam int unsigned AcctAW      = (NumAccounts > 1) ? $clog2(NumAccounts) : 1
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  logic                                           init_i,
  input  logic                   [                 11:0] init_addr_i,
  input  logic                                           phase_i,
  // order, state read (G+6)
  input  logic                                           ord_rd_valid_i,
  input  logic                                           ord_rd_new_i,
  input  logic                                           ord_rd_pos_i,
  input  logic                   [ lpw_pkg::PosSetW-1:0] ord_rd_set_i,
  input  logic                   [ lpw_pkg::PosWayW-1:0] ord_rd_way_i,
  input  lpw_pkg::position_tag_t                         ord_rd_tag_i,
  input  logic                                           ord_rd_acct_i,
  input  logic                   [lpw_pkg::AccountW-1:0] ord_rd_account_i,
  // order, serializer cycle 1 (G+7)
  input  logic                                           ord_acct_i,
  input  logic                                           ord_apply_i,
  input  logic                                           ord_side_i,
  input  logic                   [    lpw_pkg::QtyW-1:0] ord_dq_i,
  input  logic                   [                 31:0] ord_dn_lo_i,
  input  logic                   [                 31:0] ord_own_lim_lo_i,
  input  logic                   [                 31:0] ord_credit_lim_lo_i,
  input  logic                   [                 31:0] ord_firm_lim_lo_i,
  // order, serializer cycle 2 (G+8)
  input  logic                   [                 31:0] ord_dn_hi_i,
  input  logic                                           ord_use_d0_i,
  input  logic                   [                 31:0] ord_own_lim_hi_i,
  input  logic                   [                 31:0] ord_credit_lim_hi_i,
  input  logic                   [                 31:0] ord_firm_lim_hi_i,
  input  logic                                           ord_pass_i,
  input  logic                                           ord_waive_i,
  // rate limiter, account bucket in cycle 1 and results in cycle 2
  output logic                   [   lpw_pkg::TimeW-1:0] rate_acct_tat_o,
  input  logic                                           rate_valid_i,
  input  logic                                           rate_sess_fail_i,
  input  logic                                           rate_acct_fail_i,
  input  logic                                           rate_acct_move_i,
  input  logic                   [   lpw_pkg::TimeW-1:0] rate_acct_tat_i,
  input  logic [lpw_pkg::NumSessions-1:0][lpw_pkg::TimeW-1:0] rate_sess_tat_i,
  output logic                                           ord_accept_next_o,
  // order result (G+9)
  output logic                                           ord_res_valid_o,
  output logic                                           ord_accept_o,
  output logic                                           ord_set_full_o,
  output logic                                           ord_overflow_o,
  output logic                                           ord_pos_limit_o,
  output logic                                           ord_credit_limit_o,
  output logic                                           ord_firm_limit_o,
  output logic                                           ord_rate_session_o,
  output logic                                           ord_rate_account_o,
  output logic                   [ lpw_pkg::PosSetW-1:0] ord_pos_set_o,
  output logic                   [ lpw_pkg::PosWayW-1:0] ord_pos_way_o,
  output logic                   [   lpw_pkg::WordW-2:0] ord_credit_used_o,
  // report record (R+6) and its exposure change (R+7)
  input  logic                                           rpt_effect_valid_i,
  input  lpw_pkg::rpt_effect_t                           rpt_effect_i,
  input  lpw_pkg::rpt_amount_t                           rpt_amount_i,
  // table access
  input  logic                                           tbl_req_valid_i,
  input  lpw_pkg::tbl_req_t                              tbl_req_i,
  output logic                                           tbl_rsp_valid_o,
  output lpw_pkg::tbl_rsp_t                              tbl_rsp_o,
  // events
  output logic                                           saturation_o,
  output logic                                           position_free_o
);

  import lpw_pkg::*;

  // TYPES
  localparam int unsigned NumWords = 4;  // long, short, credit, firm
  localparam int unsigned WLong = 0;
  localparam int unsigned WShort = 1;
  localparam int unsigned WCredit = 2;
  localparam int unsigned WFirm = 3;

  typedef enum logic [1:0] {
    CLS_ORDER  = 2'd0,
    CLS_REPORT = 2'd1,
    CLS_READ   = 2'd2
  } cls_e;

  typedef struct packed {
    logic [PosWays-1:0] valid;
    position_tag_t [PosWays-1:0] tag;
  } tag_set_t;

  typedef position_state_t [PosWays-1:0] state_set_t;

  typedef struct packed {
    tag_set_t   tags;
    state_set_t state;
  } pos_set_t;

  // rate bucket arrival time is kept here for the rate limiter
  typedef struct packed {
    logic [63:0] rate_tat;
    logic signed [WordW-1:0] credit;
  } acct_state_t;

  // Identity of an op in the loop
  typedef struct packed {
    logic valid;
    cls_e cls;
    logic new_pos;  // position found by tag, allocated on accept
    logic pos;
    logic [SetAW-1:0] set;
    logic [PosWayW-1:0] way;
    position_tag_t tag;
    logic acct;
    logic [AcctAW-1:0] account;
    logic side;
    logic ends;
    logic [QtyW-1:0] own_dec;
    logic [QtyW-1:0] other_dec;
    logic [WordW-2:0] credit_dec;
    tbl_id_e rb_table;
    logic [SessionW-1:0] rb_session;
  } op_id_t;

  // Serializer cycle 2 entry
  typedef struct packed {
    op_id_t id;
    logic way_ok;
    logic [PosWayW-1:0] way;
    pos_set_t base_set;
    acct_state_t base_acct;
    logic signed [WordW-1:0] base_firm;
    logic [1:0][NumWords-1:0][31:0] base_lo;  // [candidate][word]
    logic [1:0][NumWords-1:0][32:0] sum1;
    logic [1:0][NumWords-1:0][33:0] chk1;
    logic [1:0][NumWords-1:0][32:0] chk0;
    logic [NumWords-1:0][31:0] d1_hi;
    logic [NumWords-1:0] chk_en;
  } s2_t;

  // Resolved result after serializer cycle 2
  typedef struct packed {
    op_id_t id;
    logic accept;
    logic writes;
    logic [NumWords-1:0] sel;  // the op took its computed value, not the alternative
    pos_set_t pset;
    acct_state_t acct;
    logic signed [WordW-1:0] firm;
    logic set_full;
    logic overflow;
    logic pos_limit;
    logic credit_limit;
    logic firm_limit;
    logic rate_session;
    logic rate_account;
    logic [PosWayW-1:0] way;
  } res_t;

  // STATE RAMS
  logic                              pos_re;
  logic        [          SetAW-1:0] pos_raddr;
  tag_set_t                          tag_rdata;
  state_set_t                        state_rdata;
  logic                              acct_re;
  logic        [         AcctAW-1:0] acct_raddr;
  acct_state_t                       acct_rdata;
  logic signed [          WordW-1:0] firm_rdata;
  logic                              rb_pending;
  tbl_req_t                          rb_req;
  logic                              rb_issue;
  res_t                              w2_q;
  logic        [TblDataWords*32-1:0] rb_rdata;
  logic                              rb_done;

  // Every write comes from the second result register, so order writes land
  // in even cycles and report writes in odd cycles.
  lpw_exposure_rams #(
    .NumAccounts(NumAccounts),
    .PosSets    (PosSets),
    .TagW       ($bits(tag_set_t)),
    .StateW     ($bits(state_set_t)),
    .AcctW      ($bits(acct_state_t))
  ) u_rams (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_i         (init_i),
    .init_addr_i    (init_addr_i),
    .pos_re_i       (pos_re),
    .pos_raddr_i    (pos_raddr),
    .tag_rdata_o    (tag_rdata),
    .state_rdata_o  (state_rdata),
    .acct_re_i      (acct_re),
    .acct_raddr_i   (acct_raddr),
    .acct_rdata_o   (acct_rdata),
    .firm_rdata_o   (firm_rdata),
    .pos_we_i       (w2_q.id.valid && w2_q.writes && w2_q.id.pos && !init_i),
    .pos_waddr_i    (w2_q.id.set),
    .tag_wdata_i    (w2_q.pset.tags),
    .state_wdata_i  (w2_q.pset.state),
    .acct_we_i      (w2_q.id.valid && w2_q.writes && w2_q.id.acct && !init_i),
    .acct_waddr_i   (w2_q.id.account),
    .acct_wdata_i   (w2_q.acct),
    .firm_we_i      (w2_q.id.valid && w2_q.writes && !init_i),
    .firm_wdata_i   (w2_q.firm),
    .tbl_req_valid_i(tbl_req_valid_i),
    .tbl_req_i      (tbl_req_i),
    .tbl_rsp_valid_o(tbl_rsp_valid_o),
    .tbl_rsp_o      (tbl_rsp_o),
    .rb_pending_o   (rb_pending),
    .rb_req_o       (rb_req),
    .rb_issue_i     (rb_issue),
    .rb_done_i      (rb_done),
    .rb_rdata_i     (rb_rdata)
  );

  // READ CYCLE
  // Orders read in even cycles and reports in odd cycles. A readback takes a
  // cycle that neither uses.
  op_id_t rd_id;
  logic   rpt_live;

  assign rpt_live = rpt_effect_valid_i && rpt_effect_i.live && !rpt_effect_i.unexpected;
  assign rb_issue = rb_pending && !ord_rd_valid_i && !rpt_live;

  always_comb begin
    rd_id = '0;
    rd_id.rb_table = TBL_NONE;
    if (ord_rd_valid_i) begin
      rd_id.valid   = 1'b1;
      rd_id.cls     = CLS_ORDER;
      rd_id.new_pos = ord_rd_new_i && ord_rd_pos_i;
      rd_id.pos     = ord_rd_pos_i;
      rd_id.set     = ord_rd_set_i[SetAW-1:0];
      rd_id.way     = ord_rd_way_i;
      rd_id.tag     = ord_rd_tag_i;
      rd_id.acct    = ord_rd_acct_i;
      rd_id.account = ord_rd_account_i[AcctAW-1:0];
    end else if (rpt_live) begin
      rd_id.valid      = 1'b1;
      rd_id.cls        = CLS_REPORT;
      rd_id.pos        = 1'b1;
      rd_id.set        = rpt_effect_i.pos_set[SetAW-1:0];
      rd_id.way        = rpt_effect_i.pos_way;
      rd_id.acct       = 1'b1;
      rd_id.account    = rpt_effect_i.account[AcctAW-1:0];
      rd_id.side       = rpt_effect_i.side;
    end else if (rb_issue) begin
      rd_id.valid    = 1'b1;
      rd_id.cls      = CLS_READ;
      rd_id.rb_table = rb_req.table_id;
      rd_id.pos      = rb_req.table_id == TBL_POSITION;
      rd_id.set      = SetAW'(rb_req.index >> PosWayW);
      rd_id.way      = rb_req.index[PosWayW-1:0];
      rd_id.acct     = rb_req.table_id == TBL_ACCOUNT_ST;
      rd_id.account  = AcctAW'(rb_req.index);
      rd_id.rb_session = SessionW'(rb_req.index);
    end
  end

  assign pos_re     = rd_id.valid && rd_id.pos;
  assign pos_raddr  = rd_id.set;
  assign acct_re    = rd_id.valid && rd_id.acct;
  assign acct_raddr = rd_id.account;

  // PIPELINE REGISTERS
  logic                                           ord_side_i_q;  // own word of the order in cycle 2
  logic                                           pos_free_q;
  op_id_t                                         s1_q;
  s2_t                                            s2_q;
  res_t                                           w1_q;
  res_t                                           w3_q;

  // SERIALIZER CYCLE 1
  op_id_t                                         s1;
  pos_set_t                                       base_set;
  acct_state_t                                    base_acct;
  logic signed [   WordW-1:0]                     base_firm;
  logic        [ PosWays-1:0]                     tag_match;
  logic                                           hit_s1;
  logic        [ PosWayW-1:0]                     way_s1;
  logic                                           way_ok_s1;
  logic        [         1:0][NumWords-1:0][31:0] cand_lo;
  logic        [NumWords-1:0][        31:0]       d1_lo;
  logic        [NumWords-1:0][        31:0]       d1_hi;
  logic        [NumWords-1:0][        31:0]       nlim_lo;
  logic        [NumWords-1:0]                     chk_en;
  logic                                           cin;
  logic        [NumWords-1:0]                     x_sel;
  logic                                           x_same_set;
  logic                                           x_same_way;
  logic                                           x_same_acct;
  s2_t                                            s2_d;

  // The amounts of a report arrive in its cycle 1, as the deltas of an order do
  always_comb begin
    s1 = s1_q;
    if (s1_q.cls == CLS_ORDER && !ord_acct_i) begin
      s1.pos  = 1'b0;
      s1.acct = 1'b0;
    end
    if (s1_q.cls == CLS_REPORT) begin
      s1.ends       = rpt_amount_i.ends;
      s1.own_dec    = rpt_amount_i.own_dec;
      s1.other_dec  = rpt_amount_i.other_dec;
      s1.credit_dec = rpt_amount_i.credit_dec;
    end
  end

  // newest resolved copy of each keyed word
  always_comb begin
    base_set = pos_set_t'{tags: tag_rdata, state: state_rdata};
    if (w3_q.id.valid && w3_q.id.pos && w3_q.id.set == s1.set) base_set = w3_q.pset;
    if (w2_q.id.valid && w2_q.id.pos && w2_q.id.set == s1.set) base_set = w2_q.pset;
    if (w1_q.id.valid && w1_q.id.pos && w1_q.id.set == s1.set) base_set = w1_q.pset;

    base_acct = acct_rdata;
    if (w3_q.id.valid && w3_q.id.acct && w3_q.id.account == s1.account) base_acct = w3_q.acct;
    if (w2_q.id.valid && w2_q.id.acct && w2_q.id.account == s1.account) base_acct = w2_q.acct;
    if (w1_q.id.valid && w1_q.id.acct && w1_q.id.account == s1.account) base_acct = w1_q.acct;

    rate_acct_tat_o = base_acct.rate_tat;

    base_firm = firm_rdata;
    if (w3_q.id.valid) base_firm = w3_q.firm;
    if (w2_q.id.valid) base_firm = w2_q.firm;
    if (w1_q.id.valid) base_firm = w1_q.firm;
  end

  // position way as known in cycle 1
  always_comb begin
    for (int w = 0; w < PosWays; w++) begin
      tag_match[w] = base_set.tags.valid[w] && base_set.tags.tag[w] == s1.tag;
    end
    hit_s1 = |tag_match;
    way_s1 = s1.way;
    if (s1.new_pos) begin
      way_s1 = '0;
      for (int w = PosWays - 1; w >= 0; w--) begin
        if (tag_match[w]) way_s1 = PosWayW'(w);
      end
    end
    way_ok_s1 = s1.pos && (!s1.new_pos || hit_s1);
  end

  // The op in cycle 2 has not resolved yet. Its candidates are taken both
  // ways and this op resolves them in its own cycle 2. A position readback is
  // never a source here, because its low halves miss a way that the order
  // ahead of it allocated, and it writes nothing, so the op behind takes the
  // set from the older ops instead.
  always_comb begin
    x_sel = '1;
    if (w1_q.id.valid) x_sel = w1_q.sel;
    x_same_set  = s2_q.id.valid && s2_q.id.cls != CLS_READ && s2_q.id.pos && s2_q.way_ok && s1.pos &&
                  s2_q.id.set == s1.set;
    x_same_way  = x_same_set && way_ok_s1 && s2_q.way == way_s1;
    x_same_acct = s2_q.id.valid && s2_q.id.acct && s1.acct && s2_q.id.account == s1.account;

    for (int k = 0; k < NumWords; k++) begin
      logic [31:0] x_new;
      logic [31:0] x_alt;
      logic        from_x;
      logic [31:0] own_base;
      x_new = s2_q.sum1[x_sel[k]?0 : 1][k][31:0];
      x_alt = (s2_q.id.cls == CLS_REPORT) ? 32'd0 : s2_q.base_lo[x_sel[k]?0 : 1][k];
      case (k)
        WLong: begin
          from_x   = x_same_way;
          own_base = way_ok_s1 ? base_set.state[way_s1].long_q[31:0] : 32'd0;
        end
        WShort: begin
          from_x   = x_same_way;
          own_base = way_ok_s1 ? base_set.state[way_s1].short_q[31:0] : 32'd0;
        end
        WCredit: begin
          from_x   = x_same_acct;
          own_base = base_acct.credit[31:0];
        end
        default: begin
          from_x   = s2_q.id.valid;
          own_base = base_firm[31:0];
        end
      endcase
      cand_lo[0][k] = from_x ? x_new : own_base;
      cand_lo[1][k] = from_x ? x_alt : own_base;
    end
  end

  // deltas and limits, low halves
  always_comb begin
    d1_lo   = '0;
    d1_hi   = '0;
    nlim_lo = '0;
    chk_en  = '0;
    cin     = 1'b0;
    case (s1.cls)
      CLS_ORDER: begin
        if (ord_apply_i) begin
          d1_lo[ord_side_i?WShort : WLong] = ord_dq_i;
          d1_lo[WCredit] = ord_dn_lo_i;
          d1_lo[WFirm] = ord_dn_lo_i;
          nlim_lo[ord_side_i?WShort : WLong] = ~ord_own_lim_lo_i;
          nlim_lo[WCredit] = ~ord_credit_lim_lo_i;
          nlim_lo[WFirm] = ~ord_firm_lim_lo_i;
          chk_en[ord_side_i?WShort : WLong] = s1.pos;
          chk_en[WCredit] = s1.acct;
          chk_en[WFirm] = 1'b1;
        end
      end
      CLS_REPORT: begin
        // a report subtracts, as the inverse plus one
        logic [WordW-1:0] long_dec;
        logic [WordW-1:0] short_dec;
        logic [WordW-1:0] credit_dec;
        long_dec = WordW'(s1.side ? s1.other_dec : s1.own_dec);
        short_dec = WordW'(s1.side ? s1.own_dec : s1.other_dec);
        credit_dec = WordW'(s1.credit_dec);
        cin = 1'b1;
        {d1_hi[WLong], d1_lo[WLong]} = ~long_dec;
        {d1_hi[WShort], d1_lo[WShort]} = ~short_dec;
        {d1_hi[WCredit], d1_lo[WCredit]} = ~credit_dec;
        {d1_hi[WFirm], d1_lo[WFirm]} = ~credit_dec;
      end
      default: ;
    endcase
  end

  always_comb begin
    s2_d           = '0;
    s2_d.id        = s1;
    s2_d.way_ok    = way_ok_s1;
    s2_d.way       = way_s1;
    s2_d.base_set  = base_set;
    s2_d.base_acct = base_acct;
    s2_d.base_firm = base_firm;
    s2_d.d1_hi     = d1_hi;
    s2_d.chk_en    = chk_en;
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < NumWords; k++) begin
        s2_d.base_lo[c][k] = cand_lo[c][k];
        s2_d.sum1[c][k] = {1'b0, cand_lo[c][k]} + {1'b0, d1_lo[k]} + 33'(cin);
        s2_d.chk1[c][k] = {2'b0, cand_lo[c][k]} + {2'b0, d1_lo[k]} + {2'b0, nlim_lo[k]};
        s2_d.chk0[c][k] = {1'b0, cand_lo[c][k]} + {1'b0, nlim_lo[k]};
      end
    end
    if (!s1_q.valid) s2_d.id = '0;
  end

  // SERIALIZER CYCLE 2
  pos_set_t                              set2;
  acct_state_t                           acct2;
  logic signed [   WordW-1:0]            firm2;
  logic        [NumWords-1:0]            y_sel;
  logic        [NumWords-1:0][     31:0] base_hi;
  logic        [NumWords-1:0][     31:0] lim_hi;
  logic        [NumWords-1:0][WordW-1:0] base64;
  logic        [NumWords-1:0][  WordW:0] sum65;
  logic        [NumWords-1:0][     33:0] chk1_hi;
  logic        [NumWords-1:0][     33:0] chk0_hi;
  logic        [NumWords-1:0]            fail1;
  logic        [NumWords-1:0]            fail0;
  logic        [NumWords-1:0]            use_d0;
  logic        [NumWords-1:0]            ovf;
  logic        [NumWords-1:0]            lim_fail;
  logic        [NumWords-1:0]            sat;
  logic        [NumWords-1:0][WordW-1:0] new64;
  logic                                  hit_s2;
  logic                                  set_full;
  logic        [ PosWayW-1:0]            alloc_way;
  logic        [ PosWayW-1:0]            way_s2;
  logic                                  accept;
  logic        [        15:0]            live_new;
  logic                                  pos_free;
  res_t                                  w1_d;

  always_comb begin
    y_sel = '1;
    if (w1_q.id.valid) y_sel = w1_q.sel;

    set2 = s2_q.base_set;
    if (w1_q.id.valid && w1_q.id.pos && s2_q.id.pos && w1_q.id.set == s2_q.id.set) begin
      set2 = w1_q.pset;
    end
    acct2 = s2_q.base_acct;
    if (w1_q.id.valid && w1_q.id.acct && s2_q.id.acct && w1_q.id.account == s2_q.id.account) begin
      acct2 = w1_q.acct;
    end
    firm2 = w1_q.id.valid ? w1_q.firm : s2_q.base_firm;

    base_hi[WLong] = s2_q.way_ok ? set2.state[s2_q.way].long_q[63:32] : 32'd0;
    base_hi[WShort] = s2_q.way_ok ? set2.state[s2_q.way].short_q[63:32] : 32'd0;
    base_hi[WCredit] = acct2.credit[63:32];
    base_hi[WFirm] = firm2[63:32];

    lim_hi = '0;
    lim_hi[ord_side_i_q?WShort : WLong] = ~ord_own_lim_hi_i;
    lim_hi[WCredit] = ~ord_credit_lim_hi_i;
    lim_hi[WFirm] = ~ord_firm_lim_hi_i;

    use_d0 = '0;
    if (s2_q.id.cls == CLS_ORDER && ord_use_d0_i) begin
      use_d0[WCredit] = 1'b1;
      use_d0[WFirm]   = 1'b1;
    end

    for (int k = 0; k < NumWords; k++) begin
      int unsigned c;
      logic [31:0] dhi;
      c   = y_sel[k] ? 0 : 1;
      dhi = s2_q.d1_hi[k];
      if (s2_q.id.cls == CLS_ORDER) begin
        dhi = (k == WCredit || k == WFirm) && s2_q.chk_en[k] ? ord_dn_hi_i : 32'd0;
      end
      base64[k] = {base_hi[k], s2_q.base_lo[c][k]};
      sum65[k][31:0] = s2_q.sum1[c][k][31:0];
      sum65[k][WordW:32] = {base_hi[k][31], base_hi[k]} + {dhi[31], dhi} + 33'(s2_q.sum1[c][k][32]);
      chk1_hi[k] = {{2{base_hi[k][31]}}, base_hi[k]} + {{2{dhi[31]}}, dhi} +
                {{2{lim_hi[k][31]}}, lim_hi[k]} + 34'(s2_q.chk1[c][k][33:32]);
      chk0_hi[k] = {{2{base_hi[k][31]}}, base_hi[k]} + {{2{lim_hi[k][31]}}, lim_hi[k]} +
                34'(s2_q.chk0[c][k][32]);
      fail1[k] = !chk1_hi[k][33];
      fail0[k] = !chk0_hi[k][33];
      ovf[k] = s2_q.chk_en[k] && !use_d0[k] && sum65[k][WordW:WordW-1] == 2'b01;
      lim_fail[k] = s2_q.chk_en[k] && (use_d0[k] ? fail0[k] : fail1[k]);
      sat[k] = s2_q.id.cls == CLS_REPORT && sum65[k][WordW:WordW-1] == 2'b10;
    end
  end

  // position way, allocation and set full
  always_comb begin
    hit_s2 = s2_q.way_ok && set2.tags.valid[s2_q.way];
    alloc_way = '0;
    for (int w = PosWays - 1; w >= 0; w--) begin
      if (!set2.tags.valid[w]) alloc_way = PosWayW'(w);
    end
    set_full = s2_q.id.new_pos && !hit_s2 && (&set2.tags.valid);
    way_s2   = (s2_q.id.new_pos && !hit_s2) ? alloc_way : s2_q.way;
    if (!s2_q.id.new_pos) hit_s2 = 1'b1;
  end

  assign ord_accept_next_o = accept;

  // RATE_SESSION is never waived
  assign accept = s2_q.id.cls == CLS_ORDER && ord_pass_i && !set_full && !(|ovf) && !rate_sess_fail_i &&
                  (ord_waive_i || (!(|lim_fail) && !rate_acct_fail_i));

  always_comb begin
    for (int k = 0; k < NumWords; k++) begin
      new64[k] = base64[k];
      case (s2_q.id.cls)
        CLS_ORDER: if (accept && !use_d0[k]) new64[k] = sum65[k][WordW-1:0];
        CLS_REPORT: new64[k] = sat[k] ? WordMin : sum65[k][WordW-1:0];
        default: ;
      endcase
    end
  end

  always_comb begin
    live_new = set2.state[way_s2].live;
    if (s2_q.id.cls == CLS_ORDER && s2_q.id.new_pos) begin
      live_new = (hit_s2 ? set2.state[way_s2].live : 16'd0) + 16'd1;
    end else if (s2_q.id.cls == CLS_REPORT && s2_q.id.ends && live_new != 16'd0) begin
      live_new = live_new - 16'd1;
    end
    pos_free = s2_q.id.cls == CLS_REPORT && live_new == 16'd0 && new64[WLong] == '0 &&
               new64[WShort] == '0;
  end

  always_comb begin
    w1_d        = '0;
    w1_d.id     = s2_q.id;
    w1_d.accept = accept;
    w1_d.pset   = set2;
    w1_d.acct   = acct2;
    w1_d.firm   = firm2;
    w1_d.way    = way_s2;
    for (int k = 0; k < NumWords; k++) begin
      case (s2_q.id.cls)
        CLS_ORDER: w1_d.sel[k] = accept && !use_d0[k];
        CLS_REPORT: w1_d.sel[k] = !sat[k];
        default: w1_d.sel[k] = 1'b1;
      endcase
    end
    w1_d.set_full     = set_full;
    w1_d.overflow     = |ovf;
    w1_d.pos_limit    = lim_fail[WLong] || lim_fail[WShort];
    w1_d.credit_limit = lim_fail[WCredit];
    w1_d.firm_limit   = lim_fail[WFirm];
    w1_d.rate_session = s2_q.id.cls == CLS_ORDER && rate_sess_fail_i;
    w1_d.rate_account = s2_q.id.cls == CLS_ORDER && rate_acct_fail_i;
    w1_d.writes       = (s2_q.id.cls == CLS_REPORT) || (s2_q.id.cls == CLS_ORDER && accept);

    if (w1_d.writes) begin
      if (s2_q.id.pos && (s2_q.id.cls == CLS_REPORT || s2_q.way_ok || s2_q.id.new_pos)) begin
        w1_d.pset.state[way_s2].long_q = new64[WLong];
        w1_d.pset.state[way_s2].short_q = new64[WShort];
        w1_d.pset.state[way_s2].live = live_new;
        if (s2_q.id.cls == CLS_ORDER) begin
          // an accepted order always marks its way valid
          w1_d.pset.tags.valid[way_s2] = 1'b1;
          w1_d.pset.tags.tag[way_s2]   = s2_q.id.tag;
        end else if (pos_free) begin
          w1_d.pset.tags.valid[way_s2] = 1'b0;
        end
      end
      if (s2_q.id.acct) w1_d.acct.credit = new64[WCredit];
      if (s2_q.id.acct && s2_q.id.cls == CLS_ORDER && rate_acct_move_i) begin
        w1_d.acct.rate_tat = rate_acct_tat_i;
      end
      w1_d.firm = new64[WFirm];
    end
    if (!s2_q.id.valid) w1_d = '0;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      w1_q <= '0;
      w2_q <= '0;
      w3_q <= '0;
      ord_side_i_q <= 1'b0;
    end else begin
      s1_q <= rd_id;
      s2_q <= s2_d;
      w1_q <= w1_d;
      w2_q <= w1_q;
      w3_q <= w2_q;
      ord_side_i_q <= ord_side_i;
    end
  end

  // ORDER RESULT
  assign ord_res_valid_o    = w1_q.id.valid && w1_q.id.cls == CLS_ORDER;
  assign ord_accept_o       = w1_q.accept;
  assign ord_set_full_o     = w1_q.set_full;
  assign ord_overflow_o     = w1_q.overflow;
  assign ord_pos_limit_o    = w1_q.pos_limit;
  assign ord_credit_limit_o = w1_q.credit_limit;
  assign ord_firm_limit_o   = w1_q.firm_limit;
  assign ord_rate_session_o = w1_q.rate_session;
  assign ord_rate_account_o = w1_q.rate_account;
  assign ord_pos_way_o      = w1_q.way;

  always_comb begin
    ord_pos_set_o = '0;
    ord_pos_set_o[SetAW-1:0] = w1_q.id.set;
  end
  assign ord_credit_used_o = w1_q.id.acct ? w1_q.acct.credit[WordW-2:0] : '0;

  // TABLE RESPONSE
  always_comb begin
    rb_rdata = '0;
    case (w1_q.id.rb_table)
      TBL_POSITION: begin
        position_state_t st;
        st = w1_q.pset.state[w1_q.id.way];
        rb_rdata[63:0] = st.long_q;
        rb_rdata[127:64] = st.short_q;
        rb_rdata[143:128] = st.live;
        rb_rdata[191:160] = w1_q.pset.tags.tag[w1_q.id.way].instrument;
        rb_rdata[192+:AccountW] = w1_q.pset.tags.tag[w1_q.id.way].account;
        rb_rdata[224] = w1_q.pset.tags.valid[w1_q.id.way];
      end
      TBL_ACCOUNT_ST: begin
        rb_rdata[63:0]   = w1_q.acct.credit;
        rb_rdata[127:64] = w1_q.acct.rate_tat;
      end
      TBL_SESSION_ST: rb_rdata[63:0] = rate_sess_tat_i[w1_q.id.rb_session];
      default: rb_rdata[63:0] = w1_q.firm;
    endcase
  end

  assign rb_done = w1_q.id.valid && w1_q.id.cls == CLS_READ;

  // UNUSED BITS
  // The over-fill flag of a report is counted by the order table, and small
  // builds use the low bits of each index only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{rpt_effect_i, rpt_amount_i.overfill, rb_req, w3_q, chk1_hi, chk0_hi, ord_rd_set_i,
                        ord_rd_account_i, rate_valid_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENTS
  assign saturation_o = w1_q.id.valid && w1_q.id.cls == CLS_REPORT && !(&w1_q.sel);
  assign position_free_o = pos_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_free_q <= 1'b0;
    end else begin
      pos_free_q <= pos_free && s2_q.id.valid && s2_q.id.pos;
    end
  end

  // ASSERTIONS
  `LPW_ASSERT(OrderWriteEven_A,
              !(w2_q.id.valid && w2_q.writes && w2_q.id.cls == CLS_ORDER) || !phase_i)
  `LPW_ASSERT(ReportWriteOdd_A,
              !(w2_q.id.valid && w2_q.writes && w2_q.id.cls == CLS_REPORT) || phase_i)
  `LPW_ASSERT(ReadbackNeverWrites_A, !(w2_q.id.valid && w2_q.id.cls == CLS_READ && w2_q.writes))
  `LPW_ASSERT(OrderReadEven_A, !ord_rd_valid_i || !phase_i)
  `LPW_ASSERT(RateAligned_A, rate_valid_i == (s2_q.id.valid && s2_q.id.cls == CLS_ORDER))
  `LPW_ASSERT(ReportReadOdd_A, !rpt_effect_valid_i || phase_i)
  `LPW_ASSERT(OneReadPerCycle_A, !(ord_rd_valid_i && rpt_live))
  `LPW_ASSERT(ReportWayValid_A,
              !(s2_q.id.valid && s2_q.id.cls == CLS_REPORT) || set2.tags.valid[s2_q.way])
  `LPW_ASSERT(
    NoAllocOnHit_A,
    !(s2_q.id.valid && s2_q.id.new_pos && !hit_s2 && !set_full) || !set2.tags.valid[alloc_way])
  `LPW_ASSERT_KNOWN(ResultKnown_A, {ord_res_valid_o, tbl_rsp_valid_o})
  `LPW_COVER(SetFull_C, s2_q.id.valid && set_full)
  `LPW_COVER(FreeRacingHit_C, s2_q.id.valid && s2_q.id.new_pos && s2_q.way_ok && !hit_s2)
  `LPW_COVER(ReportAfterOrderSameWay_C, s1_q.valid && s1_q.cls == CLS_REPORT && x_same_way)

endmodule
