// Order record pointer pool with lazy initialization.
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
    output logic [CountW-1:0] free_count_o
);

  // Freed pointers are packed four to a RAM word, so the full-size queue is
  // 8,192 words of 64 bits, one macro group. The pool hands out pointers in
  // any order. The input side collects a word in registers, and the output
  // side holds up to two words and reads the next one while four are left,
  // so an allocation never waits for a read.
  localparam int unsigned PerWord = 4;
  localparam int unsigned Words = NumRecords / PerWord;
  localparam int unsigned WordAddrW = $clog2(Words);
  localparam int unsigned EntryW = PtrW + 1;  // walker bit and pointer
  localparam int unsigned SlotW = $clog2(PerWord);
  localparam int unsigned OutSlots = 2 * PerWord;
  localparam int unsigned OutW = $clog2(OutSlots);

  typedef logic [EntryW-1:0] entry_t;

  logic [CountW-1:0] never_count_q;  // pointers never handed out
  logic [PtrW-1:0] never_ptr_q;
  entry_t [PerWord-1:0] in_q;  // freed pointers not yet written
  logic [SlotW:0] in_count_q;
  entry_t [OutSlots-1:0] out_q;  // pointers read back from the RAM
  logic [OutW:0] out_count_q;
  logic [WordAddrW:0] words_q;  // full words in the RAM
  logic [WordAddrW-1:0] rd_addr_q;
  logic [WordAddrW-1:0] wr_addr_q;
  logic fetching_q;  // a word read is in flight

  logic from_out;
  logic from_in;
  logic push_word;
  logic bypass;  // a full input word goes straight to the output registers
  logic fetch;
  logic [OutW:0] out_left;  // output entries after this cycle's allocation
  logic rvalid;
  entry_t [PerWord-1:0] word_wdata;
  entry_t [PerWord-1:0] word_rdata;

  // POINTER CHOICE
  assign from_out = (out_count_q != '0);
  assign from_in  = !from_out && (in_count_q != '0);

  always_comb begin
    entry_t pick;
    pick = '0;
    if (from_out) begin
      pick = out_q[OutW'(out_count_q-1'b1)];
    end else if (from_in) begin
      pick = in_q[SlotW'(in_count_q-1'b1)];
    end
    alloc_ptr_o = (from_out || from_in) ? pick[PtrW-1:0] : never_ptr_q;
    alloc_tag_o = (from_out || from_in) && pick[PtrW];
  end

  // QUEUE RAM
  // A free that fills the input word writes it with the freed pointer in its
  // last slot, or hands it to the output registers while the RAM holds no
  // word and nothing is being read.
  localparam logic [OutW:0] Refill = (OutW + 1)'(PerWord);

  assign out_left = out_count_q - (OutW + 1)'(alloc_i && from_out);
  assign bypass = free_i && (in_count_q == (SlotW + 1)'(PerWord - 1)) && (words_q == '0) &&
                  !fetching_q && (out_count_q <= Refill);
  assign push_word = free_i && (in_count_q == (SlotW + 1)'(PerWord - 1)) && !bypass;
  assign fetch = (words_q != '0) && !fetching_q && (out_count_q <= Refill);

  always_comb begin
    word_wdata = in_q;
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
      in_count_q    <= '0;
      out_count_q   <= '0;
      words_q       <= '0;
      rd_addr_q     <= '0;
      wr_addr_q     <= '0;
      fetching_q    <= 1'b0;
    end else begin
      if (alloc_i && !from_out && !from_in) begin
        never_count_q <= never_count_q - 1'b1;
        never_ptr_q   <= never_ptr_q + 1'b1;
      end

      if (push_word || bypass) begin
        in_count_q <= '0;
      end else if (free_i) begin
        in_count_q <= in_count_q + 1'b1;
      end else if (alloc_i && from_in) begin
        in_count_q <= in_count_q - 1'b1;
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

      out_count_q <= out_left + ((rvalid || bypass) ? Refill : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_i && !push_word) begin
      in_q[SlotW'(in_count_q)] <= {free_tag_i, free_ptr_i};
    end
    for (int i = 0; i < PerWord; i++) begin
      if (rvalid) begin
        out_q[OutW'(out_left+(OutW+1)'(i))] <= word_rdata[i];
      end else if (bypass) begin
        out_q[OutW'(out_left+(OutW+1)'(i))] <= word_wdata[i];
      end
    end
  end

  assign free_count_o = never_count_q + CountW'(in_count_q) + CountW'(out_count_q) +
                        (CountW'(words_q) << SlotW) + (fetching_q ? CountW'(PerWord) : '0);

  // ASSERTIONS
  `LPW_ASSERT_STATIC(RecordsPowerOfTwo_A, NumRecords == (1 << PtrW))
  `LPW_ASSERT_STATIC(WordsFitMacro_A, PerWord * EntryW <= 64)
  `LPW_ASSERT_STATIC(QueueHoldsEveryPointer_A, Words * PerWord == NumRecords)
  `LPW_ASSERT_IMPL(AllocNotEmpty_A, alloc_i, free_count_o != '0)
  `LPW_ASSERT_IMPL(FreeNotFull_A, free_i, 32'(free_count_o) < NumRecords)
  `LPW_ASSERT_IMPL(AllocFreeApart_A, alloc_i, !free_i)
  `LPW_ASSERT_IMPL(WordFitsOutput_A, rvalid || bypass, out_left <= Refill)
  `LPW_ASSERT(OneRefillPerCycle_A, !(rvalid && bypass))
  `LPW_ASSERT_IMPL(AllocHasPointer_A, alloc_i, from_out || from_in || (never_count_q != '0))
  `LPW_ASSERT_IMPL(RamNotOverfull_A, push_word, 32'(words_q) < Words)
  `LPW_ASSERT_KNOWN(ControlKnown_A, {alloc_i, free_i})

endmodule
