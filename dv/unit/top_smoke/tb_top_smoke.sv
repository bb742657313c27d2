// Bring-up test of the gate through its top-level ports.
module tb_top_smoke #(
  parameter int unsigned NumAccounts = 512,
  parameter int unsigned InstBuckets = 4096,
  parameter int unsigned PosSets = 4096,
  parameter int unsigned IdxBuckets = 4096,
  parameter int unsigned NumRecords = 32768,
  parameter int Timeout = 40000
);

  // The sweep clears the deepest table one word a cycle, with the walker view
  // packed eight records a word
  function automatic int unsigned deepest_table();
    int unsigned depth = NumAccounts;
    if (InstBuckets > depth) depth = InstBuckets;
    if (PosSets > depth) depth = PosSets;
    if (IdxBuckets > depth) depth = IdxBuckets;
    if (NumRecords / 8 > depth) depth = NumRecords / 8;
    return depth;
  endfunction

  localparam int unsigned SweepCycles = deepest_table();

  // REGISTER MAP AND CODES
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCtrl = 16'h0008;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [15:0] RegStallLimit = 16'h001C;
  localparam logic [15:0] RegLiveOrders = 16'h0020;
  localparam logic [15:0] RegTblSel = 16'h0040;
  localparam logic [15:0] RegTblIndex = 16'h0044;
  localparam logic [15:0] RegTblCmd = 16'h0048;
  localparam logic [15:0] RegTblData = 16'h0080;
  localparam logic [15:0] RegRejectCount = 16'h0100;
  localparam logic [15:0] RegMode = 16'h1000;

  localparam int TblInstrument = 1;
  localparam int TblSessionCfg = 3;
  localparam int TblAccountLim = 4;
  localparam int TblSessionRate = 5;
  localparam int TblMode = 12;
  localparam int TblFirmLim = 10;

  localparam int ReasonAccept = 0;
  localparam int ReasonCreditLimit = 33;
  localparam int AudVerdict = 1;
  localparam int AudTimeBase = 3;
  localparam int KindNew = 1;
  localparam int VerdictLatency = 12;
  localparam int ResetSyncCycles = 2;

  // SETUP VALUES
  localparam int Port = 0;
  localparam int Session = 1;
  localparam int Account = 3;
  localparam logic [31:0] Instrument = 32'h0000_1234;
  localparam longint CreditLimit = 5000;
  localparam longint BigLimit = 1_000_000;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  longint unsigned cycle = 0;

  logic [7:0] strat_tvalid = '0;
  logic [7:0] strat_tready;
  logic [7:0][63:0] strat_tdata = '0;
  logic [7:0] strat_tlast = '0;
  logic [7:0] rej_tvalid;
  logic [7:0][63:0] rej_tdata;
  logic [7:0] rej_tlast;
  logic [7:0] sess_tvalid;
  logic [7:0][63:0] sess_tdata;
  logic [7:0] sess_tlast;
  logic [7:0] sess_tuser;
  logic [7:0] rpt_tready;
  logic ref_tready;
  logic aud_tvalid;
  logic [63:0] aud_tdata;
  logic aud_tlast;
  logic awvalid = 1'b0;
  logic awready;
  logic [15:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [15:0] araddr = '0;
  logic rvalid;
  logic [31:0] rdata;
  logic [1:0] rresp;

  lpw_top #(
    .NumAccounts(NumAccounts),
    .InstBuckets(InstBuckets),
    .PosSets    (PosSets),
    .IdxBuckets (IdxBuckets),
    .NumRecords (NumRecords)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .time_i         (cycle),
    .strat_tvalid_i (strat_tvalid),
    .strat_tready_o (strat_tready),
    .strat_tdata_i  (strat_tdata),
    .strat_tlast_i  (strat_tlast),
    .rej_tvalid_o   (rej_tvalid),
    .rej_tready_i   ('1),
    .rej_tdata_o    (rej_tdata),
    .rej_tlast_o    (rej_tlast),
    .sess_tvalid_o  (sess_tvalid),
    .sess_tready_i  ('1),
    .sess_tdata_o   (sess_tdata),
    .sess_tlast_o   (sess_tlast),
    .sess_tuser_o   (sess_tuser),
    .rpt_tvalid_i   ('0),
    .rpt_tready_o   (rpt_tready),
    .rpt_tdata_i    ('0),
    .rpt_tlast_i    ('0),
    .ref_tvalid_i   (1'b0),
    .ref_tready_o   (ref_tready),
    .ref_tdata_i    ('0),
    .ref_tlast_i    (1'b0),
    .aud_tvalid_o   (aud_tvalid),
    .aud_tready_i   (1'b1),
    .aud_tdata_o    (aud_tdata),
    .aud_tlast_o    (aud_tlast),
    .axil_awvalid_i (awvalid),
    .axil_awready_o (awready),
    .axil_awaddr_i  (awaddr),
    .axil_awprot_i  ('0),
    .axil_wvalid_i  (wvalid),
    .axil_wready_o  (wready),
    .axil_wdata_i   (wdata),
    .axil_wstrb_i   (wstrb),
    .axil_bvalid_o  (bvalid),
    .axil_bready_i  (1'b1),
    .axil_bresp_o   (bresp),
    .axil_arvalid_i (arvalid),
    .axil_arready_o (arready),
    .axil_araddr_i  (araddr),
    .axil_arprot_i  ('0),
    .axil_rvalid_o  (rvalid),
    .axil_rready_i  (1'b1),
    .axil_rdata_o   (rdata),
    .axil_rresp_o   (rresp),
    .kill_global_ai (1'b0),
    .kill_session_ai('0)
  );

  always #5 clk = !clk;

  always_ff @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // MONITORS
  typedef struct {
    logic [63:0] data;
    logic last;
    logic user;
    longint unsigned cycle;
  } beat_t;

  beat_t session_beats[$];
  beat_t reject_beats[$];
  beat_t audit_beats[$];
  longint unsigned header_cycles[$];  // cycle of each message's last header beat
  int strategy_beat = 0;
  longint unsigned first_strategy_ready = 0;

  always @(posedge clk) begin
    if (rst_ni) begin
      if (first_strategy_ready == 0 && strat_tready != 0) first_strategy_ready = cycle;
      if (strat_tvalid[Port] && strat_tready[Port]) begin
        if (strategy_beat == 3) header_cycles.push_back(cycle);
        strategy_beat = strat_tlast[Port] ? 0 : strategy_beat + 1;
      end
      for (int s = 0; s < 8; s++) begin
        if (sess_tvalid[s]) begin
          if (s == Session) begin
            session_beats.push_back('{sess_tdata[s], sess_tlast[s], sess_tuser[s], cycle});
          end else begin
            fail($sformatf("unexpected beat on session %0d", s));
          end
        end
      end
      for (int p = 0; p < 8; p++) begin
        if (rej_tvalid[p]) begin
          if (p == Port) begin
            reject_beats.push_back('{rej_tdata[p], rej_tlast[p], 1'b0, cycle});
          end else begin
            fail($sformatf("unexpected reject on port %0d", p));
          end
        end
      end
      if (aud_tvalid) audit_beats.push_back('{aud_tdata, aud_tlast, 1'b0, cycle});
    end
  end

  // BUS TASKS
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [1:0] expect_resp = 2'b00);
    int waited = 0;
    @(negedge clk);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = addr;
    wdata   = data;
    wstrb   = 4'hF;
    #1;
    while (!(awready && wready)) begin
      @(negedge clk);
      #1;
      if (++waited > 100) begin
        fail($sformatf("write to %h not accepted", addr));
        break;
      end
    end
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    waited  = 0;
    while (!bvalid && waited++ < 100) @(negedge clk);
    if (!bvalid) fail($sformatf("no write response for %h", addr));
    else if (bresp !== expect_resp) fail($sformatf("write %h response %0d", addr, bresp));
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data);
    int waited = 0;
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    #1;
    while (!arready) begin
      @(negedge clk);
      #1;
      if (++waited > 100) begin
        fail($sformatf("read of %h not accepted", addr));
        break;
      end
    end
    @(posedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    waited  = 0;
    while (!rvalid && waited++ < 100) @(negedge clk);
    data = rdata;
    if (!rvalid) fail($sformatf("no read response for %h", addr));
    else if (rresp !== 2'b00) fail($sformatf("read %h response %0d", addr, rresp));
    @(negedge clk);
  endtask

  // TABLE ACCESS
  logic [511:0] entry;

  task automatic put_field(input int lsb, input int width, input logic [63:0] value);
    for (int i = 0; i < width; i++) entry[lsb+i] = value[i];
  endtask

  task automatic table_command(input int table_id, input int index, input int command);
    logic [31:0] status;
    int polls = 0;
    axil_write(RegTblSel, 32'(table_id));
    axil_write(RegTblIndex, 32'(index));
    if (command == 2) begin
      for (int w = 0; w < 16; w++) axil_write(RegTblData + 16'(4 * w), entry[32*w+:32]);
    end
    axil_write(RegTblCmd, 32'(command));
    do begin
      axil_read(RegTblCmd, status);
    end while (status[31] &&
    polls++
    < 200);
    if (status[31]) fail($sformatf("table %0d index %0d still busy", table_id, index));
    if (status[30]) fail($sformatf("table %0d index %0d error", table_id, index));
    if (command == 1) begin
      for (int w = 0; w < 16; w++) axil_read(RegTblData + 16'(4 * w), entry[32*w+:32]);
    end
  endtask

  // CRC-32C, bit-serial over the instrument ID in little-endian byte order
  function automatic logic [31:0] crc32c_le32(input logic [31:0] value);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 32; i++) begin
      crc = ((crc[0] ^ value[i]) ? 32'h82F6_3B78 : 32'd0) ^ (crc >> 1);
    end
    return ~crc;
  endfunction

  // STRATEGY MESSAGES
  task automatic send_new(input logic [31:0] token, input logic [31:0] quantity,
                          input longint price, output logic [63:0] beats[8]);
    int waited;
    beats[0] = {token, 8'd0, 8'd0, 8'(Session), 8'h01};
    beats[1] = {quantity, Instrument};
    beats[2] = price;
    beats[3] = {32'hC11E_0000, token};
    for (int b = 4; b < 8; b++) beats[b] = {$urandom(), $urandom()};
    for (int b = 0; b < 8; b++) begin
      @(negedge clk);
      strat_tvalid[Port] = 1'b1;
      strat_tdata[Port]  = beats[b];
      strat_tlast[Port]  = (b == 7);
      #1;
      waited = 0;
      while (!strat_tready[Port] &&
      waited++
      < 200) begin
        @(negedge clk);
        #1;
      end
      if (!strat_tready[Port]) fail($sformatf("strategy beat %0d not taken", b));
      @(posedge clk);
    end
    @(negedge clk);
    strat_tvalid[Port] = 1'b0;
    strat_tlast[Port]  = 1'b0;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // CHECKS
  task automatic check_forwarded(input logic [63:0] beats[8], input logic abort);
    if (session_beats.size() != 8) begin
      fail($sformatf("session %0d carried %0d beats, expected 8", Session, session_beats.size()));
    end else begin
      for (int b = 0; b < 8; b++) begin
        if (session_beats[b].data !== beats[b]) fail($sformatf("session beat %0d data", b));
        if (session_beats[b].last !== (b == 7)) fail($sformatf("session beat %0d tlast", b));
      end
      if (session_beats[7].user !== abort) begin
        fail($sformatf("final beat tuser %b, expected %b", session_beats[7].user, abort));
      end
    end
    session_beats.delete();
  endtask

  task automatic check_verdict_record(input int first_beat, input logic [31:0] token,
                                      input int reason, input logic accept, input longint credit,
                                      input longint unsigned verdict_cycle);
    logic [63:0] beat0;
    logic [63:0] beat1;
    if (audit_beats.size() < first_beat + 2) begin
      fail("verdict record missing");
      return;
    end
    beat0 = audit_beats[first_beat].data;
    beat1 = audit_beats[first_beat+1].data;
    if (audit_beats[first_beat].last || !audit_beats[first_beat+1].last) fail("record framing");
    if (beat0[15:0] !== 16'(verdict_cycle)) begin
      fail($sformatf("record time %0d, expected %0d", beat0[15:0], 16'(verdict_cycle)));
    end
    if (beat0[17:16] !== 2'(AudVerdict)) fail("record type");
    if (beat0[20:18] !== 3'(Port)) fail("record port");
    if (beat0[23:21] !== 3'(Session)) fail("record session");
    if (beat0[29:24] !== 6'(reason)) fail($sformatf("record reason %0d", beat0[29:24]));
    if (beat0[31:30] !== 2'(KindNew)) fail("record kind");
    if (beat0[63:32] !== token) fail("record token");
    if (beat1[62:0] !== 63'(credit)) fail($sformatf("record credit used %0d", beat1[62:0]));
    if (beat1[63] !== accept) fail("record accept bit");
  endtask

  // TEST
  logic [63:0] order1[8];
  logic [63:0] order2[8];
  logic [31:0] value;
  longint unsigned release_cycle;
  longint unsigned accept_cycle;
  longint unsigned first_verdict;
  longint unsigned second_verdict;
  int bucket;

  initial begin
    // Reset, with the control port asked for a read and a write the whole time.
    // The reset input starts high so that its falling edge resets every
    // randomly initialized flop at once.
    #1 rst_ni = 1'b0;
    repeat (5) @(negedge clk);
    rst_ni  = 1'b1;
    arvalid = 1'b1;
    araddr  = RegStatus;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = RegStallLimit;
    wdata   = 32'd256;
    wstrb   = 4'hF;
    @(posedge clk);
    release_cycle = cycle;
    accept_cycle  = 0;
    while (accept_cycle == 0 && cycle < release_cycle + SweepCycles + 100) begin
      @(negedge clk);
      #1;
      if (arready || awready) begin
        accept_cycle = cycle;
      end else if (strat_tready != 0 || rpt_tready != 0 || ref_tready || aud_tvalid ||
                   sess_tvalid != 0 || rej_tvalid != 0) begin
        fail("a port is active during the init sweep");
      end
    end
    if (accept_cycle != release_cycle + ResetSyncCycles + SweepCycles) begin
      fail($sformatf(
           "control port opened %0d cycles after reset, expected %0d",
           accept_cycle - release_cycle,
           ResetSyncCycles + SweepCycles
           ));
    end
    @(posedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    wait_cycles(10);
    // Every input port opens in cycle 0, the cycle the control port opens.
    if (first_strategy_ready != accept_cycle) begin
      fail($sformatf(
           "strategy tready rose in cycle %0d, expected %0d", first_strategy_ready, accept_cycle
           ));
    end

    // Identity and status
    axil_read(RegId, value);
    if (value !== 32'h4C50_5752) fail($sformatf("ID %h", value));
    axil_read(RegStatus, value);
    if (value[0] !== 1'b1) fail("STATUS.init_done low after the sweep");
    if (value[3:1] !== 3'b000 || value[15:8] !== 8'd0) fail($sformatf("STATUS %h", value));

    // Session configuration of port 0, session 1
    entry = '0;
    put_field(0, 9, 64'(Account));
    put_field(9, 1, 64'd1);
    table_command(TblSessionCfg, Port * 8 + Session, 2);

    // Account limits
    entry = '0;
    put_field(0, 64, 64'(CreditLimit));
    put_field(64, 64, 64'(BigLimit));
    put_field(128, 64, 64'(BigLimit));
    put_field(192, 64, 64'(BigLimit));
    put_field(256, 64, 64'(-BigLimit));
    put_field(320, 32, 64'd1000);
    put_field(352, 1, 64'd1);
    put_field(353, 1, 64'd1);
    put_field(360, 8, 64'hFF);
    table_command(TblAccountLim, Account, 2);

    // Firm limit and session rate off
    entry = '0;
    put_field(0, 64, 64'(BigLimit * BigLimit));
    table_command(TblFirmLim, 0, 2);
    entry = '0;
    table_command(TblSessionRate, Session, 2);

    // Instrument in way 0, slot 0 of its bucket, lot size one, collar off
    bucket = int'(crc32c_le32(Instrument) & 32'(InstBuckets - 1));
    entry  = '0;
    put_field(0, 32, 64'(Instrument));
    put_field(32, 1, 64'd1);
    put_field(64, 32, 64'd1);
    put_field(96, 32, 64'hFFFF_FFFF);
    table_command(TblInstrument, bucket * 2, 2);

    axil_write(RegMode + 16'(4 * Account), 32'd0);

    // Commit and wait for the bank copy
    axil_write(RegCtrl, 32'd1);
    for (int polls = 0; polls < 2000; polls++) begin
      axil_read(RegStatus, value);
      if (!value[1]) break;
    end
    if (value[1]) fail("commit still busy");

    entry = '0;
    table_command(TblSessionCfg, Port * 8 + Session, 1);
    if (entry[8:0] !== 9'(Account) || entry[9] !== 1'b1) fail("session configuration readback");
    wait_cycles(20);

    // First order of 10 at 100 is accepted and forwarded whole
    session_beats.delete();
    audit_beats.delete();
    header_cycles.delete();
    send_new(32'h55, 32'd10, 64'sd100, order1);
    wait_cycles(60);
    check_forwarded(order1, 1'b0);
    if (reject_beats.size() != 0) fail("reject for an accepted order");
    if (header_cycles.size() != 1) fail("header not seen");
    first_verdict = header_cycles[0] + VerdictLatency;
    // The first record after reset carries a time base
    if (audit_beats.size() != 4) begin
      fail($sformatf("%0d audit beats after the first order, expected 4", audit_beats.size()));
    end else begin
      if (audit_beats[0].data[17:16] !== 2'(AudTimeBase) || audit_beats[0].last) begin
        fail("time-base record beat 0");
      end
      if (audit_beats[1].data !== 64'(first_verdict) || !audit_beats[1].last) begin
        fail($sformatf("time-base time %0d, expected %0d", audit_beats[1].data, first_verdict));
      end
      check_verdict_record(2, 32'h55, ReasonAccept, 1'b1, 10 * 100, first_verdict);
      if (audit_beats[0].cycle != first_verdict + 1) begin
        fail($sformatf(
             "first audit beat in cycle %0d, expected %0d", audit_beats[0].cycle, first_verdict + 1
             ));
      end
    end

    // A second order of 100 at 100 would take credit used to 11,000 against 5,000
    audit_beats.delete();
    header_cycles.delete();
    send_new(32'h56, 32'd100, 64'sd100, order2);
    wait_cycles(60);
    check_forwarded(order2, 1'b1);
    second_verdict = header_cycles.size() ? header_cycles[0] + VerdictLatency : 0;
    check_verdict_record(0, 32'h56, ReasonCreditLimit, 1'b0, 10 * 100, second_verdict);
    if (audit_beats.size() != 2) begin
      fail($sformatf("%0d audit beats, expected 2", audit_beats.size()));
    end else if (audit_beats[0].cycle != second_verdict + 1) begin
      fail($sformatf(
           "audit record in cycle %0d, expected %0d", audit_beats[0].cycle, second_verdict + 1));
    end
    if (reject_beats.size() != 2) begin
      fail($sformatf("%0d reject beats, expected 2", reject_beats.size()));
    end else begin
      if (reject_beats[0].data !== {32'h56, 8'h01, 2'b00, 6'(ReasonCreditLimit), 8'(Session), 8'h04})
      begin
        fail($sformatf("reject beat 0 %h", reject_beats[0].data));
      end
      if (reject_beats[0].cycle != second_verdict + 1 || reject_beats[0].last) begin
        fail($sformatf(
             "reject beat 0 in cycle %0d, expected %0d", reject_beats[0].cycle, second_verdict + 1
             ));
      end
      if (reject_beats[1].data !== 64'(second_verdict) || !reject_beats[1].last) begin
        fail($sformatf("reject time %0d, expected %0d", reject_beats[1].data, second_verdict));
      end
    end

    // Mode registers across the range, each read back at its own address and
    // some through the mode table, then the account of the test set back to
    // enforce
    for (int a = 0; a < int'(NumAccounts); a++) begin
      axil_write(RegMode + 16'(4 * a), 32'((a * 7 + 1) % 4));
    end
    for (int a = 0; a < int'(NumAccounts); a++) begin
      axil_read(RegMode + 16'(4 * a), value);
      if (value !== 32'((a * 7 + 1) % 4)) fail($sformatf("MODE%0d reads %0d", a, value));
      if (a < 2 || a == int'(NumAccounts) - 1) begin
        table_command(TblMode, a, 1);
        if (entry[1:0] !== 2'((a * 7 + 1) % 4))
          fail($sformatf("mode table entry %0d reads %0d", a, entry[1:0]));
      end
    end
    axil_write(RegMode + 16'(4 * NumAccounts), 32'd1, 2'b10);
    axil_write(RegMode + 16'(4 * Account), 32'd0);

    // Counters and live orders
    axil_read(RegRejectCount + 16'(4 * ReasonAccept), value);
    if (value !== 32'd1) fail($sformatf("accept counter %0d", value));
    axil_read(RegRejectCount + 16'(4 * ReasonCreditLimit), value);
    if (value !== 32'd1) fail($sformatf("credit-limit counter %0d", value));
    axil_read(RegLiveOrders, value);
    if (value !== 32'd1) fail($sformatf("live orders %0d", value));

    if (errors == 0) begin
      $display("TEST PASSED: accept and credit-limit reject, verdicts at cycles %0d and %0d",
               first_verdict, second_verdict);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    wait (cycle > Timeout);
    $display("TEST FAILED: timeout at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
