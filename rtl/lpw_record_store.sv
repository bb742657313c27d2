// Order records, the walker view and the cancel pending bits, with record readback.
`include "lpw_assert.svh"

module lpw_record_store #(
    parameter int unsigned NumRecords = lpw_pkg::NumRecords,
    parameter int unsigned ReadGroups = 1,  // record RAM read port copies, by pointer range
    localparam int unsigned PtrW = $clog2(NumRecords)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              init_i,
    input  logic                   [          11:0]           init_addr_i,
    // pipeline read, data two cycles later, on the copy of the pointer's group
    input  logic                   [ReadGroups-1:0]           re_i,
    input  logic                   [ReadGroups-1:0][PtrW-1:0] raddr_i,
    output lpw_pkg::order_record_t                            rdata_o,
    output logic                                              walker_bit_o,
    // record write with the walker bit its cancel pending was formed with
    input  logic                                              we_i,
    input  logic                   [      PtrW-1:0]           waddr_i,
    input  lpw_pkg::order_record_t                            wdata_i,
    input  logic                                              walker_bit_i,
    // walker read, data one cycle later
    input  logic                                              walker_re_i,
    input  logic                   [      PtrW-1:0]           walker_raddr_i,
    output lpw_pkg::walker_entry_t                            walker_entry_o,
    output logic                   [           7:0]           walker_word_o,
    output logic                                              walker_hold_o,
    // cancel pending set by the walker
    input  lpw_pkg::walker_set_t                              walker_set_i,
    // TBL_RECORD readback
    input  logic                                              tbl_req_valid_i,
    input  lpw_pkg::tbl_req_t                                 tbl_req_i,
    output logic                                              tbl_rsp_valid_o,
    output lpw_pkg::tbl_rsp_t                                 tbl_rsp_o
);

  import lpw_pkg::*;

  localparam int unsigned Banks = 8;
  localparam int unsigned BankDepth = NumRecords / Banks;
  localparam int unsigned BankAddrW = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned RecordW = $bits(order_record_t);
  localparam int unsigned EntryW = $bits(walker_entry_t);
  localparam int unsigned EntryBit = 32 * ((RecordW + 31) / 32);  // readback position of the entry

  // The cancel pending bit of a record is the XOR of an order bit and a walker
  // bit. The order table writes the order bit with every record write and the
  // walker flips only its own bit, so the two never share a write port.

  logic                                  readback_pending_q;
  logic          [ PtrW-1:0]             readback_ptr_q;
  logic                                  readback_issue;
  logic                                  readback_view_q;
  logic                                  readback_data_q;
  logic                                  readback_error_q;
  logic          [      1:0][       2:0] read_sel_q;
  logic          [      2:0]             walker_sel_q;
  logic          [      2:0]             view_sel_q;
  logic          [Banks-1:0][EntryW-1:0] view_rdata;
  walker_entry_t                         view_wdata;
  order_record_t                         rec_rdata;
  order_record_t                         rec_wdata;
  logic          [      7:0]             bits_order_rdata;
  logic          [      7:0]             bits_walker_rdata;
  logic                                  view_re;
  logic          [ PtrW-1:0]             view_raddr;

  // RECORDS
  // Readback takes the read port in a cycle the pipeline leaves free. The
  // record RAM has its row multiplexer registered, so every read returns two
  // cycles after it is issued.
  localparam int unsigned GroupW = $clog2(ReadGroups);

  logic                            re_any;
  logic [      PtrW-1:0]           raddr_any;
  logic [ReadGroups-1:0]           ram_re;
  logic [ReadGroups-1:0][PtrW-1:0] ram_raddr;

  always_comb begin
    re_any    = |re_i;
    raddr_any = '0;
    for (int g = 0; g < ReadGroups; g++) begin
      if (re_i[g]) raddr_any = raddr_any | raddr_i[g];
    end
  end

  assign readback_issue = readback_pending_q && !re_any;

  always_comb begin
    for (int g = 0; g < ReadGroups; g++) begin
      ram_re[g] = re_i[g] || (readback_issue && ((32'(readback_ptr_q) >> (PtrW - GroupW)) == g));
      ram_raddr[g] = re_i[g] ? raddr_i[g] : readback_ptr_q;
    end
  end

  always_comb begin
    rec_wdata = wdata_i;
    rec_wdata.cancel_pending = wdata_i.cancel_pending ^ walker_bit_i;
  end

  lpw_ram_1r1w #(
      .Depth     (NumRecords),
      .Width     (RecordW),
      .ReadStage (1'b1),
      .ReadGroups(ReadGroups)
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(rec_rdata),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(rec_wdata)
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

  lpw_ram_1r1w #(
      .Depth    (BankDepth),
      .Width    (8),
      .ReadStage(1'b1)
  ) u_bits_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_any || readback_issue),
      .raddr_i(BankAddrW'((re_any ? raddr_any : readback_ptr_q) >> 3)),
      .rdata_o(bits_order_rdata),
      .we_i   (bits_we),
      .waddr_i(bits_waddr),
      .wdata_i(bits_wdata)
  );

  lpw_ram_1r1w #(
      .Depth(BankDepth),
      .Width(8)
  ) u_bits_walker (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (walker_re_i),
      .raddr_i(BankAddrW'(walker_raddr_i >> 3)),
      .rdata_o(bits_walker_rdata),
      .we_i   (bits_we),
      .waddr_i(bits_waddr),
      .wdata_i(bits_wdata)
  );

  always_comb begin
    rdata_o                = rec_rdata;
    walker_bit_o           = bits_order_rdata[read_sel_q[1]];
    rdata_o.cancel_pending = rec_rdata.cancel_pending ^ walker_bit_o;
  end

  assign walker_word_o        = bits_walker_rdata;

  // WALKER VIEW
  // Eight banks of one entry a word, so an entry is written without a read and
  // the sweep clears the view in NumRecords / 8 cycles. Readback takes the read
  // port in the cycle after its record read, and the walker holds off then.
  assign view_wdata.live      = (wdata_i.state == REC_LIVE);
  assign view_wdata.order_bit = rec_wdata.cancel_pending;
  assign view_wdata.session   = wdata_i.session;
  assign view_wdata.account   = wdata_i.account;
  assign view_wdata.token     = wdata_i.token;

  assign walker_hold_o        = readback_view_q;
  assign view_re              = walker_re_i || readback_view_q;
  assign view_raddr           = readback_view_q ? readback_ptr_q : walker_raddr_i;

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
        .Depth(BankDepth),
        .Width(EntryW)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (view_re),
        .raddr_i(BankAddrW'(view_raddr >> 3)),
        .rdata_o(view_rdata[b]),
        .we_i   (bank_we),
        .waddr_i(bank_waddr),
        .wdata_i(bank_wdata)
    );
  end

  assign walker_entry_o = view_rdata[walker_sel_q];

  always_ff @(posedge clk_i) begin
    if (re_any || readback_issue) begin
      read_sel_q[0] <= 3'(re_any ? raddr_any : readback_ptr_q);
    end
    read_sel_q[1] <= read_sel_q[0];
    if (view_re) begin
      view_sel_q <= 3'(view_raddr);
    end
    if (walker_re_i) begin
      walker_sel_q <= 3'(walker_raddr_i);
    end
  end

  // TABLE ACCESS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_pending_q <= 1'b0;
      readback_ptr_q     <= '0;
      readback_view_q    <= 1'b0;
      readback_data_q    <= 1'b0;
      readback_error_q   <= 1'b0;
    end else begin
      readback_view_q  <= readback_issue;
      readback_data_q  <= readback_view_q;
      readback_error_q <= 1'b0;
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
  assign readback_entry = view_rdata[view_sel_q];

  // The response is registered, because the walker view's row multiplexer
  // leaves too little of the cycle for the control block behind the port.
  logic     rsp_valid_next;
  tbl_rsp_t rsp_next;
  logic     rsp_valid_q;
  tbl_rsp_t rsp_q;

  always_comb begin
    rsp_valid_next = readback_data_q || readback_error_q;
    rsp_next       = '0;
    rsp_next.error = readback_error_q;
    // The record RAM is not swept, so a pointer whose walker entry is not live reads as zero
    if (readback_data_q && readback_entry.live) begin
      rsp_next.rdata[RecordW-1:0]                  = rdata_o;
      rsp_next.rdata[EntryBit+:AccountW]           = readback_entry.account;
      rsp_next.rdata[EntryBit+AccountW+:SessionW]  = readback_entry.session;
      rsp_next.rdata[EntryBit+AccountW+SessionW]   = rdata_o.cancel_pending;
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
                           readback_entry.order_bit};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `LPW_ASSERT_STATIC(RecordsPowerOfTwo_A, NumRecords == (1 << PtrW))
  `LPW_ASSERT_STATIC(WalkerSweepFits_A, (BankDepth <= 4096) && (BankDepth >= 1))
  `LPW_ASSERT_IMPL(NoWriteDuringSweep_A, init_i, !we_i && !walker_set_i.valid)
  `LPW_ASSERT_IMPL(ReadbackNotDuringRead_A, readback_issue, !re_any)
  `LPW_ASSERT_IMPL(WalkerYieldsToReadback_A, readback_view_q, !walker_re_i)
  `LPW_ASSERT_KNOWN(ControlKnown_A, {re_i, we_i, walker_re_i, walker_set_i.valid})

endmodule
