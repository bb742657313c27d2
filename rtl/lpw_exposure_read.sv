// State requests and read pipeline of the exposure store, up to serializer cycle 1.
`include "lpw_assert.svh"

module lpw_exposure_read #(
    parameter  int unsigned NumAccounts = lpw_pkg::NumAccounts,
    parameter  int unsigned PosSets     = lpw_pkg::PosSets,
    localparam int unsigned SetAW       = (PosSets > 1) ? $clog2(PosSets) : 1,
    localparam int unsigned AcctAW      = (NumAccounts > 1) ? $clog2(NumAccounts) : 1
) (
    input logic clk_i,
    input logic rst_ni,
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
    // readback request
    input logic rb_issue_i,
    input lpw_pkg::tbl_req_t rb_req_i,
    // RAM reads
    output logic tag_re_o,
    output logic [SetAW-1:0] tag_raddr_o,
    input lpw_pkg::position_tag_t [lpw_pkg::PosWays-1:0] tag_rdata_i,
    input logic [lpw_pkg::PosWays-1:0] tag_rvalid_i,
    output logic state_re_o,
    output logic [SetAW-1:0] state_raddr_o,
    output logic acct_re_o,
    output logic [AcctAW-1:0] acct_raddr_o,
    input lpw_exposure_pkg::acct_state_t acct_rdata_i,
    input logic acct_rvalid_i,
    // serializer
    input lpw_exposure_pkg::op_id_t s2_id_i,
    input lpw_exposure_pkg::res_t w1_i,
    input lpw_exposure_pkg::res_t w2_i,
    input lpw_exposure_pkg::res_t w3_i,
    input lpw_exposure_pkg::res_t w4_i,
    input logic w1_writes_i,  // own copy of the write flag of W1
    input lpw_exposure_pkg::tag_write_t tag_write_i,
    output lpw_exposure_pkg::rd_stage_t s1_d_o,
    output lpw_exposure_pkg::acct_state_t acct_q3_o,
    output logic s1_tag_key_o,  // the order in cycle 2 writes the key of the op entering cycle 1
    output lpw_exposure_pkg::tag_write_t [lpw_exposure_pkg::TagLatency-1:0] tag_hist_o
);

  import lpw_pkg::*;
  import lpw_exposure_pkg::*;

  // TAG WRITE HISTORY
  // A tag read returns none of the writes issued from its own cycle on, so
  // the last TagLatency writes are kept for the ops whose tag data is still
  // in the RAM pipeline.
  tag_write_t [TagLatency-1:0] tag_hist_q;  // [0] issued one cycle ago

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_hist_q <= '0;
    end else begin
      tag_hist_q <= {tag_hist_q[TagLatency-2:0], tag_write_i};
    end
  end

  assign tag_hist_o = tag_hist_q;

  // The position set of a new order is the full hash, cut to the table here
  function automatic logic [PosSetW-1:0] set_index(input logic [PosSetW-1:0] set);
    logic [PosSetW-1:0] index;
    index = '0;
    if (PosSets > 1) index[SetAW-1:0] = set[SetAW-1:0];
    return index;
  endfunction

  // STATE REQUEST
  // Orders request in even cycles and reports in odd cycles. A readback takes
  // an even cycle without an order, and reads its tag one cycle later.
  op_id_t    rd_id;
  rd_stage_t rd;
  rd_stage_t q1_q;
  rd_stage_t q2_q;
  rd_stage_t q3_q;

  always_comb begin
    rd_id = '0;
    rd_id.rb_table = TBL_NONE;
    if (ord_rd_valid_i) begin
      rd_id.valid               = 1'b1;
      rd_id.cls                 = CLS_ORDER;
      rd_id.new_pos             = ord_rd_new_i && ord_rd_pos_i;
      rd_id.pos                 = ord_rd_pos_i;
      rd_id.set                 = set_index(ord_rd_set_i);
      rd_id.way                 = ord_rd_way_i;
      rd_id.tag                 = ord_rd_tag_i;
      rd_id.acct                = ord_rd_acct_i;
      rd_id.account[AcctAW-1:0] = ord_rd_account_i[AcctAW-1:0];
    end else if (rpt_rd_valid_i) begin
      rd_id.valid               = 1'b1;
      rd_id.cls                 = CLS_REPORT;
      rd_id.pos                 = 1'b1;
      rd_id.set                 = set_index(rpt_rd_set_i);
      rd_id.way                 = rpt_rd_way_i;
      rd_id.acct                = 1'b1;
      rd_id.account[AcctAW-1:0] = rpt_rd_account_i[AcctAW-1:0];
    end else if (rb_issue_i) begin
      rd_id.valid               = 1'b1;
      rd_id.cls                 = CLS_READ;
      rd_id.rb_table            = rb_req_i.table_id;
      rd_id.pos                 = rb_req_i.table_id == TBL_POSITION;
      rd_id.set[SetAW-1:0]      = SetAW'(rb_req_i.index >> PosWayW);
      rd_id.way                 = rb_req_i.index[PosWayW-1:0];
      rd_id.acct                = rb_req_i.table_id == TBL_ACCOUNT_ST;
      rd_id.account[AcctAW-1:0] = AcctAW'(rb_req_i.index);
      rd_id.rb_session          = SessionW'(rb_req_i.index);
    end
  end

  // tags of a new order, read in G, merged with the writes held since then
  always_comb begin
    rd    = '0;
    rd.id = rd_id;
    for (int w = 0; w < PosWays; w++) rd.match[w] = tag_rdata_i[w] == rd_id.tag;
    for (int k = TagLatency - 1; k >= 0; k--) begin
      rd.match = tag_merge(rd.match, tag_hist_q[k], rd_id.set, rd_id.tag);
    end
    rd.match = tag_merge(rd.match, tag_write_i, rd_id.set, rd_id.tag);
  end

  logic [PosSetW-1:0] tag_rd_index;

  assign tag_re_o      = tag_rd_valid_i || (q1_q.id.valid && q1_q.id.cls == CLS_READ &&
                                            q1_q.id.rb_table == TBL_POSITION);
  assign tag_rd_index = set_index(tag_rd_set_i);
  assign tag_raddr_o = tag_rd_valid_i ? tag_rd_index[SetAW-1:0] : q1_q.id.set[SetAW-1:0];
  // Orders and reports read whether or not their account is known, so the
  // read enables wait for no check.
  assign state_re_o = rd_id.valid && rd_id.cls != CLS_READ || rd_id.pos;
  assign state_raddr_o = rd_id.set[SetAW-1:0];
  assign acct_re_o = rd_id.valid && rd_id.cls != CLS_READ || rd_id.acct;
  assign acct_raddr_o = rd_id.account[AcctAW-1:0];

  // READ PIPELINE
  // Each stage takes the tag write of its own cycle, and the key compares
  // against the result registers are registered a cycle before the words
  // they select arrive.
  rd_stage_t q1_d;
  rd_stage_t q2_d;
  rd_stage_t q3_d;

  always_comb begin
    q1_d = rd;
    q2_d = q1_q;
    q2_d.match = tag_merge(q1_q.match, tag_write_i, q1_q.id.set, q1_q.id.tag);
    q3_d = q2_q;
    q3_d.match = tag_merge(q2_q.match, tag_write_i, q2_q.id.set, q2_q.id.tag);

    // account compares for the merge in q3
    q3_d.acct_hit[1] = s2_id_i.valid && s2_id_i.acct && q2_q.id.acct &&
                       s2_id_i.account == q2_q.id.account;
    q3_d.acct_hit[2] = same_acct(w1_i, q2_q.id);
    q3_d.acct_hit[3] = same_acct(w2_i, q2_q.id);
    q3_d.acct_hit[4] = same_acct(w3_i, q2_q.id);
  end

  // The account word is usable in q3 and takes the writes held since its request
  always_comb begin
    acct_q3_o = acct_rdata_i;
    if (q3_q.acct_hit[4] && w4_i.writes) acct_q3_o = w4_i.acct;
    if (q3_q.acct_hit[3] && w3_i.writes) acct_q3_o = w3_i.acct;
    if (q3_q.acct_hit[2] && w2_i.writes) acct_q3_o = w2_i.acct;
    if (q3_q.acct_hit[1] && w1_writes_i) acct_q3_o = w1_i.acct;
  end

  // compares for the merges in serializer cycle 1
  always_comb begin
    s1_d_o = q3_q;
    s1_d_o.match = tag_merge(q3_q.match, tag_write_i, q3_q.id.set, q3_q.id.tag);
    s1_d_o.state_hit[1] = s2_id_i.valid && s2_id_i.pos && q3_q.id.pos && s2_id_i.set == q3_q.id.set;
    s1_d_o.state_hit[2] = same_set(w1_i, q3_q.id);
    s1_d_o.state_hit[3] = same_set(w2_i, q3_q.id);
    s1_d_o.state_hit[4] = same_set(w3_i, q3_q.id);
    s1_d_o.state_hit[5] = same_set(w4_i, q3_q.id);
    s1_d_o.acct_hit = '0;
    s1_d_o.acct_hit[1] = s2_id_i.valid && s2_id_i.acct && q3_q.id.acct &&
                         s2_id_i.account == q3_q.id.account;
    s1_tag_key_o = s2_id_i.cls == CLS_ORDER && s2_id_i.new_pos && s2_id_i.tag == q3_q.id.tag;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q1_q <= '0;
      q2_q <= '0;
      q3_q <= '0;
    end else begin
      q1_q <= q1_d;
      q2_q <= q2_d;
      q3_q <= q3_d;
    end
  end

  // UNUSED BITS
  // Small builds use the low bits of each index only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{ord_rd_set_i, ord_rd_account_i, rpt_rd_set_i, rpt_rd_account_i,
                         tag_rd_set_i, rb_req_i, s2_id_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `LPW_ASSERT_STATIC(AccountUsableInQ3_A, AcctLatency == 3)
  `LPW_ASSERT_STATIC(TagsUsableAtStateRequest_A, TagLatency == 4)
  `LPW_ASSERT(NewOrderTagsOnTime_A,
              !(rd_id.valid && rd_id.cls == CLS_ORDER && rd_id.new_pos) || (&tag_rvalid_i))
  `LPW_ASSERT(AccountOnTime_A,
              !(q3_q.id.valid && (q3_q.id.cls != CLS_READ || q3_q.id.acct)) || acct_rvalid_i)
  `LPW_ASSERT(OrderRequestEven_A, !ord_rd_valid_i || !phase_i)
  `LPW_ASSERT(ReportRequestOdd_A, !rpt_rd_valid_i || phase_i)
  `LPW_ASSERT(TagRequestEven_A, !tag_rd_valid_i || !phase_i)
  `LPW_ASSERT(
      OneTagRead_A,
      !(tag_rd_valid_i && q1_q.id.valid && q1_q.id.cls == CLS_READ && q1_q.id.rb_table == TBL_POSITION))
  `LPW_COVER(
      HeldTagWrite_C,
      rd_id.valid && rd_id.new_pos && tag_hist_q[TagLatency-1].valid && tag_hist_q[TagLatency-1].set == rd_id.set)

endmodule
