// Live-order table: token index, order records, free list and walker view.
`include "lpw_assert.svh"

module lpw_order_table #(
    parameter int unsigned IdxBuckets = lpw_pkg::IdxBuckets,
    parameter int unsigned NumRecords = lpw_pkg::NumRecords
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_i,
    input logic [11:0] init_addr_i,
    input logic phase_i,
    // order op (G+1) and report or release op (R+1)
    input logic op_valid_i,
    input lpw_pkg::op_t op_i,
    input logic replace_held_i,
    input logic rpt_valid_i,
    input lpw_pkg::op_t rpt_i,
    // order results to the core
    input logic ord_cfg_ok_i,  // session configuration check of the order in stage 4
    output logic ord_hit_o,
    output logic [lpw_pkg::AccountW-1:0] ord_account_o,
    output logic [lpw_pkg::PosSetW-1:0] ord_pos_set_o,
    output logic [lpw_pkg::PosWayW-1:0] ord_pos_way_o,
    output lpw_pkg::otab_view_t ord_view_o,
    output lpw_pkg::reason_e ord_struct_reason_o,
    input logic ord_commit_valid_i,
    input lpw_pkg::otab_commit_t ord_commit_i,
    // report record (R+6) and exposure change (R+7) to the core
    output logic rpt_effect_valid_o,
    output lpw_pkg::rpt_effect_t rpt_effect_o,
    output lpw_pkg::rpt_amount_t rpt_amount_o,
    // table access and status
    input logic tbl_req_valid_i,
    input lpw_pkg::tbl_req_t tbl_req_i,
    output logic tbl_rsp_valid_o,
    output lpw_pkg::tbl_rsp_t tbl_rsp_o,
    output logic [lpw_pkg::RecPtrW:0] live_count_o,
    output logic [lpw_pkg::RecPtrW:0] free_count_o,
    output logic [lpw_pkg::NumEvents-1:0] events_o,
    // walker view read, cancel pending set and the record writes it forwards
    input logic walker_re_i,
    input logic [lpw_pkg::RecPtrW-1:0] walker_raddr_i,
    output lpw_pkg::walker_entry_t walker_entry_o,
    output logic [7:0] walker_word_o,
    output logic walker_hold_o,
    input lpw_pkg::walker_set_t walker_set_i,
    output lpw_pkg::walker_write_t walker_write_o,
    output logic [1:0] walker_key_valid_o,
    output logic [1:0][lpw_pkg::SessionW+lpw_pkg::TokenW-1:0] walker_key_o
);

  import lpw_pkg::*;
  import lpw_otab_pkg::*;

  localparam int unsigned PtrW = $clog2(NumRecords);
  localparam int unsigned BucketW = $clog2(IdxBuckets);
  // One record read port copy per 1,024 records, at most 16
  localparam int unsigned ReadGroups = (NumRecords >= 16384) ? 16 :
                                       (NumRecords >= 2048) ? NumRecords / 1024 : 1;
  localparam int unsigned GroupW = $clog2(ReadGroups);

  // DECODE
  logic order_in;
  logic report_in;
  info_t info_in;
  logic [31:0] hash_order;
  logic [31:0] hash_report;
  logic [IdxBucketW-1:0] bucket0_in;
  logic [IdxBucketW-1:0] bucket1_in;
  op_t op_in;

  assign order_in = op_valid_i && (op_i.op_class == OP_ORDER);
  assign report_in = rpt_valid_i && (rpt_i.op_class != OP_ORDER);

  assign op_in = report_in ? rpt_i : op_i;

  always_comb begin
    info_in            = '0;
    info_in.report     = report_in;
    info_in.kind       = op_in.kind;
    info_in.port       = op_in.port;
    info_in.session    = op_in.hdr.session[SessionW-1:0];
    info_in.token      = op_in.hdr.token;
    info_in.side       = op_in.hdr.side;
    info_in.order_type = op_in.hdr.order_type[2:0];
    info_in.instrument = op_in.hdr.instrument;
    info_in.qty        = op_in.hdr.quantity;
    info_in.held       = replace_held_i && (op_in.kind == KIND_REPLACE) && !report_in;
    info_in.bucket0    = bucket0_in;
    info_in.bucket1    = bucket1_in;
    if (order_in) begin
      info_in.valid = (op_in.framing_reason == RSN_ACCEPT) && (op_in.kind != KIND_INVALID);
    end else if (report_in) begin
      info_in.valid = 1'b1;
      if (op_in.op_class == OP_RELEASE) begin
        case (op_in.kind)
          KIND_NEW: info_in.action = ACT_END;
          KIND_REPLACE: info_in.action = ACT_SETTLE_OLD;
          KIND_CANCEL: info_in.action = ACT_CLEAR_CANCEL;
          default: info_in.action = ACT_NONE;
        endcase
      end else begin
        case (op_in.rpt_type)
          RPT_FILL: info_in.action = ACT_FILL;
          RPT_CANCEL_ACK: info_in.action = ACT_CANCEL_ACK;
          RPT_UNSOL_CANCEL: info_in.action = ACT_END;
          RPT_REPLACE_ACK: info_in.action = ACT_SETTLE_NEW;
          RPT_EXCH_REJECT: begin
            case (op_in.rejected_type)
              MSG_NEW: info_in.action = ACT_END;
              MSG_REPLACE: info_in.action = ACT_SETTLE_OLD;
              MSG_CANCEL: info_in.action = ACT_CLEAR_CANCEL;
              default: info_in.action = ACT_NONE;
            endcase
          end
          default: info_in.action = ACT_NONE;
        endcase
      end
    end
  end

  // Each input is hashed on its own and only the buckets are selected, so the
  // valid of a report selects 24 bits rather than the whole op.
  always_comb begin
    hash_order  = token_hash(op_i.hdr.token, op_i.hdr.session[SessionW-1:0]);
    hash_report = token_hash(rpt_i.hdr.token, rpt_i.hdr.session[SessionW-1:0]);
    if (rpt_valid_i) begin
      bucket0_in = hash_report[11:0] & 12'(IdxBuckets - 1);
      bucket1_in = hash_report[27:16] & 12'(IdxBuckets - 1);
    end else begin
      bucket0_in = hash_order[11:0] & 12'(IdxBuckets - 1);
      bucket1_in = hash_order[27:16] & 12'(IdxBuckets - 1);
    end
  end

  // PIPELINE REGISTERS
  // Stage s holds the op granted s cycles ago, so orders and reports alternate
  // along the pipeline and every op is older than the ops at lower stages.
  info_t [LastStage:2] info_q;
  view_t view_q[2:LastStage];
  logic [1:0][Slots-1:0] occ_q[3:LastStage];
  mod_t [LastStage:7] mod_q;  // decided effects of the reports, from lpw_otab_report
  logic captured_q[2:3];  // view came from a write, not the RAMs
  logic from_ram_q[4:5];  // the record comes from the RAM at stage 5
  logic [8:5] cfg_ok_q;  // order passed the session configuration check
  write_t write_q;  // stage 10
  write_t write_prev_q;

  write_t wr;  // the write landing in this cycle
  logic [PtrW-1:0] alloc_ptr;
  logic alloc_tag;
  walker_set_t set_prev_q;  // walker set of the previous cycle

  always_comb begin
    wr = write_q;
    if (write_q.alloc) begin
      wr.ptr = '0;
      wr.ptr[PtrW-1:0] = alloc_ptr;
      wr.wbit = alloc_tag;
    end
  end

  // STAGE 1 INDEX READ
  // Every op reads the index, so the read enable is the plain op valid.
  logic                                 idx_re;
  logic  [1:0][Slots-1:0]               idx_valid;
  logic  [1:0][Slots-1:0]               idx_match;
  logic  [1:0][Slots-1:0][ RecPtrW-1:0] idx_ptr;
  logic  [1:0][Slots-1:0][AccountW-1:0] idx_account;
  view_t                                view_in;
  logic                                 captured_in;

  assign idx_re = op_valid_i || rpt_valid_i;

  always_comb begin
    view_in     = '0;
    view_in     = forward_all(view_in, wr, walker_set_i, info_key(info_in));
    captured_in = wr.valid && (rec_key(wr.rec) == info_key(info_in));
  end

  lpw_token_index #(
      .IdxBuckets(IdxBuckets)
  ) u_index (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_i     (init_i),
      .init_addr_i(init_addr_i),
      .re_i       (idx_re),
      .bucket0_i  (info_in.bucket0[BucketW-1:0]),
      .bucket1_i  (info_in.bucket1[BucketW-1:0]),
      .valid_o    (idx_valid),
      .match_o    (idx_match),
      .ptr_o      (idx_ptr),
      .account_o  (idx_account),
      .key_q_i    (info_key(info_q[2])),
      .we_i       (wr.valid && wr.idx_we),
      .wtable_i   (wr.loc.sub),
      .wbucket_i  (wr.loc.bucket[BucketW-1:0]),
      .wslot_i    (wr.loc.slot),
      .wvalid_i   (wr.idx_valid),
      .wkey_i     (rec_key(wr.rec)),
      .wptr_i     (wr.ptr),
      .waccount_i (wr.rec.account)
  );

  // STAGE 2 KEY COMPARE
  // The slot compares are registered here and the hit is selected in stage 3,
  // because compare, select and the fanout of the pointer to every record
  // macro do not fit one cycle. Only views captured from a write are carried.
  // Each read group of the record RAM gets its own compares, masked by the
  // group of the slot's pointer, so its address is selected from registers of
  // its own and drives only its own macros.
  logic  [           1:0][Slots-1:0]               match_q;
  logic  [ReadGroups-1:0][      1:0][   Slots-1:0] group_match_q;
  logic  [ReadGroups-1:0][      1:0][   Slots-1:0] group_match;
  logic  [           1:0][Slots-1:0][ RecPtrW-1:0] slot_ptr_q;
  logic  [           1:0][Slots-1:0][AccountW-1:0] slot_account_q;
  view_t                                           view2_next;
  logic                                            captured2_next;
  logic  [           1:0][Slots-1:0]               occ2_next;

  always_comb begin
    for (int g = 0; g < ReadGroups; g++) begin
      for (int t = 0; t < 2; t++) begin
        for (int s = 0; s < Slots; s++) begin
          group_match[g][t][s] = idx_match[t][s] &&
                                 ((32'(idx_ptr[t][s][PtrW-1:0]) >> (PtrW - GroupW)) == g);
        end
      end
    end
  end

  always_comb begin
    view2_next = forward_all(view_q[2], wr, walker_set_i, info_key(info_q[2]));
    captured2_next = captured_q[2] || (wr.valid && (rec_key(wr.rec) == info_key(info_q[2])));
    occ2_next =
        occupancy_update(occupancy_update(idx_valid, write_prev_q, info_q[2]), wr, info_q[2]);
  end

  // STAGE 3 HIT SELECT AND RECORD READ
  logic index_hit;
  view_t index_view;
  view_t view3;
  view_t view3_next;
  logic rec_wanted;  // the op needs the record, if its key is in the index
  logic rec_re;
  logic from_ram4_next;
  logic [ReadGroups-1:0] group_re;
  logic [ReadGroups-1:0][PtrW-1:0] group_raddr;

  always_comb begin
    index_hit  = |match_q;
    index_view = '0;
    for (int t = 0; t < 2; t++) begin
      for (int s = 0; s < Slots; s++) begin
        if (match_q[t][s]) begin
          index_view.hit         = 1'b1;
          index_view.ptr         = slot_ptr_q[t][s];
          index_view.rec.account = slot_account_q[t][s];
          index_view.loc.sub     = 1'(t);
          index_view.loc.bucket  = (t == 0) ? info_q[3].bucket0 : info_q[3].bucket1;
          index_view.loc.slot    = IdxSlotW'(s);
        end
      end
    end
    view3 = captured_q[3] ? view_q[3] : index_view;
    view3_next = forward_all(view3, wr, walker_set_i, info_key(info_q[3]));

    // A captured view already holds the newest record, so only hits that no
    // write has touched read the RAM.
    rec_wanted = info_q[3].valid && !captured_q[3] &&
                 (info_q[3].report || (info_q[3].kind != KIND_NEW));
    rec_re = rec_wanted && index_hit;
    from_ram4_next = rec_re && !(wr.valid && (rec_key(wr.rec) == info_key(info_q[3])));
  end

  always_comb begin
    for (int g = 0; g < ReadGroups; g++) begin
      group_re[g]    = rec_wanted && (|group_match_q[g]);
      group_raddr[g] = '0;
      for (int t = 0; t < 2; t++) begin
        for (int s = 0; s < Slots; s++) begin
          if (group_match_q[g][t][s]) begin
            group_raddr[g] = group_raddr[g] | slot_ptr_q[t][s][PtrW-1:0];
          end
        end
      end
    end
  end

  // STAGES 4 AND 5 RECORD DATA
  // The record read issued in stage 3 returns in stage 5. A write of the key
  // landing in stage 4 replaces it, as one in stage 3 did.
  order_record_t rec_rdata;
  view_t         view5;
  view_t         view_next                                       [4:LastStage-1];
  logic          from_ram5_next;

  logic          rec_wbit;
  walker_set_t   set_prev2_q;  // walker set of two cycles before

  // The record RAM misses the walker sets that land in the cycle of the read
  // and in its row stage, so stage 5 applies both.
  always_comb begin
    view5 = view_q[5];
    if (from_ram_q[5]) begin
      view5.rec  = rec_rdata;
      view5.wbit = rec_wbit;
      view5      = apply_set(apply_set(view5, set_prev2_q), set_prev_q);
    end
    // A report decides on its stage 5 view, so only later frees count
    view5.freed = 1'b0;
    for (int s = 4; s < LastStage; s++) begin
      view_next[s] =
          forward_all((s == 5) ? view5 : view_q[s], wr, walker_set_i, info_key(info_q[s]));
    end
    from_ram5_next = from_ram_q[4] && !(wr.valid && (rec_key(wr.rec) == info_key(info_q[4])));
  end

  // ORDER VIEWS
  // The core gets early views. The order granted two cycles before is still
  // undecided, so a new order there with the same key is shown as live. The
  // stage 4 view has the account from the index but no record yet, so the
  // position follows from the record in stage 5.
  // A new order that failed the session configuration check is never
  // accepted and leaves the core's account settled, so it is left out. Shown
  // as live, it would hide the free of an older record of the key from a
  // cancel or replace that took that record's account at stage 4.
  view_t view_early;  // stage 4
  view_t view_mid;  // stage 6

  always_comb begin
    logic [KeyW-1:0] key4;
    logic [KeyW-1:0] key6;
    key4 = info_key(info_q[4]);
    key6 = info_key(info_q[6]);

    view_early = forward_all(view_q[4], wr, walker_set_i, key4);
    view_early = apply_mod(view_early, mod_q[9], info_key(info_q[9]) == key4);
    view_early = apply_mod(view_early, mod_q[7], info_key(info_q[7]) == key4);
    for (int s = 8; s >= 6; s -= 2) begin
      if (!view_early.hit && info_q[s].valid && cfg_ok_q[s] && (info_q[s].kind == KIND_NEW) &&
          (info_key(
              info_q[s]
          ) == key4)) begin
        view_early.hit = 1'b1;
        view_early.rec = '0;
      end
    end

    view_mid = forward_all(view_q[6], wr, walker_set_i, key6);
    view_mid = apply_mod(view_mid, mod_q[9], info_key(info_q[9]) == key6);
    view_mid = apply_mod(view_mid, mod_q[7], info_key(info_q[7]) == key6);
    if (!view_mid.hit && info_q[8].valid && cfg_ok_q[8] && (info_q[8].kind == KIND_NEW) && (info_key(
            info_q[8]
        ) == key6)) begin
      view_mid.hit            = 1'b1;
      view_mid.rec            = '0;
      view_mid.rec.state      = REC_LIVE;
      view_mid.rec.owner      = info_q[8].port;
      view_mid.rec.session    = info_q[8].session;
      view_mid.rec.token      = info_q[8].token;
      view_mid.rec.instrument = info_q[8].instrument;
      view_mid.rec.side       = info_q[8].side[0];
      view_mid.rec.order_type = info_q[8].order_type;
      view_mid.rec.qty        = info_q[8].qty;
    end
  end

  assign ord_hit_o          = view_early.hit;
  assign ord_account_o      = view_early.rec.account;
  assign ord_pos_set_o      = view_next[5].rec.pos_set;
  assign ord_pos_way_o      = view_next[5].rec.pos_way;
  assign ord_view_o.hit     = view_mid.hit;
  assign ord_view_o.rec_ptr = view_mid.ptr;
  assign ord_view_o.rec     = view_mid.rec;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 2; s <= LastStage; s++) begin
        info_q[s] <= '0;
      end
      captured_q[2] <= 1'b0;
      captured_q[3] <= 1'b0;
      from_ram_q[4] <= 1'b0;
      from_ram_q[5] <= 1'b0;
      cfg_ok_q      <= '0;
      write_prev_q  <= '0;
      set_prev_q    <= '0;
      set_prev2_q   <= '0;
    end else begin
      info_q[2] <= init_i ? '0 : info_in;
      for (int s = 3; s <= LastStage; s++) begin
        info_q[s] <= info_q[s-1];
      end
      captured_q[2] <= captured_in;
      captured_q[3] <= captured2_next;
      from_ram_q[4] <= from_ram4_next;
      from_ram_q[5] <= from_ram5_next;
      cfg_ok_q      <= {cfg_ok_q[7:5], ord_cfg_ok_i};

      write_prev_q  <= wr;
      set_prev_q    <= walker_set_i;
      set_prev2_q   <= set_prev_q;
    end
  end

  // Data registers carry no control meaning until the matching valid bit is set
  always_ff @(posedge clk_i) begin
    view_q[2] <= view_in;
    view_q[3] <= view2_next;
    view_q[4] <= view3_next;
    occ_q[3]  <= occ2_next;
    for (int s = 3; s < LastStage; s++) begin
      occ_q[s+1] <= occupancy_update(occ_q[s], wr, info_q[s]);
    end
    for (int s = 4; s < LastStage; s++) begin
      view_q[s+1] <= view_next[s];
    end
    match_q        <= idx_match;
    group_match_q  <= group_match;
    slot_ptr_q     <= idx_ptr;
    slot_account_q <= idx_account;
  end

  // REPORT DECISION
  lpw_otab_report u_report (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .info_i            (info_q),
      .view5_i           (view5),
      .view5_next_i      (view_next[5]),
      .view6_i           (view_q[6]),
      .view8_next_i      (view_next[8]),
      .walker_re_i       (walker_re_i),
      .walker_raddr_i    (walker_raddr_i),
      .walker_set_i      (walker_set_i),
      .ord_commit_valid_i(ord_commit_valid_i),
      .ord_commit_i      (ord_commit_i),
      .mod_o             (mod_q),
      .rpt_effect_valid_o(rpt_effect_valid_o),
      .rpt_effect_o      (rpt_effect_o),
      .rpt_amount_o      (rpt_amount_o)
  );

  // ORDER DECISION AND WRITE FORMATION
  logic [PtrW:0] free_list_count;

  lpw_otab_decide #(
      .NumRecords(NumRecords)
  ) u_decide (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .info8_i           (info_q[8]),
      .info9_i           (info_q[9]),
      .view8_i           (view_q[8]),
      .view9_i           (view_q[9]),
      .occ8_i            (occ_q[8]),
      .mod9_i            (mod_q[9]),
      .write_i           (wr),
      .walker_set_i      (walker_set_i),
      .free_count_i      (free_list_count),
      .reason_o          (ord_struct_reason_o),
      .ord_commit_valid_i(ord_commit_valid_i),
      .ord_commit_i      (ord_commit_i),
      .write_o           (write_q)
  );

  // RECORD STORE
  lpw_record_store #(
      .NumRecords(NumRecords),
      .ReadGroups(ReadGroups)
  ) u_records (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_i         (init_i),
      .init_addr_i    (init_addr_i),
      .re_i           (group_re),
      .raddr_i        (group_raddr),
      .rdata_o        (rec_rdata),
      .walker_bit_o   (rec_wbit),
      .we_i           (wr.valid),
      .waddr_i        (wr.ptr[PtrW-1:0]),
      .wdata_i        (wr.rec),
      .walker_bit_i   (wr.wbit),
      .walker_re_i    (walker_re_i),
      .walker_raddr_i (walker_raddr_i[PtrW-1:0]),
      .walker_entry_o (walker_entry_o),
      .walker_word_o  (walker_word_o),
      .walker_hold_o  (walker_hold_o),
      .walker_set_i   (walker_set_i),
      .tbl_req_valid_i(tbl_req_valid_i),
      .tbl_req_i      (tbl_req_i),
      .tbl_rsp_valid_o(tbl_rsp_valid_o),
      .tbl_rsp_o      (tbl_rsp_o)
  );

  // FREE LIST

  lpw_free_list #(
      .NumRecords(NumRecords)
  ) u_free_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (write_q.valid && write_q.alloc),
      .alloc_ptr_o (alloc_ptr),
      .alloc_tag_o (alloc_tag),
      .free_i      (write_q.valid && write_q.release_ptr),
      .free_ptr_i  (write_q.ptr[PtrW-1:0]),
      .free_tag_i  (write_q.wbit),
      .free_count_o(free_list_count)
  );

  always_comb begin
    free_count_o = '0;
    free_count_o[PtrW:0] = free_list_count;
    live_count_o = (RecPtrW + 1)'(NumRecords) - free_count_o;
  end

  // WALKER
  always_comb begin
    walker_write_o = '0;
    walker_write_o.valid = wr.valid;
    walker_write_o.alloc = wr.alloc;
    walker_write_o.ptr = wr.ptr;
    walker_write_o.live = (wr.rec.state == REC_LIVE);
    walker_write_o.order_bit = wr.rec.cancel_pending ^ wr.wbit;
    walker_write_o.cancel_cleared = info_q[LastStage].report && mod_q[LastStage].clear_cancel &&
                                    (wr.rec.state == REC_LIVE);
    walker_write_o.session = wr.rec.session;
    walker_write_o.account = wr.rec.account;
    walker_write_o.token = wr.rec.token;
    walker_key_valid_o = {info_q[9].valid, info_q[8].valid};
    walker_key_o = {info_key(info_q[9]), info_key(info_q[8])};
  end

  // EVENTS
  always_comb begin
    events_o = '0;
    if (info_q[LastStage].valid && info_q[LastStage].report) begin
      events_o[EVT_UNKNOWN_TOKEN] = !mod_q[LastStage].live;
      events_o[EVT_UNEXPECTED] = mod_q[LastStage].unexpected || mod_q[LastStage].unexpected_cancel;
      events_o[EVT_OVERFILL] = mod_q[LastStage].overfill;
      events_o[EVT_ORDER_END] = write_q.valid && write_q.release_ptr;
    end
  end

  // UNUSED INPUTS
  // The pipeline takes the header fields of an op only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{hash_order[31:28], hash_order[15:12], hash_report[31:28],
                           hash_report[15:12], op_in.hold,
                           op_in.bank, op_in.kill_global, op_in.kill_session, op_in.pre};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `LPW_ASSERT_STATIC(RecordsFitPointer_A, PtrW <= RecPtrW)
  `LPW_ASSERT_STATIC(BucketsFitIndex_A, BucketW <= IdxBucketW)
  `LPW_ASSERT(OneOpPerCycle_A, !(order_in && report_in))
  `LPW_ASSERT_IMPL(OrderInOddCycle_A, order_in, phase_i)
  `LPW_ASSERT_IMPL(ReportInEvenCycle_A, report_in, !phase_i)
  `LPW_ASSERT_IMPL(OrderWriteEven_A, write_q.valid && !info_q[LastStage].report, !phase_i)
  `LPW_ASSERT_IMPL(ReportWriteOdd_A, write_q.valid && info_q[LastStage].report, phase_i)
  `LPW_ASSERT(GroupReadIsHitRead_A, (|group_re) == rec_re)
  `LPW_ASSERT_IMPL(RecordMatchesIndex_A, from_ram_q[5], (rec_rdata.state != REC_FREE) && (rec_key(
                   rec_rdata) == info_key(info_q[5])))
  `LPW_ASSERT_IMPL(FreeByReport_A, write_q.valid && write_q.release_ptr,
                   info_q[LastStage].report && (write_q.rec.state == REC_FREE))
  `LPW_COVER(FreeAndReuse_C, write_q.valid && write_q.release_ptr && (free_list_count == '0))

endmodule
