// Order decision of the order table and the write of every op.
`include "lpw_assert.svh"

module lpw_otab_decide #(
    parameter  int unsigned NumRecords = lpw_pkg::NumRecords,
    localparam int unsigned PtrW       = $clog2(NumRecords)
) (
    input logic clk_i,
    input logic rst_ni,
    input lpw_otab_pkg::info_t info8_i,
    input lpw_otab_pkg::info_t info9_i,
    input lpw_otab_pkg::view_t view8_i,
    input lpw_otab_pkg::view_t view9_i,
    input logic [1:0][lpw_pkg::IdxSlots-1:0] occ8_i,
    input lpw_otab_pkg::mod_t mod9_i,
    input lpw_otab_pkg::write_t write_i,  // the write landing in this cycle
    input lpw_pkg::walker_set_t walker_set_i,
    input logic [PtrW:0] free_count_i,
    output lpw_pkg::reason_e reason_o,  // stage 8
    input logic ord_commit_valid_i,
    input lpw_pkg::otab_commit_t ord_commit_i,
    output lpw_otab_pkg::write_t write_o  // stage 10
);

  import lpw_pkg::*;
  import lpw_otab_pkg::*;

  reason_e  reason_q;  // stage 9
  idx_loc_t insert_loc_q;  // stage 9
  write_t   write_q;

  // STAGE 8 ORDER DECISION
  reason_e  reason_next;
  idx_loc_t insert_loc_next;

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

    info = info8_i;
    key = info_key(info);
    base = forward_all(view8_i, write_i, walker_set_i, key);
    base = apply_mod(base, mod9_i, info_key(info9_i) == key);

    occ = occupancy_update(occ8_i, write_i, info);
    report_loc = (write_i.valid && (rec_key(write_i.rec) == info_key(info9_i))) ? write_i.loc :
        view9_i.loc;
    if (mod9_i.live && mod9_i.free) begin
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

    records_left = (mod9_i.live && mod9_i.free) ||
                   (free_count_i > ((write_i.valid && write_i.alloc) ? (PtrW + 1)'(1) : '0));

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
          else if ((info.side[0] != base.rec.side) || (info.instrument != base.rec.instrument)) begin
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

  assign reason_o = reason_next;

  // STAGE 9 WRITE FORMATION
  write_t write_next;
  logic   stage9_hit;

  always_comb begin
    view_t base;
    info_t info;
    logic  accept;

    info = info9_i;
    base = forward_all(view9_i, write_i, walker_set_i, info_key(info));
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

    if (info.valid && info.report && mod9_i.live) begin
      write_next.valid = 1'b1;
      write_next.rec   = apply_mod(base, mod9_i, 1'b1).rec;
      if (mod9_i.free) begin
        write_next.idx_we = 1'b1;
        write_next.idx_valid = 1'b0;
        write_next.release_ptr = 1'b1;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= write_next;
    end
  end

  always_ff @(posedge clk_i) begin
    reason_q     <= reason_next;
    insert_loc_q <= insert_loc_next;
  end

  assign write_o = write_q;

  // UNUSED INPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{info8_i, info9_i, view8_i, view9_i, mod9_i, write_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `LPW_ASSERT_IMPL(CommitInOrderSlot_A, ord_commit_valid_i, !info9_i.report)
  `LPW_ASSERT_IMPL(AcceptOnlyWithoutTableReason_A,
                   ord_commit_valid_i && ord_commit_i.accept && info9_i.valid,
                   reason_q == RSN_ACCEPT)
  `LPW_ASSERT_IMPL(AcceptKindMatches_A, ord_commit_valid_i && ord_commit_i.accept,
                   !info9_i.valid || (ord_commit_i.kind == info9_i.kind))
  `LPW_ASSERT_IMPL(ReportWriteOnLive_A, info9_i.valid && info9_i.report && mod9_i.live, stage9_hit)
  `LPW_ASSERT_IMPL(RecordAfterInsert_A, write_q.valid && write_q.alloc, write_q.idx_we)
  `LPW_ASSERT_KNOWN(WriteKnown_A, write_q.valid)

endmodule
