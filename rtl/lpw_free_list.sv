// Order record pointer FIFO with lazy initialization.
`include "lpw_assert.svh"

module lpw_free_list #(
    parameter  int unsigned NumRecords = lpw_pkg::NumRecords,
    localparam int unsigned PtrW       = $clog2(NumRecords),
    localparam int unsigned CountW     = PtrW + 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              alloc_i,
    output logic [  PtrW-1:0] alloc_ptr_o,
    output logic              alloc_tag_o,
    input  logic              free_i,
    input  logic [  PtrW-1:0] free_ptr_i,
    input  logic              free_tag_i,
    output logic [CountW-1:0] free_count_o,
    output logic              fresh_left_o,  // a pointer was never handed out
    output logic [  PtrW-1:0] fresh_ptr_o    // lowest such pointer
);

  // Freed pointers are packed four to a RAM word, so the full-size queue is
  // 8,192 words of 64 bits, one macro group. The tail collects a word in
  // registers, and the head holds up to two words and reads the next one
  // while four are left, so an allocation never waits for a read. The head
  // holds the oldest pointers, the RAM the next ones and the tail the newest,
  // which keeps the first pointer freed the first reused.
  localparam int unsigned PerWord = 4;
  localparam int unsigned Words = NumRecords / PerWord;
  localparam int unsigned WordAddrW = $clog2(Words);
  localparam int unsigned EntryW = PtrW + 1;  // walker bit and pointer
  localparam int unsigned SlotW = $clog2(PerWord);
  localparam int unsigned HeadSlots = 2 * PerWord;
  localparam int unsigned HeadW = $clog2(HeadSlots);
  localparam logic [HeadW:0] Refill = (HeadW + 1)'(PerWord);

  typedef logic [EntryW-1:0] entry_t;

  logic [CountW-1:0] never_count_q;  // pointers never handed out
  logic [PtrW-1:0] never_ptr_q;
  entry_t [PerWord-1:0] tail_q;  // newest freed pointers, oldest in slot 0
  logic [SlotW:0] tail_count_q;
  entry_t [HeadSlots-1:0] head_q;  // oldest freed pointers, oldest in slot 0
  logic [HeadW:0] head_count_q;
  logic [WordAddrW:0] words_q;  // full words in the RAM
  logic [WordAddrW-1:0] rd_addr_q;
  logic [WordAddrW-1:0] wr_addr_q;
  logic fetching_q;  // a word read is in flight

  logic from_head;
  logic from_tail;
  logic tail_full;
  logic push_word;
  logic bypass;  // a full tail word goes straight to the head
  logic fetch;
  logic [HeadW:0] head_left;  // head entries after this cycle's allocation
  logic rvalid;
  entry_t [PerWord-1:0] word_wdata;
  entry_t [PerWord-1:0] word_rdata;

  // POINTER CHOICE
  assign from_head = (head_count_q != '0);
  assign from_tail = !from_head && (tail_count_q != '0);

  always_comb begin
    entry_t pick;
    pick = from_head ? head_q[0] : tail_q[0];
    alloc_ptr_o = (from_head || from_tail) ? pick[PtrW-1:0] : never_ptr_q;
    alloc_tag_o = (from_head || from_tail) && pick[PtrW];
  end

  // QUEUE RAM
  // A free that fills the tail word writes it with the freed pointer in its
  // last slot, or hands it to the head while the RAM holds no word and
  // nothing is being read.
  assign head_left = head_count_q - (HeadW + 1)'(alloc_i && from_head);
  assign tail_full = free_i && (tail_count_q == (SlotW + 1)'(PerWord - 1));
  assign bypass = tail_full && (words_q == '0) && !fetching_q && (head_count_q <= Refill);
  assign push_word = tail_full && !bypass;
  assign fetch = (words_q != '0) && !fetching_q && (head_count_q <= Refill);

  always_comb begin
    word_wdata = tail_q;
    word_wdata[PerWord-1] = {free_tag_i, free_ptr_i};
  end

  lpw_ram_1r1w #(
      .Depth      (Words),
      .Width      (PerWord * EntryW),
      .Pipelined  (1'b1),
      .MacroGroups(1)
  ) u_queue (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (fetch),
      .raddr_i (rd_addr_q),
      .rdata_o (word_rdata),
      .rvalid_o(rvalid),
      .we_i    (push_word),
      .waddr_i (wr_addr_q),
      .wdata_i (word_wdata)
  );

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      never_count_q <= CountW'(NumRecords);
      never_ptr_q   <= '0;
      tail_count_q  <= '0;
      head_count_q  <= '0;
      words_q       <= '0;
      rd_addr_q     <= '0;
      wr_addr_q     <= '0;
      fetching_q    <= 1'b0;
    end else begin
      if (alloc_i && !from_head && !from_tail) begin
        never_count_q <= never_count_q - 1'b1;
        never_ptr_q   <= never_ptr_q + 1'b1;
      end

      if (tail_full) begin
        tail_count_q <= '0;
      end else if (free_i) begin
        tail_count_q <= tail_count_q + 1'b1;
      end else if (alloc_i && from_tail) begin
        tail_count_q <= tail_count_q - 1'b1;
      end

      if (push_word) begin
        wr_addr_q <= wr_addr_q + 1'b1;
      end
      if (fetch) begin
        rd_addr_q  <= rd_addr_q + 1'b1;
        fetching_q <= 1'b1;
      end else if (rvalid) begin
        fetching_q <= 1'b0;
      end
      if (push_word != fetch) begin
        words_q <= push_word ? words_q + 1'b1 : words_q - 1'b1;
      end

      head_count_q <= head_left + ((rvalid || bypass) ? Refill : '0);
    end
  end

  // An allocation takes slot 0 and the rest move down. A word arriving in
  // the same cycle lands behind what is left.
  always_ff @(posedge clk_i) begin
    if (free_i && !tail_full) begin
      tail_q[SlotW'(tail_count_q)] <= {free_tag_i, free_ptr_i};
    end else if (alloc_i && from_tail) begin
      for (int i = 0; i < PerWord - 1; i++) begin
        tail_q[i] <= tail_q[i+1];
      end
    end

    if (alloc_i && from_head) begin
      for (int i = 0; i < HeadSlots - 1; i++) begin
        head_q[i] <= head_q[i+1];
      end
    end
    for (int i = 0; i < PerWord; i++) begin
      if (rvalid) begin
        head_q[HeadW'(head_left+(HeadW+1)'(i))] <= word_rdata[i];
      end else if (bypass) begin
        head_q[HeadW'(head_left+(HeadW+1)'(i))] <= word_wdata[i];
      end
    end
  end

  // Never-used pointers are handed out from 0 upward, so every pointer below
  // fresh_ptr_o has had a record written since reset.
  assign fresh_left_o = (never_count_q != '0);
  assign fresh_ptr_o = never_ptr_q;

  assign free_count_o = never_count_q + CountW'(tail_count_q) + CountW'(head_count_q) +
                        (CountW'(words_q) << SlotW) + (fetching_q ? CountW'(PerWord) : '0);

  // ASSERTIONS
  `LPW_ASSERT_STATIC(RecordsPowerOfTwo_A, NumRecords == (1 << PtrW))
  `LPW_ASSERT_STATIC(WordsFitMacro_A, PerWord * EntryW <= 64)
  `LPW_ASSERT_STATIC(QueueHoldsEveryPointer_A, Words * PerWord == NumRecords)
  `LPW_ASSERT_IMPL(AllocNotEmpty_A, alloc_i, free_count_o != '0)
  `LPW_ASSERT_IMPL(FreeNotFull_A, free_i, 32'(free_count_o) < NumRecords)
  `LPW_ASSERT_IMPL(AllocFreeApart_A, alloc_i, !free_i)
  `LPW_ASSERT_IMPL(WordFitsHead_A, rvalid || bypass, head_left <= Refill)
  `LPW_ASSERT(OneRefillPerCycle_A, !(rvalid && bypass))
  `LPW_ASSERT_IMPL(RamNotOverfull_A, push_word, 32'(words_q) < Words)
  `LPW_ASSERT_IMPL(HeadHoldsOldest_A, !from_head, (words_q == '0) && !fetching_q)
  `LPW_ASSERT_IMPL(NeverUsedOnlyWhenEmpty_A, alloc_i && !from_head && !from_tail,
                   free_count_o == never_count_q)
  `LPW_ASSERT_KNOWN(ControlKnown_A, {alloc_i, free_i})

endmodule
