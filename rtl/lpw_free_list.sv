// Order record pointer pool with lazy initialization.
`include "lpw_assert.svh"

module lpw_free_list #(
  parameter int unsigned NumRecords = lpw_pkg::NumRecords,
  localparam int unsigned PtrW = $clog2(NumRecords),
  localparam int unsigned CountW = PtrW + 1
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

  logic [CountW-1:0] never_count_q;  // pointers never handed out
  logic [  PtrW-1:0] never_ptr_q;
  logic [CountW-1:0] queue_count_q;  // freed pointers held in the RAM
  logic [  PtrW-1:0] queue_rd_q;
  logic [  PtrW-1:0] queue_wr_q;
  logic              head_valid_q;
  logic [  PtrW-1:0] head_q;
  logic              head_tag_q;
  logic              fetch_q;

  logic              from_head;
  logic              push_head;
  logic              push_ram;
  logic              fetch;
  logic [  PtrW-1:0] ram_rdata;
  logic              ram_tag;

  // POINTER CHOICE
  assign from_head = head_valid_q;
  assign alloc_ptr_o = from_head ? head_q : never_ptr_q;
  assign alloc_tag_o = from_head && head_tag_q;

  // A freed pointer goes straight to the head when nothing is queued, so it can be
  // handed out in the next cycle without waiting for a RAM read.
  assign push_head = free_i && !head_valid_q && !fetch_q && (queue_count_q == '0);
  assign push_ram = free_i && !push_head;
  assign fetch = (queue_count_q != '0) && !fetch_q && (!head_valid_q || (alloc_i && from_head));

  // FREED POINTER QUEUE
  // Each pointer keeps a tag bit that its next allocation needs back.
  lpw_ram_1r1w #(
    .Depth(NumRecords),
      .Width(PtrW + 1)
  ) u_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (fetch),
    .raddr_i(queue_rd_q),
      .rdata_o({ram_tag, ram_rdata}),
    .we_i   (push_ram),
    .waddr_i(queue_wr_q),
      .wdata_i({free_tag_i, free_ptr_i})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      never_count_q <= CountW'(NumRecords);
      never_ptr_q   <= '0;
      queue_count_q <= '0;
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      head_valid_q  <= 1'b0;
      head_q        <= '0;
      head_tag_q    <= 1'b0;
      fetch_q       <= 1'b0;
    end else begin
      fetch_q <= fetch;

      if (alloc_i && !from_head) begin
        never_count_q <= never_count_q - 1'b1;
        never_ptr_q   <= never_ptr_q + 1'b1;
      end

      if (push_ram) begin
        queue_wr_q <= (32'(queue_wr_q) == NumRecords - 1) ? '0 : queue_wr_q + 1'b1;
      end
      if (fetch) begin
        queue_rd_q <= (32'(queue_rd_q) == NumRecords - 1) ? '0 : queue_rd_q + 1'b1;
      end
      if (push_ram != fetch) begin
        queue_count_q <= push_ram ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
      end

      if (fetch_q) begin
        head_valid_q <= 1'b1;
        head_q       <= ram_rdata;
        head_tag_q   <= ram_tag;
      end else if (push_head) begin
        head_valid_q <= 1'b1;
        head_q       <= free_ptr_i;
        head_tag_q   <= free_tag_i;
      end else if (alloc_i && from_head) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  assign free_count_o = never_count_q + queue_count_q + CountW'(head_valid_q) + CountW'(fetch_q);

  // ASSERTIONS
  `LPW_ASSERT_STATIC(RecordsPowerOfTwo_A, NumRecords == (1 << PtrW))
  `LPW_ASSERT_IMPL(AllocNotEmpty_A, alloc_i, free_count_o != '0)
  `LPW_ASSERT_IMPL(AllocFromQueueFirst_A, alloc_i && (free_count_o != never_count_q), head_valid_q)
  `LPW_ASSERT_IMPL(FreeNotFull_A, free_i, 32'(free_count_o) < NumRecords)
  `LPW_ASSERT_IMPL(AllocFreeApart_A, alloc_i, !free_i)
  `LPW_ASSERT_IMPL(FetchTarget_A, fetch_q, !head_valid_q)
  `LPW_ASSERT_KNOWN(ControlKnown_A, {alloc_i, free_i})

endmodule
