// Reference price feed port: framing, update register, lookup and price write in report cycles.
`include "lpw_assert.svh"

module lpw_refprice #(
    parameter int unsigned InstBuckets = lpw_pkg::InstBuckets,
    parameter int unsigned ReadLatency = lpw_pkg::ram_read_latency(1),  // request to read data
    localparam int unsigned BucketAW = (InstBuckets > 1) ? $clog2(InstBuckets) : 1,
    localparam int unsigned NumWays = 2,
    localparam int unsigned NumRams = NumWays * lpw_pkg::InstSlots,
    localparam int unsigned RamW = $clog2(NumRams)
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        init_i,
    input  logic                                                        phase_i,
    input  logic                                                        host_busy_i,
    // reference price in
    input  logic                                                        ref_tvalid_i,
    output logic                                                        ref_tready_o,
    input  logic                     [lpw_pkg::BeatW-1:0]               ref_tdata_i,
    input  logic                                                        ref_tlast_i,
    // instrument slot read requested in X, data in X + ReadLatency
    output logic                                                        lookup_o,
    output logic                     [       NumWays-1:0][BucketAW-1:0] lookup_bucket_o,
    input  lpw_pkg::inst_entry_t     [       NumRams-1:0]               inst_rdata_i,
    // price write requested in X + ReadLatency + 1
    output logic                                                        write_o,
    output logic                     [          RamW-1:0]               write_ram_o,
    output logic                     [      BucketAW-1:0]               write_bucket_o,
    output lpw_pkg::refprice_entry_t                                    write_entry_o,
    // an update is between its lookup and its price write
    output logic                                                        in_flight_o,
    // events
    output logic                                                        malformed_o,
    output logic                                                        unknown_o
);

  import lpw_pkg::*;

  typedef enum logic [1:0] {
    BEAT_TYPE,
    BEAT_PRICE,
    BEAT_EXTRA
  } beat_e;

  // PORT
  beat_e                                     beat_q;
  logic                                      type_ok_q;
  logic          [InstIdW-1:0]               inst_id_q;
  logic                                      transfer;
  logic                                      take;
  logic                                      update_valid_q;
  logic          [InstIdW-1:0]               update_inst_q;
  logic signed   [ PriceW-1:0]               update_price_q;
  logic          [NumWays-1:0][BucketAW-1:0] update_bucket_q;
  logic                                      load;
  logic                                      malformed_d;
  logic          [       31:0]               inst_h;
  refprice_msg_t                             beat0;

  assign beat0 = refprice_msg_t'({{PriceW{1'b0}}, ref_tdata_i});
  assign take = update_valid_q && phase_i && !host_busy_i;
  assign ref_tready_o = !init_i && !host_busy_i && (!update_valid_q || take);
  assign transfer = ref_tvalid_i && ref_tready_o;
  assign inst_h = inst_hash(inst_id_q);

  // FRAMING
  always_comb begin
    load        = 1'b0;
    malformed_d = 1'b0;
    if (transfer && ref_tlast_i) begin
      if (beat_q == BEAT_PRICE && type_ok_q) begin
        load = 1'b1;
      end else begin
        malformed_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= BEAT_TYPE;
      type_ok_q   <= 1'b0;
      inst_id_q   <= '0;
      malformed_o <= 1'b0;
    end else begin
      malformed_o <= malformed_d;
      if (transfer) begin
        if (ref_tlast_i) begin
          beat_q <= BEAT_TYPE;
        end else if (beat_q == BEAT_TYPE) begin
          beat_q    <= BEAT_PRICE;
          type_ok_q <= beat0.msg_type == RefPriceMsgType;
          inst_id_q <= beat0.instrument;
        end else begin
          beat_q <= BEAT_EXTRA;
        end
      end
    end
  end

  // UPDATE REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q  <= 1'b0;
      update_inst_q   <= '0;
      update_price_q  <= '0;
      update_bucket_q <= '0;
    end else begin
      if (load) begin
        update_valid_q     <= 1'b1;
        update_inst_q      <= inst_id_q;
        update_price_q     <= $signed(ref_tdata_i);
        update_bucket_q[0] <= inst_h[BucketAW-1:0];
        update_bucket_q[1] <= inst_h[16+:BucketAW];
      end else if (take) begin
        update_valid_q <= 1'b0;
      end
    end
  end

  assign lookup_o        = take;
  assign lookup_bucket_o = update_bucket_q;

  // SLOT MATCH
  // The update travels beside its lookup until the read data arrives. The
  // first matching slot in way and slot order is written, the same slot an
  // order would take its price from.
  logic        [ReadLatency-1:0]                            match_valid_q;
  logic        [ReadLatency-1:0][InstIdW-1:0]               match_inst_q;
  logic signed [ReadLatency-1:0][ PriceW-1:0]               match_price_q;
  logic        [ReadLatency-1:0][NumWays-1:0][BucketAW-1:0] match_bucket_q;
  logic                                                     match_now;
  logic        [    InstIdW-1:0]                            match_inst;
  logic                                                     found;
  logic        [       RamW-1:0]                            found_ram;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_valid_q  <= '0;
      match_inst_q   <= '0;
      match_price_q  <= '0;
      match_bucket_q <= '0;
    end else begin
      match_valid_q <= {match_valid_q[ReadLatency-2:0], take};
      for (int s = ReadLatency - 1; s > 0; s--) begin
        if (match_valid_q[s-1]) begin
          match_inst_q[s]   <= match_inst_q[s-1];
          match_price_q[s]  <= match_price_q[s-1];
          match_bucket_q[s] <= match_bucket_q[s-1];
        end
      end
      if (take) begin
        match_inst_q[0]   <= update_inst_q;
        match_price_q[0]  <= update_price_q;
        match_bucket_q[0] <= update_bucket_q;
      end
    end
  end

  assign match_now  = match_valid_q[ReadLatency-1];
  assign match_inst = match_inst_q[ReadLatency-1];

  always_comb begin
    found     = 1'b0;
    found_ram = '0;
    for (int r = NumRams - 1; r >= 0; r--) begin
      if (inst_rdata_i[r].valid && inst_rdata_i[r].instrument == match_inst) begin
        found     = 1'b1;
        found_ram = RamW'(r);
      end
    end
  end

  // PRICE WRITE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_o        <= 1'b0;
      write_ram_o    <= '0;
      write_bucket_o <= '0;
      write_entry_o  <= '0;
      unknown_o      <= 1'b0;
    end else begin
      write_o   <= match_now && found;
      unknown_o <= match_now && !found;
      if (match_now) begin
        write_ram_o    <= found_ram;
        write_bucket_o <= match_bucket_q[ReadLatency-1][found_ram[RamW-1]];
        write_entry_o  <= '{valid: 1'b1, price: match_price_q[ReadLatency-1]};
      end
    end
  end

  assign in_flight_o = (match_valid_q != '0) || write_o;

  // UNUSED INPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{beat0.reserved, beat0.price, inst_h};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `LPW_ASSERT_STATIC(TwoSlotsABucket_A, InstSlots == 2)
  `LPW_ASSERT_STATIC(WriteInOddCycle_A, ReadLatency % 2 == 1)
  `LPW_ASSERT(LookupOddOnly_A, !lookup_o || (phase_i && !init_i))
  `LPW_ASSERT(WriteOddOnly_A, !write_o || phase_i)
  `LPW_ASSERT(NoLookupWhileHost_A, !(lookup_o && host_busy_i))
  `LPW_ASSERT(QuietInInit_A,
              !init_i || !(ref_tready_o || update_valid_q || match_valid_q != '0 || write_o))
  `LPW_ASSERT_IMPL(HoldWhileWaiting_A, update_valid_q && !take, !ref_tready_o)
  `LPW_ASSERT_NEXT(LookupThenMatch_A, lookup_o, match_valid_q[0])
  `LPW_ASSERT_NEXT(MatchThenWrite_A, match_now, write_o || unknown_o)
  `LPW_ASSERT_KNOWN(ReadyKnown_A, ref_tready_o)
  `LPW_ASSERT_KNOWN(WriteKnown_A, {write_o, lookup_o})
  `LPW_COVER(BackToBack_C, take && load)

endmodule
