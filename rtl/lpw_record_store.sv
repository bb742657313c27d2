// Order records and the walker view, with record readback for the control port.
`include "lpw_assert.svh"

module lpw_record_store #(
  parameter int unsigned NumRecords = lpw_pkg::NumRecords,
  localparam int unsigned PtrW = $clog2(NumRecords)
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              init_i,
  input  logic                   [    11:0] init_addr_i,
  // pipeline read, data two cycles later
  input  logic                              re_i,
  input  logic                   [PtrW-1:0] raddr_i,
  output lpw_pkg::order_record_t            rdata_o,
  // record write, the walker entry follows from it
  input  logic                              we_i,
  input  logic                   [PtrW-1:0] waddr_i,
  input  lpw_pkg::order_record_t            wdata_i,
  // TBL_RECORD readback
  input  logic                              tbl_req_valid_i,
  input  lpw_pkg::tbl_req_t                 tbl_req_i,
  output logic                              tbl_rsp_valid_o,
  output lpw_pkg::tbl_rsp_t                 tbl_rsp_o
);

  import lpw_pkg::*;

  localparam int unsigned WalkerBanks = 8;
  localparam int unsigned WalkerDepth = NumRecords / WalkerBanks;
  localparam int unsigned WalkerAddrW = $clog2(WalkerDepth);
  localparam int unsigned RecordW = $bits(order_record_t);
  localparam int unsigned WalkerW = $bits(walker_entry_t);
  localparam int unsigned WalkerWord = (RecordW + 31) / 32;  // first data word of the entry

  logic                                         readback_pending_q;
  logic          [       PtrW-1:0]              readback_ptr_q;
  logic                                         readback_issue;
  logic                                         readback_wait_q;  // record read in its row stage
  logic                                         readback_data_q;
  logic                                         readback_error_q;
  logic          [            2:0]              readback_bank_q;
  logic          [WalkerBanks-1:0][WalkerW-1:0] walker_rdata;
  logic          [    WalkerW-1:0]              walker_entry_q;
  walker_entry_t                                walker_wdata;

  // RECORDS
  // Readback takes the read port in a cycle the pipeline leaves free. The
  // record RAM has its row multiplexer registered, so every read returns two
  // cycles after it is issued.
  assign readback_issue = readback_pending_q && !re_i;

  lpw_ram_1r1w #(
    .Depth    (NumRecords),
    .Width    (RecordW),
    .ReadStage(1'b1)
  ) u_records (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (re_i || readback_issue),
    .raddr_i(re_i ? raddr_i : readback_ptr_q),
    .rdata_o(rdata_o),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .wdata_i(wdata_i)
  );

  // WALKER VIEW
  // Eight banks of one entry a word, so an entry is written without a read and
  // the sweep clears the view in NumRecords / 8 cycles.
  assign walker_wdata.live = (wdata_i.state == REC_LIVE);
  assign walker_wdata.cancel_pending = wdata_i.cancel_pending;
  assign walker_wdata.session = wdata_i.session;
  assign walker_wdata.account = wdata_i.account;

  for (genvar b = 0; b < WalkerBanks; b++) begin : g_walker
    logic                            bank_we;
    logic          [WalkerAddrW-1:0] bank_waddr;
    walker_entry_t                   bank_wdata;

    always_comb begin
      bank_we    = we_i && (waddr_i[2:0] == 3'(b));
      bank_waddr = waddr_i[PtrW-1:3];
      bank_wdata = walker_wdata;
      if (init_i) begin
        bank_we    = (32'(init_addr_i) < WalkerDepth);
        bank_waddr = init_addr_i[WalkerAddrW-1:0];
        bank_wdata = '0;
      end
    end

    lpw_ram_1r1w #(
      .Depth(WalkerDepth),
      .Width(WalkerW)
    ) u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (readback_issue),
      .raddr_i(readback_ptr_q[PtrW-1:3]),
      .rdata_o(walker_rdata[b]),
      .we_i   (bank_we),
      .waddr_i(bank_waddr),
      .wdata_i(bank_wdata)
    );
  end

  // TABLE ACCESS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_pending_q <= 1'b0;
      readback_ptr_q     <= '0;
      readback_wait_q    <= 1'b0;
      readback_data_q    <= 1'b0;
      readback_error_q   <= 1'b0;
      readback_bank_q    <= '0;
    end else begin
      readback_wait_q  <= readback_issue;
      readback_data_q  <= readback_wait_q;
      readback_error_q <= 1'b0;
      if (readback_issue) begin
        readback_pending_q <= 1'b0;
        readback_bank_q    <= readback_ptr_q[2:0];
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

  always_ff @(posedge clk_i) begin
    if (readback_wait_q) begin
      walker_entry_q <= walker_rdata[readback_bank_q];
    end
  end

  always_comb begin
    tbl_rsp_valid_o = readback_data_q || readback_error_q;
    tbl_rsp_o       = '0;
    tbl_rsp_o.error = readback_error_q;
    // The record RAM is not swept, so a pointer whose walker entry is not live reads as zero
    if (readback_data_q && walker_entry_q[WalkerW-1]) begin
      tbl_rsp_o.rdata[RecordW-1:0] = rdata_o;
      tbl_rsp_o.rdata[32*WalkerWord+:WalkerW] = walker_entry_q;
    end
  end

  // UNUSED INPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{tbl_req_i.wdata, tbl_req_i.index};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
  `LPW_ASSERT_STATIC(RecordsPowerOfTwo_A, NumRecords == (1 << PtrW))
  `LPW_ASSERT_STATIC(LiveIsTopBit_A, WalkerW == 1 + 1 + SessionW + AccountW)
  `LPW_ASSERT_STATIC(WalkerSweepFits_A, (WalkerDepth <= 4096) && (WalkerDepth >= 1))
  `LPW_ASSERT_IMPL(NoWriteDuringSweep_A, init_i, !we_i)
  `LPW_ASSERT_IMPL(ReadbackNotDuringRead_A, readback_issue, !re_i)
  `LPW_ASSERT_KNOWN(ControlKnown_A, {re_i, we_i})

endmodule
