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

  localparam int unsigned PtrW = $clog2(NumRecords);
  localparam int unsigned BucketW = $clog2(IdxBuckets);
  localparam int unsigned KeyW = SessionW + TokenW;
  localparam int unsigned Slots = IdxSlots;
  localparam int unsigned LastStage = 10;  // record, index and walker writes

  // TYPES
  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_FILL,
    ACT_END,
    ACT_CANCEL_ACK,
    ACT_SETTLE_NEW,
    ACT_SETTLE_OLD,
    ACT_CLEAR_CANCEL
  } action_e;

  typedef struct packed {
    logic sub;
    logic [IdxBucketW-1:0] bucket;
    logic [IdxSlotW-1:0] slot;
  } idx_loc_t;

  typedef struct packed {
    logic valid;  // op takes part in the table
    logic report;  // report or release
    msg_kind_e kind;
    action_e action;
    logic held;  // replace of a key whose report is held
    logic [PortW-1:0] port;
    logic [SessionW-1:0] session;
    logic [TokenW-1:0] token;
    logic [7:0] side;
    logic [2:0] order_type;
    logic [InstIdW-1:0] instrument;
    logic [QtyW-1:0] qty;  // order quantity or fill quantity
    logic [IdxBucketW-1:0] bucket0;
    logic [IdxBucketW-1:0] bucket1;
  } info_t;

  typedef struct packed {
    logic hit;  // record live or closed
    logic freed;  // a free of the key was forwarded since the report decided
    logic [RecPtrW-1:0] ptr;
    idx_loc_t loc;
    logic wbit;  // walker bit of the record's cancel pending pair
    order_record_t rec;
  } view_t;

  // Decided effect of a report on its record
  typedef struct packed {
    logic live;  // record found
    logic closes;
    logic settle_new;
    logic settle_old;
    logic clear_cancel;
    logic unexpected;
    logic unexpected_cancel;
    logic overfill;
    logic free;  // exact from stage 9 on, a guess before
    logic [QtyW-1:0] filled;
  } mod_t;

  typedef struct packed {
    logic valid;
    logic alloc;  // new order, pointer taken from the free list at the write
    logic release_ptr;  // order ends, pointer returns to the free list
    logic idx_we;
    logic idx_valid;
    idx_loc_t loc;
    logic [RecPtrW-1:0] ptr;
    logic wbit;
    order_record_t rec;
  } write_t;

  // Low halves of the two reservation differences, formed on the raw record
  typedef struct packed {
    logic [31:0] ack_low;  // current minus new
    logic ack_borrow;
    logic [31:0] reject_low;  // new minus current
    logic reject_borrow;
  } credit_low_t;

  // Report arithmetic carried from the first to the second decision cycle
  typedef struct packed {
    logic live;
    logic closed;
    logic pending;
    logic [QtyW-1:0] fill_qty;
    logic [QtyW-1:0] filled;
    logic [QtyW-1:0] leaves;
    logic [QtyW-1:0] leaves_max;  // filled plus leaves
    logic [QtyW:0] fill_sum;
    logic [QtyW-1:0] leaves_new;
    logic [QtyW-1:0] leaves_old;
    logic ends_new;
    logic ends_old;
    logic [WordW-2:0] n_cur;
    logic [WordW-2:0] n_new;
    credit_low_t credit_low;
    logic [AccountW-1:0] account;
    logic [PosSetW-1:0] pos_set;
    logic [PosWayW-1:0] pos_way;
    logic side;
  } calc_t;


  // FUNCTIONS
  // The helpers take whole structs and read a few fields of each
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KeyW-1:0] info_key(info_t info);
    return {info.session, info.token};
  endfunction

  function automatic logic [KeyW-1:0] rec_key(order_record_t rec);
    return {rec.session, rec.token};
  endfunction

  // Newest record of a key once the write in flight has landed
  function automatic view_t forward_write(view_t view, write_t write, logic [KeyW-1:0] key);
    view_t result;
    result = view;
    if (write.valid && (rec_key(write.rec) == key)) begin
      result.hit   = (write.rec.state != REC_FREE);
      result.freed = view.freed || (write.rec.state == REC_FREE);
      result.ptr   = write.ptr;
      result.loc   = write.loc;
      result.wbit  = write.wbit;
      result.rec   = write.rec;
    end
    return result;
  endfunction

  // A walker set lands after the record write of the same cycle
  function automatic view_t apply_set(view_t view, walker_set_t set);
    view_t result;
    result = view;
    if (set.valid && view.hit && (view.ptr == set.ptr)) begin
      result.rec.cancel_pending = 1'b1;
      result.wbit = set.word[set.ptr[2:0]];
    end
    return result;
  endfunction

  function automatic view_t forward_all(view_t view, write_t write, walker_set_t set,
                                        logic [KeyW-1:0] key);
    return apply_set(forward_write(view, write, key), set);
  endfunction

  function automatic view_t apply_mod(view_t view, mod_t mod, logic match);
    view_t result;
    result = view;
    if (match && mod.live) begin
      result.rec.filled = mod.filled;
      if (mod.settle_new) begin
        result.rec.qty = result.rec.new_qty;
        result.rec.notional_res = result.rec.new_notional_res;
        result.rec.replace_pending = 1'b0;
      end
      if (mod.settle_old) begin
        result.rec.replace_pending = 1'b0;
      end
      if (mod.clear_cancel) begin
        result.rec.cancel_pending = 1'b0;
      end
      if (mod.closes) begin
        result.rec.state = REC_ENDING;
        result.rec.qty = mod.filled;
        result.rec.notional_res = '0;
        result.rec.new_qty = mod.filled;
        result.rec.new_notional_res = '0;
      end
      if (mod.free) begin
        result.rec.state = REC_FREE;
        result.hit = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic logic [1:0][Slots-1:0] occupancy_update(logic [1:0][Slots-1:0] occ,
                                                             write_t write, info_t info);
    logic [1:0][Slots-1:0] result;
    result = occ;
    if (write.valid && write.idx_we) begin
      if (!write.loc.sub && (write.loc.bucket == info.bucket0)) begin
        result[0][write.loc.slot] = write.idx_valid;
      end
      if (write.loc.sub && (write.loc.bucket == info.bucket1)) begin
        result[1][write.loc.slot] = write.idx_valid;
      end
    end
    return result;
  endfunction

  function automatic logic [3:0] count_ones(logic [Slots-1:0] bits);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < Slots; i++) begin
      count = count + 4'(bits[i]);
    end
    return count;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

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
  info_t info_q[2:LastStage];
  view_t view_q[2:LastStage];
  logic [1:0][Slots-1:0] occ_q[3:LastStage];
  mod_t mod_q[7:LastStage];
  mod_t mod_seen;  // stage 6 free guess after the walker reads and sets
  logic captured_q[2:3];  // view came from a write, not the RAMs
  logic from_ram_q[4:5];  // the record comes from the RAM at stage 5
  calc_t calc_q;
  reason_e reason_q;  // stage 9
  idx_loc_t insert_loc_q;  // stage 9
  write_t write_q;  // stage 10
  rpt_effect_t effect_q;
  logic effect_valid_q;
  rpt_amount_t amount_q;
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
  logic  [1:0][Slots-1:0]               match_q;
  logic  [1:0][Slots-1:0][ RecPtrW-1:0] slot_ptr_q;
  logic  [1:0][Slots-1:0][AccountW-1:0] slot_account_q;
  view_t                                view2_next;
  logic                                 captured2_next;
  logic  [1:0][Slots-1:0]               occ2_next;

  always_comb begin
    view2_next = forward_all(view_q[2], wr, walker_set_i, info_key(info_q[2]));
    captured2_next = captured_q[2] || (wr.valid && (rec_key(wr.rec) == info_key(info_q[2])));
    occ2_next =
        occupancy_update(occupancy_update(idx_valid, write_prev_q, info_q[2]), wr, info_q[2]);
  end

  // STAGE 3 HIT SELECT AND RECORD READ
  logic  index_hit;
  view_t index_view;
  view_t view3;
  view_t view3_next;
  logic  rec_re;
  logic  from_ram4_next;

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
    rec_re = info_q[3].valid && !captured_q[3] && index_hit &&
             (info_q[3].report || (info_q[3].kind != KIND_NEW));
    from_ram4_next = rec_re && !(wr.valid && (rec_key(wr.rec) == info_key(info_q[3])));
  end

  // STAGE 6 FREE GUESS AND WALKER SETS
  // The walker leaves alone only the keys in stages 8 and 9, so its set can
  // land on the record of a report in stages 6 to 8, after the report guessed
  // a free without it. A set lands two cycles after its walker-view read, so in
  // stage 6 every set that can still reach the record is landing or has been
  // read. The guess is dropped there when one of them names the record.
  logic               walker_read_q;
  logic [RecPtrW-1:0] walker_raddr_q;
  mod_t               mod_next;

  always_comb begin
    logic [RecPtrW-1:0] ptr;
    logic named;
    ptr = view_q[6].ptr;
    named = (walker_set_i.valid && (walker_set_i.ptr == ptr)) ||
            (walker_read_q && (walker_raddr_q == ptr)) ||
            (walker_re_i && (walker_raddr_i == ptr));
    mod_seen = mod_next;
    if (named && view_q[6].hit && !mod_next.clear_cancel) begin
      mod_seen.free = 1'b0;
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

  // Low halves of the reservation differences for the report decision
  credit_low_t credit_low_next;
  always_comb begin
    logic [32:0] ack;
    logic [32:0] reject;
    ack = {1'b0, view5.rec.notional_res[31:0]} - {1'b0, view5.rec.new_notional_res[31:0]};
    reject = {1'b0, view5.rec.new_notional_res[31:0]} - {1'b0, view5.rec.notional_res[31:0]};
    credit_low_next.ack_low = ack[31:0];
    credit_low_next.ack_borrow = ack[32];
    credit_low_next.reject_low = reject[31:0];
    credit_low_next.reject_borrow = reject[32];
  end

  // STAGE 5 REPORT DECISION, FIRST CYCLE
  // Orders granted in the three slots before a report are left out of its
  // decision. A replace among them holds the report upstream, and a new order
  // there is not yet visible to it. The order write landing now is from the
  // slot before those three, and it is left out too, so the decision sees the
  // same ops as when the record came a cycle earlier.
  view_t       report_base;
  calc_t       calc_next;
  logic        cancel_guess;
  logic        cancel_guess_q;
  rpt_effect_t effect_next;

  always_comb begin
    logic [KeyW-1:0] key;
    logic [QtyW:0] diff_old;
    logic [QtyW:0] diff_new;
    logic use_new;
    logic [QtyW:0] diff_max;

    key = info_key(info_q[5]);
    report_base = view5;
    report_base = apply_mod(report_base, mod_q[9], info_key(info_q[9]) == key);
    report_base = apply_mod(report_base, mod_q[7], info_key(info_q[7]) == key);

    diff_old = {1'b0, report_base.rec.qty} - {1'b0, report_base.rec.filled};
    diff_new = {1'b0, report_base.rec.new_qty} - {1'b0, report_base.rec.filled};
    use_new = report_base.rec.replace_pending && (report_base.rec.new_qty > report_base.rec.qty);
    diff_max = use_new ? diff_new : diff_old;

    calc_next.live = info_q[5].valid && info_q[5].report && report_base.hit;
    calc_next.closed = (report_base.rec.state == REC_ENDING);
    calc_next.pending = report_base.rec.replace_pending;
    calc_next.fill_qty = info_q[5].qty;
    calc_next.filled = report_base.rec.filled;
    calc_next.leaves = diff_max[QtyW] ? '0 : diff_max[QtyW-1:0];
    calc_next.leaves_max = diff_max[QtyW] ? report_base.rec.filled :
                           (use_new ? report_base.rec.new_qty : report_base.rec.qty);
    calc_next.fill_sum = {1'b0, report_base.rec.filled} + {1'b0, info_q[5].qty};
    calc_next.leaves_new = diff_new[QtyW] ? '0 : diff_new[QtyW-1:0];
    calc_next.leaves_old = diff_old[QtyW] ? '0 : diff_old[QtyW-1:0];
    calc_next.ends_new = diff_new[QtyW] || (diff_new == '0);
    calc_next.ends_old = diff_old[QtyW] || (diff_old == '0);
    calc_next.n_cur = report_base.rec.notional_res;
    calc_next.n_new = report_base.rec.new_notional_res;
    calc_next.credit_low = credit_low_next;
    calc_next.account = report_base.rec.account;
    calc_next.pos_set = report_base.rec.pos_set;
    calc_next.pos_way = report_base.rec.pos_way;
    calc_next.side = report_base.rec.side;
  end

  // Whether the record is freed depends on the cancel pending bit, which
  // cancels still in flight can set, so the free decided from this guess
  // assumes they are accepted and serves only the early order views. Stage 8
  // decides it exactly.
  always_comb begin
    logic [KeyW-1:0] key;
    logic cancel_ahead;  // order granted R-3
    logic cancel_next;  // order granted R-1

    key = info_key(info_q[5]);
    cancel_ahead = info_q[8].valid && !info_q[8].report && (info_q[8].kind == KIND_CANCEL) &&
                   (info_key(info_q[8]) == key);
    cancel_next = info_q[6].valid && !info_q[6].report && (info_q[6].kind == KIND_CANCEL) &&
                  (info_key(info_q[6]) == key);

    cancel_guess = view_next[5].rec.cancel_pending;
    if (mod_q[9].live && mod_q[9].clear_cancel && (info_key(info_q[9]) == key)) begin
      cancel_guess = 1'b0;
    end
    if (cancel_ahead) begin
      cancel_guess = 1'b1;
    end
    if (mod_q[7].live && mod_q[7].clear_cancel && (info_key(info_q[7]) == key)) begin
      cancel_guess = 1'b0;
    end
    if (cancel_next) begin
      cancel_guess = 1'b1;
    end
  end

  // The state read of the core needs the record and whether the report moves
  // anything, which is known before its amounts.
  always_comb begin
    logic unexpected;
    case (info_q[5].action)
      ACT_FILL, ACT_END, ACT_CANCEL_ACK: unexpected = 1'b0;
      ACT_SETTLE_NEW, ACT_SETTLE_OLD: unexpected = !calc_next.pending;
      ACT_CLEAR_CANCEL: unexpected = !cancel_guess;
      default: unexpected = 1'b1;
    endcase
    effect_next            = '0;
    effect_next.live       = 1'b1;
    effect_next.unexpected = unexpected;
    effect_next.account    = calc_next.account;
    effect_next.pos_set    = calc_next.pos_set;
    effect_next.pos_way    = calc_next.pos_way;
    effect_next.side       = calc_next.side;
    if (!calc_next.live || calc_next.closed) begin
      effect_next = '0;
    end
  end

  // STAGE 6 REPORT DECISION, SECOND CYCLE
  // High halves of the reservation differences. A pending replace means no
  // settle came in between, so the raw terms of stage 5 hold.
  rpt_amount_t             amount_next;
  logic        [WordW-2:0] credit_res;
  logic        [WordW-2:0] credit_ack;
  logic        [WordW-2:0] credit_reject;

  always_comb begin
    logic [WordW-1:0] ack_full;
    logic [WordW-2:0] reject_full;
    logic new_larger;
    ack_full = {
      {1'b0, calc_q.n_cur[62:32]} - {1'b0, calc_q.n_new[62:32]} - 32'(calc_q.credit_low.ack_borrow),
      calc_q.credit_low.ack_low
    };
    reject_full = {
      calc_q.n_new[62:32] - calc_q.n_cur[62:32] - 31'(calc_q.credit_low.reject_borrow),
      calc_q.credit_low.reject_low
    };
    new_larger = ack_full[WordW-1];
    credit_res = (calc_q.pending && new_larger) ? calc_q.n_new : calc_q.n_cur;
    credit_ack = new_larger ? '0 : ack_full[WordW-2:0];
    credit_reject = new_larger ? reject_full : '0;
  end

  always_comb begin
    logic overfill;
    logic [QtyW-1:0] fill_eff;
    logic replace_left;

    overfill = calc_q.fill_qty > calc_q.leaves;
    fill_eff = overfill ? calc_q.leaves : calc_q.fill_qty;

    mod_next = '0;
    mod_next.live = calc_q.live;
    mod_next.filled = calc_q.filled;
    amount_next = '0;

    case (info_q[6].action)
      ACT_FILL: begin
        mod_next.filled = overfill ? calc_q.leaves_max : calc_q.fill_sum[QtyW-1:0];
        mod_next.overfill = overfill;
        mod_next.closes = calc_q.fill_qty >= calc_q.leaves;
        amount_next.other_dec = fill_eff;
        amount_next.credit_dec = mod_next.closes ? credit_res : '0;
      end
      ACT_END, ACT_CANCEL_ACK: begin
        mod_next.closes = 1'b1;
        mod_next.clear_cancel = (info_q[6].action == ACT_CANCEL_ACK);
        amount_next.own_dec = calc_q.leaves;
        amount_next.credit_dec = credit_res;
      end
      ACT_SETTLE_NEW: begin
        if (calc_q.pending) begin
          mod_next.settle_new = 1'b1;
          mod_next.closes = calc_q.ends_new;
          amount_next.own_dec = calc_q.leaves - (calc_q.ends_new ? '0 : calc_q.leaves_new);
          amount_next.credit_dec = calc_q.ends_new ? credit_res : credit_ack;
        end else begin
          mod_next.unexpected = 1'b1;
        end
      end
      ACT_SETTLE_OLD: begin
        if (calc_q.pending) begin
          mod_next.settle_old = 1'b1;
          mod_next.closes = calc_q.ends_old;
          amount_next.own_dec = calc_q.leaves - (calc_q.ends_old ? '0 : calc_q.leaves_old);
          amount_next.credit_dec = calc_q.ends_old ? credit_res : credit_reject;
        end else begin
          mod_next.unexpected = 1'b1;
        end
      end
      ACT_CLEAR_CANCEL: begin
        mod_next.clear_cancel = 1'b1;
      end
      default: begin
        mod_next.unexpected = 1'b1;
      end
    endcase

    // A closed order stays closed and its answers move nothing
    if (calc_q.closed) begin
      mod_next.closes = 1'b0;
    end
    replace_left = calc_q.pending && !mod_next.settle_new && !mod_next.settle_old;
    mod_next.free = (calc_q.closed || mod_next.closes) && !replace_left &&
                    !(cancel_guess_q && !mod_next.clear_cancel);

    amount_next.ends = mod_next.closes;
    amount_next.overfill = mod_next.overfill;
    if (!calc_q.live || calc_q.closed) begin
      amount_next = '0;
    end
    if (!calc_q.live) begin
      mod_next = '0;
    end
  end

  // STAGE 8 REPORT FREE
  // The order of the report's own slot has its verdict now, so the cancel
  // pending bit is exact. The free reaches the order of the next slot at its
  // stage 8 through mod_q[9].
  mod_t mod_exact;

  always_comb begin
    logic present;
    logic cancel_in;
    logic cancel_before;
    logic replace_after;
    logic closed_after;

    // view_next[8] is the stage 8 view with the write of this cycle landed
    present = info_q[8].valid && info_q[8].report && mod_q[8].live && view_next[8].hit &&
              !view_next[8].freed;
    cancel_in = info_q[9].valid && !info_q[9].report && (info_q[9].kind == KIND_CANCEL) &&
                (info_key(info_q[9]) == info_key(info_q[8])) && ord_commit_valid_i &&
        ord_commit_i.accept;
    cancel_before = view_next[8].rec.cancel_pending || cancel_in;
    replace_after = view_next[8].rec.replace_pending && !mod_q[8].settle_new &&
                    !mod_q[8].settle_old;
    closed_after = (view_next[8].rec.state == REC_ENDING) || mod_q[8].closes;

    mod_exact = mod_q[8];
    mod_exact.free = closed_after && !replace_after && !(cancel_before && !mod_q[8].clear_cancel);
    mod_exact.unexpected_cancel = (info_q[8].action == ACT_CLEAR_CANCEL) && !cancel_before;
    if (!present) begin
      mod_exact = '0;
    end
  end

  // ORDER VIEWS
  // The core gets early views. The order granted two cycles before is still
  // undecided, so a new order there with the same key is shown as live. The
  // stage 4 view has the account from the index but no record yet, so the
  // position follows from the record in stage 5.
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
      if (!view_early.hit && info_q[s].valid && (info_q[s].kind == KIND_NEW) && (info_key(
              info_q[s]
          ) == key4)) begin
        view_early.hit = 1'b1;
        view_early.rec = '0;
      end
    end

    view_mid = forward_all(view_q[6], wr, walker_set_i, key6);
    view_mid = apply_mod(view_mid, mod_q[9], info_key(info_q[9]) == key6);
    view_mid = apply_mod(view_mid, mod_q[7], info_key(info_q[7]) == key6);
    if (!view_mid.hit && info_q[8].valid && (info_q[8].kind == KIND_NEW) && (info_key(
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

  // STAGE 8 ORDER DECISION
  logic     [PtrW:0] free_list_count;
  reason_e           reason_next;
  idx_loc_t          insert_loc_next;

  always_comb begin
    logic [KeyW-1:0] key;
    view_t base;
    logic [1:0][Slots-1:0] occ;
    idx_loc_t report_loc;
    logic [3:0] count0;
    logic [3:0] count1;
    logic sub;
    logic full;
    logic records_left;
    info_t info;

    info = info_q[8];
    key = info_key(info);
    base = forward_all(view_q[8], wr, walker_set_i, key);
    base = apply_mod(base, mod_q[9], info_key(info_q[9]) == key);

    occ = occupancy_update(occ_q[8], wr, info);
    report_loc = (wr.valid && (rec_key(wr.rec) == info_key(info_q[9]))) ? wr.loc : view_q[9].loc;
    if (mod_q[9].live && mod_q[9].free) begin
      if (!report_loc.sub && (report_loc.bucket == info.bucket0)) begin
        occ[0][report_loc.slot] = 1'b0;
      end
      if (report_loc.sub && (report_loc.bucket == info.bucket1)) begin
        occ[1][report_loc.slot] = 1'b0;
      end
    end
    count0 = count_ones(occ[0]);
    count1 = count_ones(occ[1]);
    full = (&occ[0]) && (&occ[1]);
    sub = count1 < count0;
    insert_loc_next.sub = sub;
    insert_loc_next.bucket = sub ? info.bucket1 : info.bucket0;
    insert_loc_next.slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!occ[sub][s]) begin
        insert_loc_next.slot = IdxSlotW'(s);
      end
    end

    records_left = (mod_q[9].live && mod_q[9].free) ||
                   (free_list_count > ((wr.valid && wr.alloc) ? (PtrW + 1)'(1) : '0));

    reason_next = RSN_ACCEPT;
    if (info.valid && !info.report) begin
      case (info.kind)
        KIND_NEW: begin
          if (base.hit) reason_next = RSN_DUP_TOKEN;
          else if (full) reason_next = RSN_INDEX_FULL;
          else if (!records_left) reason_next = RSN_RECORDS_FULL;
        end
        KIND_CANCEL: begin
          if (!base.hit) reason_next = RSN_UNKNOWN_TOKEN;
          else if (base.rec.owner != info.port) reason_next = RSN_NOT_OWNER;
          else if (base.rec.cancel_pending) reason_next = RSN_CANCEL_PENDING;
        end
        KIND_REPLACE: begin
          if (!base.hit) reason_next = RSN_UNKNOWN_TOKEN;
          else if (base.rec.owner != info.port) reason_next = RSN_NOT_OWNER;
          else if ((info.side != {7'd0, base.rec.side}) ||
                   (info.instrument != base.rec.instrument)) begin
            reason_next = RSN_REPLACE_MISMATCH;
          end else if (base.rec.replace_pending) reason_next = RSN_REPLACE_PENDING;
          else if (base.rec.cancel_pending) reason_next = RSN_CANCEL_PENDING;
          else if (info.held) reason_next = RSN_REPLACE_HELD;
          else if (info.qty <= base.rec.filled) reason_next = RSN_REPLACE_BELOW_FILLED;
        end
        default: reason_next = RSN_ACCEPT;
      endcase
    end
  end

  assign ord_struct_reason_o = reason_next;

  // STAGE 9 WRITE FORMATION
  write_t write_next;
  logic   stage9_hit;

  always_comb begin
    view_t base;
    info_t info;
    logic  accept;

    info = info_q[9];
    base = forward_all(view_q[9], wr, walker_set_i, info_key(info));
    stage9_hit = base.hit;
    accept = ord_commit_valid_i && ord_commit_i.accept;
    write_next = '0;
    write_next.ptr = base.ptr;
    write_next.loc = base.loc;
    write_next.wbit = base.wbit;
    write_next.rec = base.rec;

    if (info.valid && !info.report && accept) begin
      write_next.valid = 1'b1;
      case (info.kind)
        KIND_NEW: begin
          write_next.alloc = 1'b1;
          write_next.idx_we = 1'b1;
          write_next.idx_valid = 1'b1;
          write_next.loc = insert_loc_q;
          write_next.rec = '0;
          write_next.rec.state = REC_LIVE;
          write_next.rec.owner = info.port;
          write_next.rec.session = info.session;
          write_next.rec.token = info.token;
          write_next.rec.account = ord_commit_i.account;
          write_next.rec.pos_set = ord_commit_i.pos_set;
          write_next.rec.pos_way = ord_commit_i.pos_way;
          write_next.rec.instrument = info.instrument;
          write_next.rec.side = info.side[0];
          write_next.rec.order_type = info.order_type;
          write_next.rec.qty = info.qty;
          write_next.rec.notional_res = ord_commit_i.notional_res;
        end
        KIND_CANCEL: begin
          write_next.rec.cancel_pending = 1'b1;
        end
        default: begin
          write_next.rec.replace_pending = 1'b1;
          write_next.rec.new_qty = info.qty;
          write_next.rec.new_notional_res = ord_commit_i.notional_res;
        end
      endcase
    end

    if (info.valid && info.report && mod_q[9].live) begin
      write_next.valid = 1'b1;
      write_next.rec   = apply_mod(base, mod_q[9], 1'b1).rec;
      if (mod_q[9].free) begin
        write_next.idx_we = 1'b1;
        write_next.idx_valid = 1'b0;
        write_next.release_ptr = 1'b1;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 2; s <= LastStage; s++) begin
        info_q[s] <= '0;
      end
      for (int s = 7; s <= LastStage; s++) begin
        mod_q[s] <= '0;
      end
      captured_q[2]  <= 1'b0;
      captured_q[3]  <= 1'b0;
      from_ram_q[4]  <= 1'b0;
      from_ram_q[5]  <= 1'b0;
      write_q        <= '0;
      write_prev_q   <= '0;
      set_prev_q     <= '0;
      set_prev2_q    <= '0;
      walker_read_q  <= 1'b0;
      effect_valid_q <= 1'b0;
    end else begin
      info_q[2] <= init_i ? '0 : info_in;
      for (int s = 3; s <= LastStage; s++) begin
        info_q[s] <= info_q[s-1];
      end
      captured_q[2]  <= captured_in;
      captured_q[3]  <= captured2_next;
      from_ram_q[4]  <= from_ram4_next;
      from_ram_q[5]  <= from_ram5_next;

      mod_q[7]       <= mod_seen;
      mod_q[8]       <= mod_q[7];
      mod_q[9]       <= mod_exact;
      mod_q[10]      <= mod_q[9];

      write_q        <= write_next;
      write_prev_q   <= wr;
      set_prev_q     <= walker_set_i;
      set_prev2_q    <= set_prev_q;
      walker_read_q  <= walker_re_i;
      effect_valid_q <= info_q[5].valid && info_q[5].report;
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
    slot_ptr_q     <= idx_ptr;
    slot_account_q <= idx_account;
    calc_q         <= calc_next;
    cancel_guess_q <= cancel_guess;
    effect_q       <= effect_next;
    amount_q       <= amount_next;
    reason_q       <= reason_next;
    insert_loc_q   <= insert_loc_next;
    walker_raddr_q <= walker_raddr_i;
  end

  assign rpt_effect_valid_o = effect_valid_q;
  assign rpt_effect_o       = effect_q;
  assign rpt_amount_o       = amount_q;

  // RECORD STORE
  lpw_record_store #(
      .NumRecords(NumRecords)
  ) u_records (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_i         (init_i),
      .init_addr_i    (init_addr_i),
      .re_i           (rec_re),
      .raddr_i        (index_view.ptr[PtrW-1:0]),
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
                           op_in.bank, op_in.kill_global, op_in.kill_session};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `LPW_ASSERT_STATIC(RecordsFitPointer_A, PtrW <= RecPtrW)
  `LPW_ASSERT_STATIC(BucketsFitIndex_A, BucketW <= IdxBucketW)
  `LPW_ASSERT(OneOpPerCycle_A, !(order_in && report_in))
  `LPW_ASSERT_IMPL(OrderInOddCycle_A, order_in, phase_i)
  `LPW_ASSERT_IMPL(ReportInEvenCycle_A, report_in, !phase_i)
  `LPW_ASSERT_IMPL(OrderWriteEven_A, write_q.valid && !info_q[LastStage].report, !phase_i)
  `LPW_ASSERT_IMPL(ReportWriteOdd_A, write_q.valid && info_q[LastStage].report, phase_i)
  `LPW_ASSERT_IMPL(CommitInOrderSlot_A, ord_commit_valid_i, !info_q[9].report)
  `LPW_ASSERT_IMPL(AcceptOnlyWithoutTableReason_A,
                   ord_commit_valid_i && ord_commit_i.accept && info_q[9].valid,
                   reason_q == RSN_ACCEPT)
  `LPW_ASSERT_IMPL(AcceptKindMatches_A, ord_commit_valid_i && ord_commit_i.accept,
                   !info_q[9].valid || (ord_commit_i.kind == info_q[9].kind))
  `LPW_ASSERT_IMPL(RecordMatchesIndex_A, from_ram_q[5], (rec_rdata.state != REC_FREE) && (rec_key(
                   rec_rdata) == info_key(info_q[5])))
  `LPW_ASSERT_IMPL(ReportWriteOnLive_A, info_q[9].valid && info_q[9].report && mod_q[9].live,
                   stage9_hit)
  `LPW_ASSERT_IMPL(RecordAfterInsert_A, write_q.valid && write_q.alloc, write_q.idx_we)
  `LPW_ASSERT_IMPL(FreeByReport_A, write_q.valid && write_q.release_ptr,
                   info_q[LastStage].report && (write_q.rec.state == REC_FREE))
  `LPW_ASSERT_IMPL(GuessedFreeIsFree_A, mod_q[8].free && mod_exact.live, mod_exact.free)
  `LPW_ASSERT_KNOWN(WriteKnown_A, write_q.valid)
  `LPW_COVER(FreeAndReuse_C, write_q.valid && write_q.release_ptr && (free_list_count == '0))

endmodule
