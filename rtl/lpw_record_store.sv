// Order records, the walker view and the cancel pending bits, with record readback.
`include "lpw_assert.svh"

module lpw_record_store #(
    parameter int unsigned NumRecords = lpw_pkg::NumRecords,
    localparam int unsigned PtrW = $clog2(NumRecords),
    localparam int unsigned Copies = lpw_otab_pkg::RecordCopies
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          init_i,
    input  logic                   [      11:0]           init_addr_i,
    // pipeline read, data after the record RAM latency, with a copy for each
    // cluster of macro groups
    input  logic                                          re_i,
    input  logic                   [  PtrW-1:0]           raddr_i,
    input  logic                   [Copies-1:0]           copy_re_i,
    input  logic                   [Copies-1:0][PtrW-1:0] copy_raddr_i,
    input  logic                                          read_next_i,      // a read may follow
    // pointers below fresh_ptr_i have held a record
    input  logic                                          fresh_left_i,
    input  logic                   [  PtrW-1:0]           fresh_ptr_i,
    output lpw_pkg::order_record_t                        rdata_o,          // session reads as 0
    output logic                                          walker_bit_o,
    // record write with the walker bit its cancel pending was formed with
    input  logic                                          we_i,
    input  logic                   [  PtrW-1:0]           waddr_i,
    input  lpw_pkg::order_record_t                        wdata_i,
    input  logic                                          walker_bit_i,
    // walker read, data one cycle later
    input  logic                                          walker_re_i,
    input  logic                   [  PtrW-1:0]           walker_raddr_i,
    output lpw_pkg::walker_entry_t                        walker_entry_o,
    output logic                   [       7:0]           walker_word_o,
    output logic                                          walker_hold_o,
    // cancel pending set by the walker
    input  lpw_pkg::walker_set_t                          walker_set_i,
    // TBL_RECORD readback
    input  logic                                          tbl_req_valid_i,
    input  lpw_pkg::tbl_req_t                             tbl_req_i,
    output logic                                          tbl_rsp_valid_o,
    output lpw_pkg::tbl_rsp_t                             tbl_rsp_o
);

  import lpw_pkg::*;

  localparam int unsigned Banks = WalkerBanks;
  localparam int unsigned BankDepth = NumRecords / Banks;
  localparam int unsigned BankAddrW = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned RecordW = $bits(order_record_t);
  localparam int unsigned StoredW = RecordW - SessionW;
  localparam int unsigned EntryW = $bits(walker_entry_t);
  localparam int unsigned EntryBit = 32 * ((RecordW + 31) / 32);  // readback position of the entry
  localparam int unsigned RecordGroups = lpw_otab_pkg::RecordGroups;
  localparam int unsigned RecordLatency = ram_read_latency(RecordGroups);
  localparam int unsigned BitsLatency = ram_read_latency(1);
  localparam int unsigned ViewLatency = ram_read_latency(Banks);  // bank groups and their select

  // The record RAM keeps no session, which every reader knows from its key
  // or from the walker view, so a row is five macros wide at full size.
  typedef struct packed {
    rec_state_e state;
    logic replace_pending;
    logic cancel_pending;
    logic [PortW-1:0] owner;
    logic [TokenW-1:0] token;
    logic [AccountW-1:0] account;
    logic [PosSetW-1:0] pos_set;
    logic [PosWayW-1:0] pos_way;
    logic [InstIdW-1:0] instrument;
    logic side;
    logic [2:0] order_type;
    logic [QtyW-1:0] qty;
    logic [WordW-2:0] notional_res;
    logic [QtyW-1:0] new_qty;
    logic [WordW-2:0] new_notional_res;
    logic [QtyW-1:0] filled;
  } stored_record_t;

  // The session of the record is left out
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stored_record_t stored_of(order_record_t rec);
    stored_record_t stored;
    stored.state            = rec.state;
    stored.replace_pending  = rec.replace_pending;
    stored.cancel_pending   = rec.cancel_pending;
    stored.owner            = rec.owner;
    stored.token            = rec.token;
    stored.account          = rec.account;
    stored.pos_set          = rec.pos_set;
    stored.pos_way          = rec.pos_way;
    stored.instrument       = rec.instrument;
    stored.side             = rec.side;
    stored.order_type       = rec.order_type;
    stored.qty              = rec.qty;
    stored.notional_res     = rec.notional_res;
    stored.new_qty          = rec.new_qty;
    stored.new_notional_res = rec.new_notional_res;
    stored.filled           = rec.filled;
    return stored;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic order_record_t record_of(stored_record_t stored);
    order_record_t rec;
    rec                  = '0;
    rec.state            = stored.state;
    rec.replace_pending  = stored.replace_pending;
    rec.cancel_pending   = stored.cancel_pending;
    rec.owner            = stored.owner;
    rec.token            = stored.token;
    rec.account          = stored.account;
    rec.pos_set          = stored.pos_set;
    rec.pos_way          = stored.pos_way;
    rec.instrument       = stored.instrument;
    rec.side             = stored.side;
    rec.order_type       = stored.order_type;
    rec.qty              = stored.qty;
    rec.notional_res     = stored.notional_res;
    rec.new_qty          = stored.new_qty;
    rec.new_notional_res = stored.new_notional_res;
    rec.filled           = stored.filled;
    return rec;
  endfunction

  // The cancel pending bit of a record is the XOR of an order bit and a walker
  // bit. The order table writes the order bit with every record write and the
  // walker flips only its own bit, so the two never share a write port.

  logic readback_pending_q;
  logic [PtrW-1:0] readback_ptr_q;
  logic readback_issue;
  logic [RecordLatency+1:1] readback_q;  // readback read in flight
  logic readback_error_q;
  logic readback_used_q;  // the pointer had held a record when it was read
  logic readback_wbit_q;
  logic [RecordLatency:1][2:0] read_sel_q;
  logic bits_re_q;
  logic [PtrW-1:0] bits_raddr_q;
  logic [ViewLatency-1:1][2:0] view_sel_q;  // bank of each view read in flight
  walker_entry_t view_entry_q;  // selected across the banks
  logic [7:0] walker_word_q;
  order_record_t readback_record_q;
  logic [Banks-1:0][EntryW-1:0] view_rdata;
  walker_entry_t view_wdata;
  stored_record_t rec_rdata;
  stored_record_t rec_wdata;
  logic [7:0] bits_order_rdata;
  logic [7:0] bits_walker_rdata;
  logic view_re;
  logic [PtrW-1:0] view_raddr;
  logic readback_view;
  logic bits_walker_rvalid;  // the walker reads with its own timing
  logic [Banks-1:0] view_rvalid;

  // RECORDS
  // Readback takes the read port in a cycle that the pipeline leaves free,
  // chosen a cycle ahead, so the address select of every group copy is
  // controlled by a register.
  logic ram_re;
  logic [PtrW-1:0] ram_raddr;
  logic [Copies-1:0] group_re;
  logic [Copies-1:0][PtrW-1:0] group_raddr;
  logic readback_slot_q;
  logic rec_rvalid;
  logic bits_rvalid;

  assign readback_issue = readback_slot_q;
  assign ram_re = re_i || readback_issue;
  assign ram_raddr = readback_issue ? readback_ptr_q : raddr_i;

  always_comb begin
    for (int c = 0; c < Copies; c++) begin
      group_re[c]    = copy_re_i[c] || readback_issue;
      group_raddr[c] = readback_issue ? readback_ptr_q : copy_raddr_i[c];
    end
  end

  always_comb begin
    rec_wdata = stored_of(wdata_i);
    rec_wdata.cancel_pending = wdata_i.cancel_pending ^ walker_bit_i;
  end

  lpw_ram_1r1w #(
      .Depth      (NumRecords),
      .Width      (StoredW),
      .Pipelined  (1'b1),
      .MacroGroups(RecordGroups),
      .ReadCopies (Copies)
  ) u_records (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (group_re),
      .raddr_i (group_raddr),
      .rdata_o (rec_rdata),
      .rvalid_o(rec_rvalid),
      .we_i    (we_i),
      .waddr_i (waddr_i),
      .wdata_i (rec_wdata)
  );

  // WALKER BITS
  // Two copies, one read with the record and one read by the walker. A word
  // holds the bits of eight pointers, so the sweep clears them with the view.
  logic                 bits_we;
  logic [BankAddrW-1:0] bits_waddr;
  logic [          7:0] bits_wdata;

  always_comb begin
    bits_we    = walker_set_i.valid;
    bits_waddr = BankAddrW'(walker_set_i.ptr[RecPtrW-1:3]);
    bits_wdata = walker_set_i.word;
    if (init_i) begin
      bits_we    = (32'(init_addr_i) < BankDepth);
      bits_waddr = init_addr_i[BankAddrW-1:0];
      bits_wdata = '0;
    end
  end

  // The walker bits of a record read are read one cycle after the record
  // from a registered pointer, so both arrive together.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_re_q <= 1'b0;
    end else begin
      bits_re_q <= ram_re;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_re) begin
      bits_raddr_q <= ram_raddr;
    end
  end

  lpw_ram_1r1w #(
      .Depth      (BankDepth),
      .Width      (8),
      .Pipelined  (1'b1),
      .MacroGroups(1)
  ) u_bits_order (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (bits_re_q),
      .raddr_i (BankAddrW'(bits_raddr_q >> 3)),
      .rdata_o (bits_order_rdata),
      .rvalid_o(bits_rvalid),
      .we_i    (bits_we),
      .waddr_i (bits_waddr),
      .wdata_i (bits_wdata)
  );

  lpw_ram_1r1w #(
      .Depth      (BankDepth),
      .Width      (8),
      .Pipelined  (1'b1),
      .MacroGroups(1)
  ) u_bits_walker (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (walker_re_i),
      .raddr_i (BankAddrW'(walker_raddr_i >> 3)),
      .rdata_o (bits_walker_rdata),
      .rvalid_o(bits_walker_rvalid),
      .we_i    (bits_we),
      .waddr_i (bits_waddr),
      .wdata_i (bits_wdata)
  );

  // The walker's copy takes one more register, so its word arrives with the
  // view entry.
  always_ff @(posedge clk_i) begin
    if (bits_walker_rvalid) begin
      walker_word_q <= bits_walker_rdata;
    end
  end

  always_comb begin
    rdata_o                = record_of(rec_rdata);
    walker_bit_o           = bits_order_rdata[read_sel_q[RecordLatency]];
    rdata_o.cancel_pending = rec_rdata.cancel_pending ^ walker_bit_o;
  end

  assign walker_word_o        = walker_word_q;

  // WALKER VIEW
  // Eight banks of one entry a word, so an entry is written without a read and
  // the sweep clears the view in NumRecords / 8 cycles. Each bank is a macro
  // group and the entry is selected across them in a register of its own.
  // Readback takes the read port in the cycle after its record read, and the
  // walker holds off then.
  assign view_wdata.live      = (wdata_i.state == REC_LIVE);
  assign view_wdata.order_bit = rec_wdata.cancel_pending;
  assign view_wdata.session   = wdata_i.session;
  assign view_wdata.account   = wdata_i.account;
  assign view_wdata.token     = wdata_i.token;

  assign readback_view        = readback_q[1];
  assign walker_hold_o        = readback_view;
  assign view_re              = walker_re_i || readback_view;
  assign view_raddr           = readback_view ? readback_ptr_q : walker_raddr_i;

  for (genvar b = 0; b < Banks; b++) begin : g_view
    logic                          bank_we;
    logic          [BankAddrW-1:0] bank_waddr;
    walker_entry_t                 bank_wdata;

    always_comb begin
      bank_we    = we_i && (waddr_i[2:0] == 3'(b));
      bank_waddr = BankAddrW'(waddr_i >> 3);
      bank_wdata = view_wdata;
      if (init_i) begin
        bank_we    = (32'(init_addr_i) < BankDepth);
        bank_waddr = init_addr_i[BankAddrW-1:0];
        bank_wdata = '0;
      end
    end

    lpw_ram_1r1w #(
        .Depth      (BankDepth),
        .Width      (EntryW),
        .Pipelined  (1'b1),
        .MacroGroups(1)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (view_re),
        .raddr_i(BankAddrW'(view_raddr >> 3)),
        .rdata_o(view_rdata[b]),
        .rvalid_o(view_rvalid[b]),
        .we_i   (bank_we),
        .waddr_i(bank_waddr),
        .wdata_i(bank_wdata)
    );
  end

  always_ff @(posedge clk_i) begin
    read_sel_q[1] <= 3'(ram_raddr);
    for (int i = 2; i <= RecordLatency; i++) begin
      read_sel_q[i] <= read_sel_q[i-1];
    end
    view_sel_q[1] <= 3'(view_raddr);
    for (int i = 2; i < ViewLatency; i++) begin
      view_sel_q[i] <= view_sel_q[i-1];
    end
    if (view_rvalid[0]) begin
      view_entry_q <= view_rdata[view_sel_q[ViewLatency-1]];
    end
    if (readback_q[RecordLatency]) begin
      readback_record_q <= rdata_o;
      readback_wbit_q   <= walker_bit_o;
    end
    if (readback_issue) begin
      readback_used_q <= !fresh_left_i || (readback_ptr_q < fresh_ptr_i);
    end
  end

  assign walker_entry_o = view_entry_q;

  // TABLE ACCESS
  // A request may take its slot in the cycle after it arrives, so the read
  // is in W + 2 at the earliest, as for the other readbacks.
  logic record_request;

  assign record_request = tbl_req_valid_i && (tbl_req_i.table_id == TBL_RECORD) &&
      !tbl_req_i.write && (32'(tbl_req_i.index) < NumRecords);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_pending_q <= 1'b0;
      readback_slot_q    <= 1'b0;
      readback_ptr_q     <= '0;
      readback_q         <= '0;
      readback_error_q   <= 1'b0;
    end else begin
      readback_q       <= {readback_q[RecordLatency:1], readback_issue};
      readback_error_q <= 1'b0;
      readback_slot_q  <= (readback_pending_q || record_request) && !readback_issue && !read_next_i;
      if (readback_issue) begin
        readback_pending_q <= 1'b0;
      end
      if (tbl_req_valid_i && (tbl_req_i.table_id == TBL_RECORD)) begin
        if (tbl_req_i.write || (32'(tbl_req_i.index) >= NumRecords)) begin
          readback_error_q <= 1'b1;
        end else begin
          readback_pending_q <= 1'b1;
          readback_ptr_q     <= tbl_req_i.index[PtrW-1:0];
        end
      end
    end
  end

  walker_entry_t readback_entry;
  assign readback_entry = view_entry_q;

  // The response is registered, because the walker view's row multiplexer
  // leaves too little of the cycle for the control block behind the port.
  logic          rsp_valid_next;
  tbl_rsp_t      rsp_next;
  logic          rsp_valid_q;
  tbl_rsp_t      rsp_q;

  // The record part shows a live or closed record and the walker entry only a
  // live view entry. The record RAM is not swept, so a pointer never handed
  // out since reset reads as free.
  logic          record_held;
  order_record_t readback_record;

  assign record_held = readback_used_q && (readback_record_q.state != REC_FREE);

  always_comb begin
    readback_record         = readback_record_q;
    readback_record.session = readback_entry.session;
  end

  always_comb begin
    rsp_valid_next = readback_q[RecordLatency+1] || readback_error_q;
    rsp_next       = '0;
    rsp_next.error = readback_error_q;
    if (readback_q[RecordLatency+1] && record_held) begin
      rsp_next.rdata[RecordW-1:0] = readback_record;
    end
    if (readback_q[RecordLatency+1] && readback_entry.live) begin
      rsp_next.rdata[EntryBit+:AccountW]           = readback_entry.account;
      rsp_next.rdata[EntryBit+AccountW+:SessionW]  = readback_entry.session;
      rsp_next.rdata[EntryBit+AccountW+SessionW]   = readback_entry.order_bit ^ readback_wbit_q;
      rsp_next.rdata[EntryBit+AccountW+SessionW+1] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_next) begin
      rsp_q <= rsp_next;
    end
  end

  assign tbl_rsp_valid_o = rsp_valid_q;
  assign tbl_rsp_o       = rsp_q;

  // UNUSED INPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{tbl_req_i.wdata, tbl_req_i.index, readback_entry.token,
                           view_rvalid[Banks-1:1]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `LPW_ASSERT_STATIC(RecordsPowerOfTwo_A, NumRecords == (1 << PtrW))
  `LPW_ASSERT_STATIC(StoredRecordComplete_A, $bits(stored_record_t) == StoredW)
  `LPW_ASSERT_STATIC(WalkerSweepFits_A, (BankDepth <= 4096) && (BankDepth >= 1))
  `LPW_ASSERT_IMPL(NoWriteDuringSweep_A, init_i, !we_i && !walker_set_i.valid)
  `LPW_ASSERT_IMPL(ReadbackNotDuringRead_A, readback_issue, !re_i)
  `LPW_ASSERT(CopiesReadTogether_A, copy_re_i == {Copies{re_i}})
  `LPW_ASSERT_IMPL(CopiesReadOneAddress_A, re_i, copy_raddr_i == {Copies{raddr_i}})
  `LPW_ASSERT_IMPL(WalkerYieldsToReadback_A, readback_view, !walker_re_i)
  `LPW_ASSERT(RecordAndBitsTogether_A, rec_rvalid == bits_rvalid)
  `LPW_ASSERT_STATIC(BitsAlignWithRecord_A, BitsLatency + 1 == RecordLatency)
  `LPW_ASSERT_STATIC(ViewMeetsHeldRecord_A, ViewLatency == RecordLatency)
  `LPW_ASSERT_KNOWN(ControlKnown_A, {re_i, we_i, walker_re_i, walker_set_i.valid})

endmodule
