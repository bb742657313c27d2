// Shadow of the serializer's exposure words, applied in serialization order.
`include "lpw_assert.svh"

module lpw_exposure_check #(
  parameter int unsigned NumAccounts = 4,
  parameter int unsigned PosSets = 4,
  parameter bit EnvChecks = 1'b0,  // assert the conditions the formal run assumes
  localparam int unsigned SetAW = (PosSets > 1) ? $clog2(PosSets) : 1,
  localparam int unsigned AcctAW = (NumAccounts > 1) ? $clog2(NumAccounts) : 1,
  localparam int unsigned PosWays = lpw_pkg::PosWays,
  localparam int unsigned TagW = $bits(lpw_pkg::position_tag_t),
  localparam int unsigned StateSetW = PosWays + PosWays * $bits(lpw_pkg::position_state_t)
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  logic                                           init_i,
  input  logic                                           phase_i,
  // tag read of a new order (G) and state requests (G+4, R+4)
  input  logic                                           tag_rd_valid_i,
  input  logic                   [ lpw_pkg::PosSetW-1:0] tag_rd_set_i,
  input  logic                                           ord_rd_valid_i,
  input  logic                                           ord_rd_new_i,
  input  logic                                           ord_rd_pos_i,
  input  logic                   [ lpw_pkg::PosSetW-1:0] ord_rd_set_i,
  input  logic                   [ lpw_pkg::PosWayW-1:0] ord_rd_way_i,
  input  lpw_pkg::position_tag_t                         ord_rd_tag_i,
  input  logic                                           ord_rd_acct_i,
  input  logic                   [lpw_pkg::AccountW-1:0] ord_rd_account_i,
  input  logic                                           rpt_rd_valid_i,
  input  logic                   [lpw_pkg::AccountW-1:0] rpt_rd_account_i,
  input  logic                   [ lpw_pkg::PosSetW-1:0] rpt_rd_set_i,
  input  logic                   [ lpw_pkg::PosWayW-1:0] rpt_rd_way_i,
  // serializer cycle 1
  input  logic                                           ord_acct_i,
  input  logic                                           ord_apply_i,
  input  logic                                           ord_replace_i,
  input  logic                                           ord_side_i,
  input  logic                   [    lpw_pkg::QtyW-1:0] ord_qty_i,
  input  logic                   [    lpw_pkg::QtyW-1:0] ord_rec_qty_i,
  input  logic                   [   lpw_pkg::WordW-2:0] ord_notional_i,
  input  logic                   [   lpw_pkg::WordW-2:0] ord_rec_notional_i,
  input  logic                   [   lpw_pkg::WordW-1:0] ord_own_lim_i,
  input  logic                   [   lpw_pkg::WordW-1:0] ord_credit_lim_i,
  input  logic                   [   lpw_pkg::WordW-1:0] ord_firm_lim_i,
  input  logic                                           rpt_effect_valid_i,
  input  lpw_pkg::rpt_effect_t                           rpt_effect_i,
  input  lpw_pkg::rpt_amount_t                           rpt_amount_i,
  // serializer cycle 2
  input  logic                                           ord_pass_i,
  input  logic                                           ord_waive_i,
  input  logic                                           rate_sess_fail_i,
  input  logic                                           rate_acct_fail_i,
  input  logic                                           rate_acct_move_i,
  input  logic                   [   lpw_pkg::TimeW-1:0] rate_acct_tat_i,
  // table requests
  input  logic                                           tbl_req_valid_i,
  input  lpw_pkg::tbl_req_t                              tbl_req_i,
  // store outputs
  input  logic                   [   lpw_pkg::TimeW-1:0] rate_acct_tat_o_i,
  input  logic                                           ord_res_valid_o_i,
  input  logic                                           ord_accept_o_i,
  input  logic                                           ord_set_full_o_i,
  input  logic                                           ord_overflow_o_i,
  input  logic                                           ord_pos_limit_o_i,
  input  logic                                           ord_credit_limit_o_i,
  input  logic                                           ord_firm_limit_o_i,
  input  logic                                           ord_rate_session_o_i,
  input  logic                                           ord_rate_account_o_i,
  input  logic                   [ lpw_pkg::PosSetW-1:0] ord_pos_set_o_i,
  input  logic                   [ lpw_pkg::PosWayW-1:0] ord_pos_way_o_i,
  input  logic                   [   lpw_pkg::WordW-2:0] ord_credit_used_o_i,
  input  logic                                           tbl_rsp_valid_o_i,
  input  lpw_pkg::tbl_rsp_t                              tbl_rsp_o_i,
  input  logic                                           saturation_o_i,
  input  logic                                           position_free_o_i,
  // RAM arrays, firm register and write ports
  input  logic                   [             TagW-1:0] tag_mem_i           [PosWays][PosSets],
  input  logic                   [        StateSetW-1:0] state_mem_i         [    PosSets],
  input  logic                   [                127:0] acct_mem_i          [NumAccounts],
  input  logic                   [   lpw_pkg::WordW-1:0] firm_reg_i,
  input  logic                                           tag_we_i,
  input  logic                   [            SetAW-1:0] tag_waddr_i,
  input  logic                   [ lpw_pkg::PosWayW-1:0] tag_wway_i,
  input  logic                   [             TagW-1:0] tag_wdata_i,
  input  logic                                           state_we_i,
  input  logic                   [            SetAW-1:0] state_waddr_i,
  input  logic                   [        StateSetW-1:0] state_wdata_i,
  input  logic                                           acct_we_i,
  input  logic                   [           AcctAW-1:0] acct_waddr_i,
  input  logic                   [                127:0] acct_wdata_i,
  input  logic                                           firm_we_i,
  input  logic                   [   lpw_pkg::WordW-1:0] firm_wdata_i,
  // conditions on the environment
  output logic                                           tag_read_ok_o,
  output logic                                           report_target_ok_o,
  output logic                                           replace_target_ok_o,
  output logic                                           new_count_ok_o,
  output logic                                           rb_busy_o
);

  import lpw_pkg::*;

  // TYPES
  typedef struct packed {
    logic [PosWays-1:0] valid;
    position_tag_t [PosWays-1:0] tag;
  } tag_set_t;

  typedef position_state_t [PosWays-1:0] state_set_t;

  typedef struct packed {
    logic [63:0] rate_tat;
    logic signed [WordW-1:0] credit;
  } acct_word_t;

  typedef enum logic [1:0] {
    OP_NONE = 2'd0,
    OP_ORD  = 2'd1,
    OP_RPT  = 2'd2,
    OP_READ = 2'd3
  } op_kind_e;

  // Op as it moves from its state request to serializer cycle 2
  typedef struct packed {
    op_kind_e kind;
    logic is_new;
    logic pos;
    logic [SetAW-1:0] set;
    logic [PosWayW-1:0] way;
    position_tag_t tag;
    logic acct;
    logic [AcctAW-1:0] account;
    logic rpt_side;
    logic rpt_target;  // the report's way was valid with its account when it requested
    tbl_id_e rb_table;
    logic [15:0] rb_index;
    // taken in cycle 1
    logic acct_ok;
    logic apply;
    logic replace;
    logic side;
    logic [QtyW-1:0] qty;
    logic [QtyW-1:0] rec_qty;
    logic [WordW-2:0] notional;
    logic [WordW-2:0] rec_notional;
    logic [WordW-1:0] own_lim;
    logic [WordW-1:0] credit_lim;
    logic [WordW-1:0] firm_lim;
    rpt_amount_t amount;
  } op_rec_t;

  // Expected outcome of an op after cycle 2
  typedef struct packed {
    op_kind_e kind;
    logic is_new;
    logic accept;
    logic writes;
    logic pos;
    logic acct;
    logic [SetAW-1:0] set;
    logic [PosWayW-1:0] way;
    logic [AcctAW-1:0] account;
    logic set_full;
    logic overflow;
    logic pos_limit;
    logic credit_limit;
    logic firm_limit;
    logic rate_session;
    logic rate_account;
    logic saturation;
    logic pos_free;
    tag_set_t tags;
    state_set_t state;
    acct_word_t acct_word;
    logic signed [WordW-1:0] firm;
    tbl_id_e rb_table;
    logic [15:0] rb_index;
  } result_t;

  localparam logic signed [WordW+1:0] Max66 = (WordW + 2)'(WordMax);
  localparam logic signed [WordW+1:0] Min66 = (WordW + 2)'(WordMin);

  // SHADOW STATE
  tag_set_t    [    PosSets-1:0] sh_tags_q;
  state_set_t  [    PosSets-1:0] sh_state_q;
  acct_word_t  [NumAccounts-1:0] sh_acct_q;
  logic signed [      WordW-1:0] sh_firm_q;
  tag_set_t    [    PosSets-1:0] sh_tags_d;
  state_set_t  [    PosSets-1:0] sh_state_d;
  acct_word_t  [NumAccounts-1:0] sh_acct_d;
  logic signed [      WordW-1:0] sh_firm_d;
  logic                          swept_q;  // an init sweep has ended since reset

  // READBACK REQUESTS
  logic                          rb_pend_q;
  tbl_id_e                       rb_table_q;
  logic        [           15:0] rb_index_q;
  logic                          rb_own;
  logic                          rb_bad;
  logic                          rb_err_q;
  logic                          rb_out_q;  // a readback is between its request and its response

  assign rb_own = tbl_req_i.table_id inside {TBL_ACCOUNT_ST, TBL_POSITION, TBL_FIRM_ST, TBL_SESSION_ST};

  always_comb begin
    rb_bad = tbl_req_i.write;
    case (tbl_req_i.table_id)
      TBL_ACCOUNT_ST: if (32'(tbl_req_i.index) >= NumAccounts) rb_bad = 1'b1;
      TBL_POSITION:   if (32'(tbl_req_i.index) >= PosSets * PosWays) rb_bad = 1'b1;
      TBL_SESSION_ST: if (32'(tbl_req_i.index) >= NumSessions) rb_bad = 1'b1;
      default:        if (tbl_req_i.index != '0) rb_bad = 1'b1;
    endcase
  end

  // A new order's position set is the full hash, cut to the table as the store does
  function automatic logic [SetAW-1:0] set_index(input logic [PosSetW-1:0] set);
    return (PosSets > 1) ? set[SetAW-1:0] : '0;
  endfunction

  // STATE REQUEST
  // An order requests in its even cycle, a report in its odd cycle, and a
  // readback in an even cycle without an order.
  op_rec_t rd;

  always_comb begin
    rd = '0;
    rd.rb_table = TBL_NONE;
    if (ord_rd_valid_i) begin
      rd.kind    = OP_ORD;
      rd.is_new  = ord_rd_new_i;
      rd.pos     = ord_rd_pos_i;
      rd.set     = set_index(ord_rd_set_i);
      rd.way     = ord_rd_way_i;
      rd.tag     = ord_rd_tag_i;
      rd.acct    = ord_rd_acct_i;
      rd.account = ord_rd_account_i[AcctAW-1:0];
    end else if (rpt_rd_valid_i) begin
      rd.kind     = OP_RPT;
      rd.pos      = 1'b1;
      rd.set      = set_index(rpt_rd_set_i);
      rd.way      = rpt_rd_way_i;
      rd.acct     = 1'b1;
      rd.account  = rpt_rd_account_i[AcctAW-1:0];
      rd.rpt_target = sh_tags_d[rd.set].valid[rd.way] &&
                      sh_tags_d[rd.set].tag[rd.way].account == AccountW'(rd.account);
    end else if (rb_pend_q && !phase_i && !init_i) begin
      rd.kind     = OP_READ;
      rd.set      = SetAW'(rb_index_q >> PosWayW);
      rd.way      = rb_index_q[PosWayW-1:0];
      rd.account  = AcctAW'(rb_index_q);
      rd.rb_table = rb_table_q;
      rd.rb_index = rb_index_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_pend_q  <= 1'b0;
      rb_table_q <= TBL_NONE;
      rb_index_q <= '0;
      rb_err_q   <= 1'b0;
    end else begin
      rb_err_q <= tbl_req_valid_i && rb_own && rb_bad;
      if (tbl_req_valid_i && rb_own && !rb_bad) begin
        rb_pend_q  <= 1'b1;
        rb_table_q <= tbl_req_i.table_id;
        rb_index_q <= tbl_req_i.index;
      end else if (rd.kind == OP_READ) begin
        rb_pend_q <= 1'b0;
      end
    end
  end

  // SERIALIZER CYCLE 1
  // The state data is usable four cycles after the request. A report whose
  // record is not live then leaves the loop.
  op_rec_t [3:1] r_q;
  op_rec_t c1_q;
  op_rec_t c2_d;
  op_rec_t c2_q;

  always_comb begin
    c2_d = c1_q;
    c2_d.acct_ok = 1'b1;
    if (c1_q.kind == OP_ORD) begin
      c2_d.acct_ok      = ord_acct_i;
      c2_d.apply        = ord_apply_i;
      c2_d.replace      = ord_replace_i;
      c2_d.side         = ord_side_i;
      c2_d.qty          = ord_qty_i;
      c2_d.rec_qty      = ord_rec_qty_i;
      c2_d.notional     = ord_notional_i;
      c2_d.rec_notional = ord_rec_notional_i;
      c2_d.own_lim      = ord_own_lim_i;
      c2_d.credit_lim   = ord_credit_lim_i;
      c2_d.firm_lim     = ord_firm_lim_i;
    end
    if (c1_q.kind == OP_RPT) begin
      c2_d.amount   = rpt_amount_i;
      c2_d.rpt_side = rpt_effect_i.side;
      if (!(rpt_effect_valid_i && rpt_effect_i.live && !rpt_effect_i.unexpected)) c2_d = '0;
    end
  end

  // SERIALIZER CYCLE 2
  // The op takes the shadow as every op ahead of it left it.
  logic                          pos_on;
  logic                          acct_on;
  logic        [    PosWays-1:0] match;
  logic                          hit;
  logic        [    PosWayW-1:0] hit_way;
  logic                          has_free;
  logic        [    PosWayW-1:0] free_way;
  logic                          full;
  logic        [    PosWayW-1:0] way;
  tag_set_t                      old_tags;
  state_set_t                    old_state;
  acct_word_t                    old_acct;
  logic signed [      WordW+1:0] own_old;
  logic signed [      WordW+1:0] delta_q;
  logic signed [      WordW+1:0] delta_n;
  logic signed [      WordW+1:0] own_sum;
  logic signed [      WordW+1:0] credit_sum;
  logic signed [      WordW+1:0] firm_sum;
  logic signed [      WordW-1:0] own_limit;
  logic signed [      WordW-1:0] credit_limit;
  logic signed [      WordW-1:0] firm_limit;
  logic                          checked;
  logic                          limit_ok;
  logic signed [      WordW+1:0] long_dec;
  logic signed [      WordW+1:0] short_dec;
  logic signed [      WordW+1:0] credit_dec;
  logic signed [      WordW+1:0] long_rpt;
  logic signed [      WordW+1:0] short_rpt;
  logic signed [      WordW+1:0] credit_rpt;
  logic signed [      WordW+1:0] firm_rpt;
  result_t                       res;

  function automatic logic signed [WordW+1:0] wide(input logic signed [WordW-1:0] value);
    return (WordW + 2)'(value);
  endfunction

  function automatic logic signed [WordW-1:0] floor_sat(input logic signed [WordW+1:0] value);
    return (value < Min66) ? WordMin : value[WordW-1:0];
  endfunction

  always_comb begin
    pos_on    = c2_q.pos && c2_q.acct_ok;
    acct_on   = c2_q.acct && c2_q.acct_ok;
    old_tags  = sh_tags_q[c2_q.set];
    old_state = sh_state_q[c2_q.set];
    old_acct  = sh_acct_q[c2_q.account];

    // position lookup of a new order, lowest way first
    hit       = 1'b0;
    hit_way   = '0;
    has_free  = 1'b0;
    free_way  = '0;
    for (int w = PosWays - 1; w >= 0; w--) begin
      match[w] = old_tags.valid[w] && old_tags.tag[w] == c2_q.tag;
      if (match[w]) begin
        hit     = 1'b1;
        hit_way = PosWayW'(w);
      end
      if (!old_tags.valid[w]) begin
        has_free = 1'b1;
        free_way = PosWayW'(w);
      end
    end
    full = c2_q.kind == OP_ORD && c2_q.is_new && c2_q.pos && !hit && !has_free;
    way  = c2_q.way;
    if (c2_q.is_new) way = hit ? hit_way : free_way;

    // order sums on exact integers, a replace reserving the larger terms
    own_limit    = c2_q.own_lim;
    credit_limit = c2_q.credit_lim;
    firm_limit   = c2_q.firm_lim;
    checked      = c2_q.kind == OP_ORD && c2_q.apply;
    own_old      = '0;
    if (pos_on && !full) begin
      own_old = c2_q.side ? wide(old_state[way].short_q) : wide(old_state[way].long_q);
    end
    delta_q = '0;
    delta_n = '0;
    if (checked && !c2_q.replace) begin
      delta_q = (WordW + 2)'(c2_q.qty);
      delta_n = (WordW + 2)'(c2_q.notional);
    end else if (checked) begin
      if (c2_q.qty > c2_q.rec_qty) delta_q = (WordW + 2)'(c2_q.qty) - (WordW + 2)'(c2_q.rec_qty);
      if (c2_q.notional > c2_q.rec_notional) begin
        delta_n = (WordW + 2)'(c2_q.notional) - (WordW + 2)'(c2_q.rec_notional);
      end
    end
    own_sum       = own_old + delta_q;
    credit_sum    = wide(old_acct.credit) + delta_n;
    firm_sum      = wide(sh_firm_q) + delta_n;

    // report sums, floored at the most negative word
    long_dec      = (WordW + 2)'(c2_q.rpt_side ? c2_q.amount.other_dec : c2_q.amount.own_dec);
    short_dec     = (WordW + 2)'(c2_q.rpt_side ? c2_q.amount.own_dec : c2_q.amount.other_dec);
    credit_dec    = (WordW + 2)'(c2_q.amount.credit_dec);
    long_rpt      = wide(old_state[c2_q.way].long_q) - long_dec;
    short_rpt     = wide(old_state[c2_q.way].short_q) - short_dec;
    credit_rpt    = wide(old_acct.credit) - credit_dec;
    firm_rpt      = wide(sh_firm_q) - credit_dec;

    res           = '0;
    res.kind      = c2_q.kind;
    res.is_new    = c2_q.is_new;
    res.pos       = pos_on;
    res.acct      = acct_on;
    res.set       = c2_q.set;
    res.way       = way;
    res.account   = c2_q.account;
    res.rb_table  = c2_q.rb_table;
    res.rb_index  = c2_q.rb_index;
    res.tags      = old_tags;
    res.state     = old_state;
    res.acct_word = old_acct;
    res.firm      = sh_firm_q;

    case (c2_q.kind)
      OP_ORD: begin
        res.set_full = full;
        res.overflow = checked && (own_sum > Max66 || credit_sum > Max66 || firm_sum > Max66);
        res.pos_limit = checked && own_sum > wide(own_limit);
        res.credit_limit = checked && credit_sum > wide(credit_limit);
        res.firm_limit = checked && firm_sum > wide(firm_limit);
        res.rate_session = rate_sess_fail_i;
        res.rate_account = rate_acct_fail_i;
        limit_ok = !res.pos_limit && !res.credit_limit && !res.firm_limit && !rate_acct_fail_i;
        res.accept = ord_pass_i && !full && !res.overflow && !rate_sess_fail_i &&
                     (ord_waive_i || limit_ok);
        res.writes = res.accept;
        // all or nothing
        if (res.accept) begin
          if (pos_on) begin
            if (c2_q.side) res.state[way].short_q = own_sum[WordW-1:0];
            else res.state[way].long_q = own_sum[WordW-1:0];
            if (c2_q.is_new) res.state[way].live = res.state[way].live + 16'd1;
            res.tags.valid[way] = 1'b1;
            if (c2_q.is_new) res.tags.tag[way] = c2_q.tag;
          end
          if (acct_on) begin
            res.acct_word.credit = credit_sum[WordW-1:0];
            if (rate_acct_move_i) res.acct_word.rate_tat = rate_acct_tat_i;
          end
          res.firm = firm_sum[WordW-1:0];
        end
      end
      OP_RPT: begin
        res.writes = 1'b1;
        res.state[c2_q.way].long_q = floor_sat(long_rpt);
        res.state[c2_q.way].short_q = floor_sat(short_rpt);
        if (c2_q.amount.ends) res.state[c2_q.way].live = res.state[c2_q.way].live - 16'd1;
        res.acct_word.credit = floor_sat(credit_rpt);
        res.firm = floor_sat(firm_rpt);
        res.saturation = long_rpt < Min66 || short_rpt < Min66 || credit_rpt < Min66 ||
                         firm_rpt < Min66;
        // a position is freed when nothing is left on it
        res.pos_free = res.state[c2_q.way].live == '0 && res.state[c2_q.way].long_q == '0 &&
                       res.state[c2_q.way].short_q == '0;
        if (res.pos_free) res.tags.valid[c2_q.way] = 1'b0;
      end
      default: ;
    endcase

    sh_tags_d  = sh_tags_q;
    sh_state_d = sh_state_q;
    sh_acct_d  = sh_acct_q;
    sh_firm_d  = sh_firm_q;
    if (res.writes) begin
      if (res.pos) begin
        sh_tags_d[res.set]  = res.tags;
        sh_state_d[res.set] = res.state;
      end
      if (res.acct) sh_acct_d[res.account] = res.acct_word;
      sh_firm_d = res.firm;
    end
  end

  // ENVIRONMENT CONDITIONS
  // A new order's tags are read four cycles before its state request, at the
  // same set. A report that is live in its cycle 1 acts on a live order whose
  // new order is at least three slots ahead. Its position was valid with its
  // account when the report requested its state, and stays so, counting the
  // order, until the report applies. A replace passes only while its order is
  // live on the position of its record.
  typedef struct packed {
    logic valid;
    logic [SetAW-1:0] set;
  } tag_read_t;

  tag_read_t [4:1] tag_rd_q;

  assign tag_read_ok_o = !(rd.kind == OP_ORD && rd.is_new && rd.pos) ||
                         (tag_rd_q[4].valid && tag_rd_q[4].set == rd.set);
  assign report_target_ok_o = (c2_d.kind != OP_RPT || c2_d.rpt_target) &&
                              (c2_q.kind != OP_RPT ||
                               (old_tags.valid[c2_q.way] &&
                                old_tags.tag[c2_q.way].account == AccountW'(c2_q.account) &&
                                old_state[c2_q.way].live != '0));
  assign replace_target_ok_o = !(c2_q.kind == OP_ORD && !c2_q.is_new && c2_q.pos && ord_pass_i) ||
                               (old_tags.valid[c2_q.way] && old_tags.tag[c2_q.way] == c2_q.tag);
  assign new_count_ok_o = !(c2_q.kind == OP_ORD && c2_q.is_new && ord_pass_i && hit) ||
                          old_state[hit_way].live != '1;
  assign rb_busy_o = rb_out_q;

  if (EnvChecks) begin : g_env
    `LPW_ASSERT(EnvTagRead_A, tag_read_ok_o)
    `LPW_ASSERT(EnvReportTarget_A, report_target_ok_o)
    `LPW_ASSERT(EnvReplaceTarget_A, replace_target_ok_o)
    `LPW_ASSERT(EnvLiveCount_A, new_count_ok_o)
    `LPW_ASSERT(EnvOneReadback_A, !(tbl_req_valid_i && rb_own && rb_out_q))
    `LPW_ASSERT_IMPL(EnvNewAccount_A, c1_q.kind == OP_ORD && c1_q.is_new, ord_acct_i == c1_q.acct)
    `LPW_ASSERT_IMPL(EnvNewTerms_A, c1_q.kind == OP_ORD && c1_q.is_new,
                     !ord_replace_i && ord_rec_qty_i == '0 && ord_rec_notional_i == '0)
  end

  // REGISTERS
  result_t e1_q;
  result_t e2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q        <= '0;
      c1_q       <= '0;
      c2_q       <= '0;
      e1_q       <= '0;
      e2_q       <= '0;
      tag_rd_q   <= '0;
      sh_tags_q  <= '0;
      sh_state_q <= '0;
      sh_acct_q  <= '0;
      sh_firm_q  <= '0;
      swept_q    <= 1'b0;
      rb_out_q   <= 1'b0;
    end else begin
      r_q      <= {r_q[2:1], rd};
      c1_q     <= r_q[3];
      c2_q     <= c2_d;
      e1_q     <= res;
      e2_q     <= e1_q;
      tag_rd_q <= {tag_rd_q[3:1], tag_read_t'{valid: tag_rd_valid_i, set: set_index(tag_rd_set_i)}};
      if (init_i) begin
        sh_tags_q  <= '0;
        sh_state_q <= '0;
        sh_acct_q  <= '0;
        sh_firm_q  <= '0;
      end else begin
        sh_tags_q  <= sh_tags_d;
        sh_state_q <= sh_state_d;
        sh_acct_q  <= sh_acct_d;
        sh_firm_q  <= sh_firm_d;
      end
      if (init_i) swept_q <= 1'b1;
      if (tbl_req_valid_i && rb_own) rb_out_q <= 1'b1;
      else if (tbl_rsp_valid_o_i) rb_out_q <= 1'b0;
    end
  end

  // ORDER RESULTS
  // The results leave the store in serializer cycle 2, where the verdict is formed.
  logic order_c2;
  logic placed_c2;

  assign order_c2  = c2_q.kind == OP_ORD;
  assign placed_c2 = order_c2 && res.accept && res.pos;

  `LPW_ASSERT(ExpResultValid_A, ord_res_valid_o_i == order_c2)
  `LPW_ASSERT_IMPL(ExpAccept_A, order_c2, ord_accept_o_i == res.accept)
  `LPW_ASSERT_IMPL(ExpSetFull_A, order_c2, ord_set_full_o_i == res.set_full)
  `LPW_ASSERT_IMPL(ExpOverflow_A, order_c2, ord_overflow_o_i == res.overflow)
  `LPW_ASSERT_IMPL(ExpPosLimit_A, order_c2, ord_pos_limit_o_i == res.pos_limit)
  `LPW_ASSERT_IMPL(ExpCreditLimit_A, order_c2, ord_credit_limit_o_i == res.credit_limit)
  `LPW_ASSERT_IMPL(ExpFirmLimit_A, order_c2, ord_firm_limit_o_i == res.firm_limit)
  `LPW_ASSERT_IMPL(ExpRateSession_A, order_c2, ord_rate_session_o_i == res.rate_session)
  `LPW_ASSERT_IMPL(ExpRateAccount_A, order_c2, ord_rate_account_o_i == res.rate_account)
  `LPW_ASSERT_IMPL(ExpCreditUsed_A, order_c2,
                   ord_credit_used_o_i == (res.acct ? res.acct_word.credit[WordW-2:0] : '0))
  `LPW_ASSERT_IMPL(ExpPlacement_A, placed_c2,
                   ord_pos_set_o_i == PosSetW'(res.set) && ord_pos_way_o_i == res.way)

  // REPORT EVENTS
  `LPW_ASSERT(ExpSaturation_A, saturation_o_i == (e1_q.kind == OP_RPT && e1_q.saturation))
  `LPW_ASSERT(ExpPositionFree_A, position_free_o_i == (e1_q.kind == OP_RPT && e1_q.pos_free))

  // ACCOUNT RATE BUCKET
  // The order ahead of an order in cycle 1 has resolved, and reports never
  // move a bucket, so the bucket read is exact in cycle 1.
  `LPW_ASSERT_IMPL(ExpRateBase_A, c1_q.kind == OP_ORD && c1_q.acct,
                   rate_acct_tat_o_i == sh_acct_q[c1_q.account].rate_tat)

  // STATE WRITES
  // The op in the result register writes, so its set, account and firm words
  // are compared as they enter the RAMs. The tag RAMs take one way, written
  // by a new order only.
  logic pos_write_w1;
  logic acct_write_w1;
  logic tag_write_w1;

  assign pos_write_w1  = e1_q.writes && e1_q.pos;
  assign acct_write_w1 = e1_q.writes && e1_q.acct;
  assign tag_write_w1  = pos_write_w1 && e1_q.kind == OP_ORD && e1_q.is_new;

  `LPW_ASSERT(ExpPosWrite_A, state_we_i == pos_write_w1)
  `LPW_ASSERT(ExpTagWrite_A, tag_we_i == tag_write_w1)
  `LPW_ASSERT(ExpAcctWrite_A, acct_we_i == acct_write_w1)
  `LPW_ASSERT(ExpFirmWrite_A, firm_we_i == e1_q.writes)
  `LPW_ASSERT_IMPL(ExpPosWriteSet_A, pos_write_w1, state_waddr_i == e1_q.set)
  `LPW_ASSERT_IMPL(ExpTagWriteWord_A, tag_write_w1,
                   tag_waddr_i == e1_q.set && tag_wway_i == e1_q.way &&
                   tag_wdata_i == e1_q.tags.tag[e1_q.way])
  `LPW_ASSERT_IMPL(ExpAcctWriteWord_A, acct_write_w1,
                   acct_waddr_i == e1_q.account && acct_wdata_i == e1_q.acct_word)
  `LPW_ASSERT_IMPL(ExpFirmWriteWord_A, e1_q.writes, firm_wdata_i == e1_q.firm)

  // The state word holds the valid bits of its set ahead of the ways
  function automatic logic way_valid(input logic [StateSetW-1:0] word, input int unsigned w);
    return word[StateSetW-PosWays+w];
  endfunction

  function automatic position_state_t way_state(input logic [StateSetW-1:0] word, input int unsigned w);
    return word[w*$bits(position_state_t)+:$bits(position_state_t)];
  endfunction

  for (genvar w = 0; w < PosWays; w++) begin : g_write_way
    `LPW_ASSERT_IMPL(ExpWriteWay_A, pos_write_w1,
                     way_valid(state_wdata_i, w) == e1_q.tags.valid[w] &&
                     way_state(state_wdata_i, w) == e1_q.state[w])
  end

  // STATE WORDS
  // Every word without a write in flight equals the shadow after every op
  // ahead. A write issued in one cycle reaches the array at the end of the next.
  logic check_state;
  logic init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_q <= 1'b0;
    else init_q <= init_i;
  end

  assign check_state = swept_q && !init_i && !init_q;

  for (genvar s = 0; s < PosSets; s++) begin : g_set
    logic busy;
    assign busy = (e1_q.writes && e1_q.pos && e1_q.set == SetAW'(s)) ||
                  (e2_q.writes && e2_q.pos && e2_q.set == SetAW'(s));
    for (genvar w = 0; w < PosWays; w++) begin : g_way
      `LPW_ASSERT_IMPL(ExpPosition_A, check_state && !busy,
                       way_valid(state_mem_i[s], w) == sh_tags_q[s].valid[w] &&
                       way_state(state_mem_i[s], w) == sh_state_q[s][w] &&
                       (!sh_tags_q[s].valid[w] || tag_mem_i[w][s] == sh_tags_q[s].tag[w]))
      // a free way holds nothing
      `LPW_ASSERT(FreeWayEmpty_A, sh_tags_q[s].valid[w] || sh_state_q[s][w] == '0)
      for (genvar v = 0; v < w; v++) begin : g_pair
        `LPW_ASSERT(TagsDistinct_A,
                    !(sh_tags_q[s].valid[w] && sh_tags_q[s].valid[v] &&
                                      sh_tags_q[s].tag[w] == sh_tags_q[s].tag[v]))
      end
    end
  end

  for (genvar a = 0; a < NumAccounts; a++) begin : g_account
    logic busy;
    assign busy = (e1_q.writes && e1_q.acct && e1_q.account == AcctAW'(a)) ||
                  (e2_q.writes && e2_q.acct && e2_q.account == AcctAW'(a));
    `LPW_ASSERT_IMPL(ExpAccount_A, check_state && !busy, acct_mem_i[a] == sh_acct_q[a])
  end

  `LPW_ASSERT_IMPL(ExpFirm_A, check_state && !e1_q.writes, firm_reg_i == sh_firm_q)

  // READBACK
  // A readback returns the words as the shadow held them in its cycle 2.
  logic            rb_check;
  logic            rb_position_ok;
  position_state_t rb_state;

  assign rb_check = tbl_rsp_valid_o_i && e2_q.kind == OP_READ;
  assign rb_state = e2_q.state[e2_q.way];

  assign rb_position_ok = tbl_rsp_o_i.rdata[63:0] == rb_state.long_q &&
                          tbl_rsp_o_i.rdata[127:64] == rb_state.short_q &&
                          tbl_rsp_o_i.rdata[143:128] == rb_state.live &&
                          tbl_rsp_o_i.rdata[224] == e2_q.tags.valid[e2_q.way] &&
                          (!e2_q.tags.valid[e2_q.way] ||
                           (tbl_rsp_o_i.rdata[191:160] == e2_q.tags.tag[e2_q.way].instrument &&
                            tbl_rsp_o_i.rdata[192+:AccountW] == e2_q.tags.tag[e2_q.way].account));

  `LPW_ASSERT_IMPL(ExpReadPosition_A, rb_check && e2_q.rb_table == TBL_POSITION,
                   !tbl_rsp_o_i.error && rb_position_ok)
  `LPW_ASSERT_IMPL(ExpReadError_A, rb_err_q, tbl_rsp_valid_o_i && tbl_rsp_o_i.error)
  `LPW_ASSERT_IMPL(ExpReadAccount_A, rb_check && e2_q.rb_table == TBL_ACCOUNT_ST,
                   !tbl_rsp_o_i.error && tbl_rsp_o_i.rdata[127:0] == e2_q.acct_word)
  `LPW_ASSERT_IMPL(ExpReadFirm_A, rb_check && e2_q.rb_table == TBL_FIRM_ST,
                   !tbl_rsp_o_i.error && tbl_rsp_o_i.rdata[63:0] == e2_q.firm)

endmodule
