// Token index: two d-left sub-tables of eight-slot buckets, one RAM per slot.
`include "lpw_assert.svh"

module lpw_token_index #(
    parameter int unsigned IdxBuckets = lpw_pkg::IdxBuckets,
    localparam int unsigned BucketW = $clog2(IdxBuckets),
    localparam int unsigned PtrW = lpw_pkg::RecPtrW,
    localparam int unsigned Slots = lpw_pkg::IdxSlots,
    localparam int unsigned SlotW = $clog2(Slots),
    localparam int unsigned KeyW = lpw_pkg::SessionW + lpw_pkg::TokenW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_i,
    input logic [11:0] init_addr_i,
    // lookup, data one cycle later
    input logic re_i,
    input logic [BucketW-1:0] bucket0_i,
    input logic [BucketW-1:0] bucket1_i,
    output logic [1:0][Slots-1:0] valid_o,
    output logic [1:0][Slots-1:0] match_o,
    output logic [1:0][Slots-1:0][PtrW-1:0] ptr_o,
    output logic [1:0][Slots-1:0][lpw_pkg::AccountW-1:0] account_o,
    input logic [KeyW-1:0] key_q_i,  // key of the lookup, in the data cycle
    // insert or delete of one slot
    input logic we_i,
    input logic wtable_i,
    input logic [BucketW-1:0] wbucket_i,
    input logic [SlotW-1:0] wslot_i,
    input logic wvalid_i,
    input logic [KeyW-1:0] wkey_i,
    input logic [PtrW-1:0] wptr_i,
    input logic [lpw_pkg::AccountW-1:0] waccount_i
);

  // The account is kept beside the pointer because the core needs it before
  // the record read returns.
  typedef struct packed {
    logic valid;
    logic [KeyW-1:0] key;
    logic [PtrW-1:0] ptr;
    logic [lpw_pkg::AccountW-1:0] account;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  entry_t init_entry;
  assign init_entry = '0;

  for (genvar t = 0; t < 2; t++) begin : g_table
    logic [BucketW-1:0] raddr;
    assign raddr = (t == 0) ? bucket0_i : bucket1_i;

    for (genvar s = 0; s < Slots; s++) begin : g_slot
      logic slot_we;
      logic [BucketW-1:0] slot_waddr;
      entry_t slot_wdata;
      entry_t slot_rdata;

      // Sweep writes win because no op runs during the sweep
      always_comb begin
        slot_we    = 1'b0;
        slot_waddr = wbucket_i;
        slot_wdata = '{valid: wvalid_i, key: wkey_i, ptr: wptr_i, account: waccount_i};
        if (init_i) begin
          slot_we    = (32'(init_addr_i) < IdxBuckets);
          slot_waddr = init_addr_i[BucketW-1:0];
          slot_wdata = init_entry;
        end else if (we_i && (wtable_i == 1'(t)) && (wslot_i == SlotW'(s))) begin
          slot_we = 1'b1;
        end
      end

      lpw_ram_1r1w #(
          .Depth(IdxBuckets),
          .Width(EntryW)
      ) u_slot (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .re_i   (re_i),
          .raddr_i(raddr),
          .rdata_o(slot_rdata),
          .we_i   (slot_we),
          .waddr_i(slot_waddr),
          .wdata_i(slot_wdata)
      );

      assign valid_o[t][s] = slot_rdata.valid;
      assign match_o[t][s] = slot_rdata.valid && (slot_rdata.key == key_q_i);
      assign ptr_o[t][s] = slot_rdata.ptr;
      assign account_o[t][s] = slot_rdata.account;
    end
  end

  // ASSERTIONS
  `LPW_ASSERT_STATIC(BucketsPowerOfTwo_A, IdxBuckets == (1 << BucketW))
  `LPW_ASSERT_STATIC(SweepCoversBuckets_A, IdxBuckets <= 4096)
  `LPW_ASSERT_IMPL(NoWriteDuringSweep_A, init_i, !we_i)
  `LPW_ASSERT_KNOWN(WriteKnown_A, we_i)

endmodule
