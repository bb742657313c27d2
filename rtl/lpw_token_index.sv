// Token index: two d-left sub-tables of eight-slot buckets, one RAM per slot.
`include "lpw_assert.svh"

module lpw_token_index #(
    parameter int unsigned IdxBuckets = lpw_pkg::IdxBuckets,
    parameter int unsigned Copies = 1,  // copies of the match and pointer for remote users
    localparam int unsigned BucketW = $clog2(IdxBuckets),
    localparam int unsigned Slots = lpw_pkg::IdxSlots,
    localparam int unsigned SlotW = $clog2(Slots),
    localparam int unsigned KeyW = lpw_pkg::SessionW + lpw_pkg::TokenW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_i,
    input logic [11:0] init_addr_i,
    // lookup, compared in the data cycle and registered
    input logic re_i,
    input logic [1:0][BucketW-1:0] bucket_i,
    input logic [KeyW-1:0] key_i,  // key of the lookup, in the data cycle
    output logic [1:0][Slots-1:0] valid_o,
    output logic [1:0][Slots-1:0] match_o,
    output lpw_otab_pkg::idx_entry_t [1:0][Slots-1:0] entry_o,
    output logic [Copies-1:0][1:0][Slots-1:0] copy_match_o,
    output logic [Copies-1:0][1:0][Slots-1:0][lpw_pkg::RecPtrW-1:0] copy_ptr_o,
    // insert or delete of one slot
    input logic we_i,
    input logic wtable_i,
    input logic [BucketW-1:0] wbucket_i,
    input logic [SlotW-1:0] wslot_i,
    input lpw_otab_pkg::idx_entry_t wentry_i
);

  import lpw_otab_pkg::*;

  localparam int unsigned EntryW = $bits(idx_entry_t);
  localparam int unsigned Latency = lpw_pkg::ram_read_latency(1);

  for (genvar t = 0; t < 2; t++) begin : g_table
    for (genvar s = 0; s < Slots; s++) begin : g_slot
      logic slot_we;
      logic [BucketW-1:0] slot_waddr;
      idx_entry_t slot_wdata;
      idx_entry_t slot_rdata;
      logic slot_rvalid;

      // Sweep writes win because no op runs during the sweep
      always_comb begin
        slot_we    = 1'b0;
        slot_waddr = wbucket_i;
        slot_wdata = wentry_i;
        if (init_i) begin
          slot_we    = (32'(init_addr_i) < IdxBuckets);
          slot_waddr = init_addr_i[BucketW-1:0];
          slot_wdata = '0;
        end else if (we_i && (wtable_i == 1'(t)) && (wslot_i == SlotW'(s))) begin
          slot_we = 1'b1;
        end
      end

      lpw_ram_1r1w #(
          .Depth      (IdxBuckets),
          .Width      (EntryW),
          .Pipelined  (1'b1),
          .MacroGroups(1)
      ) u_slot (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .re_i    (re_i),
          .raddr_i (bucket_i[t]),
          .rdata_o (slot_rdata),
          .rvalid_o(slot_rvalid),
          .we_i    (slot_we),
          .waddr_i (slot_waddr),
          .wdata_i (slot_wdata)
      );

      // KEY COMPARE
      // Placed beside the slot RAM, so only the registered match and entry
      // travel to the hit select.
      always_ff @(posedge clk_i) begin
        if (slot_rvalid) begin
          valid_o[t][s] <= slot_rdata.valid;
          match_o[t][s] <= slot_rdata.valid && (slot_rdata.key == key_i);
          entry_o[t][s] <= slot_rdata;
        end
      end

      // Each copy is placed beside the record groups it addresses, and keep
      // stops synthesis from merging the copies back into one register.
      for (genvar c = 0; c < Copies; c++) begin : g_copy
        (* keep *)
        always_ff @(posedge clk_i) begin
          if (slot_rvalid) begin
            copy_match_o[c][t][s] <= slot_rdata.valid && (slot_rdata.key == key_i);
            copy_ptr_o[c][t][s]   <= slot_rdata.ptr;
          end
        end
      end
    end
  end

  // ASSERTIONS
  `LPW_ASSERT_STATIC(BucketsPowerOfTwo_A, IdxBuckets == (1 << BucketW))
  `LPW_ASSERT_STATIC(SweepCoversBuckets_A, IdxBuckets <= 4096)
  `LPW_ASSERT_STATIC(SingleGroupLatency_A, Latency == 3)
  `LPW_ASSERT_IMPL(NoWriteDuringSweep_A, init_i, !we_i)
  `LPW_ASSERT_IMPL(NoLookupDuringSweep_A, init_i, !re_i)
  `LPW_ASSERT_KNOWN(WriteKnown_A, we_i)

endmodule
