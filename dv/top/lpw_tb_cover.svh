// REGISTER READBACK AND ERROR RESPONSES
task automatic expect_reg(logic [15:0] addr, logic [31:0] expected, string name);
  logic [31:0] value;
  reg_read(addr, value);
  if (value !== expected)
    error($sformatf("cover registers: %s reads %h, expected %h", name, value, expected));
endtask

task automatic test_cover_registers();
  logic [31:0] stall_limit;
  logic [31:0] value;
  directed_setup(4);
  axil.bready_pct = 40;

  // Read-write registers read back the bits of their fields
  expect_reg(RegVersion, 32'h0001_0000, "VERSION");
  reg_read(RegStallLimit, stall_limit);
  reg_write(RegStallLimit, 32'h0000_0123);
  expect_reg(RegStallLimit, 32'h0000_0123, "STALL_LIMIT");
  reg_write(RegStallLimit, stall_limit);
  reg_write(RegAuditHigh, 20);
  expect_reg(RegAuditHigh, 20, "AUDIT_HIGH");
  reg_write(RegAuditHigh, 16);
  reg_write(RegTblSel, 32'h0000_0003);
  expect_reg(RegTblSel, 32'h0000_0003, "TBL_SEL");
  reg_write(RegTblIndex, 32'h0000_0123);
  expect_reg(RegTblIndex, 32'h0000_0123, "TBL_INDEX");
  set_mode_now(2, MODE_MONITOR);
  expect_reg(RegMode + 16'(4 * 2), 32'(MODE_MONITOR), "MODE 2");
  set_mode_now(2, MODE_ENFORCE);
  expect_reg(RegMode + 16'(4 * 2), 32'(MODE_ENFORCE), "MODE 2");

  // Kill registers, with an order of a killed and of a live session
  reg_write(RegKillSession, 32'h0000_00A5);
  expect_reg(RegKillSession, 32'h0000_00A5, "KILL_SESSION");
  void'(send_new(0, 0, 0, 0, 32'h0D00_0001, 100, 5, 500));
  void'(send_new(1, 1, 0, 0, 32'h0D00_0002, 100, 5, 500));
  drain();
  reg_write(RegKillSession, 0);
  expect_reg(RegKillSession, 0, "KILL_SESSION");
  reg_write(RegKillGlobal, 1);
  expect_reg(RegKillGlobal, 1, "KILL_GLOBAL");
  void'(send_new(2, 3, 0, 0, 32'h0D00_0003, 100, 5, 500));
  drain();
  reg_write(RegKillGlobal, 0);
  expect_reg(RegKillGlobal, 0, "KILL_GLOBAL");

  // Unmapped and read-only addresses answer SLVERR, and an unmapped read returns zero
  axil.results.delete();
  axil.write_slverr(16'h0034, 32'hFFFF_FFFF);
  axil.write_slverr(RegLiveOrders, 32'h0000_0005);
  axil.write_slverr(RegVersion, 32'h0000_0007);
  axil.read_slverr(16'h0038);
  axil_sync();
  value = axil.results.size() != 0 ? axil.results.pop_front() : 32'hDEAD_BEEF;
  if (value !== '0) error($sformatf("cover registers: unmapped read returned %h", value));
  expect_reg(RegVersion, 32'h0001_0000, "VERSION after a write");

  // Counter clear, then the counters against the model
  void'(send_new(4, 4, 0, 0, 32'h0D00_0004, 100, 0, 500));
  void'(send_new(5, 5, 0, 0, 32'h0D00_0005, 100, 5, 500));
  drain();
  reg_write(RegCtrl, 32'h0000_0002);
  expect_reg(RegRejectCount, 0, "REJECT_COUNT0 after clear");
  expect_reg(RegRejectCount + 16'(4 * int'(RSN_QTY_ZERO)), 0, "REJECT_COUNT QTY_ZERO after clear");
  void'(send_new(6, 6, 0, 0, 32'h0D00_0006, 100, 0, 500));
  drain();
  expect_reg(RegRejectCount + 16'(4 * int'(RSN_QTY_ZERO)), 1, "REJECT_COUNT QTY_ZERO");
  close_all();
  axil.bready_pct = 100;
  check_state(4);
endtask

// CLOSE AHEAD OF A CANCEL OR REPLACE
// A full fill is swept from one cycle to eleven ahead of a cancel or replace of its order, so
// in some rounds the index still holds the key at the lookup and the close reaches the
// serializer first.
task automatic test_cover_close_ahead();
  int near_unknown;
  int accepted;
  directed_setup(4);
  near_unknown = 0;
  accepted = 0;
  for (int round = 0; round < 24; round++) begin
    int unsigned token;
    longint seq;
    longint grant;
    longint fill_cycle;
    bit replace;
    token   = 32'h0E00_0000 + round;
    replace = round % 2 == 1;
    void'(send_new(0, 0, 0, 0, token, 100, 10, 10));
    drain();
    even_cycle();
    report(0, RPT_FILL, 0, token, 10, 0);
    repeat (round / 2) @(negedge clk);
    seq = replace ? send_replace(0, 0, 0, token, 100, 20, 10) : send_cancel(0, 0, token);
    @(negedge clk);
    while (strat[0].busy()) @(negedge clk);
    grant = order_grant_of(header_end[0]);
    drain();
    fill_cycle = report_cycle_of(report_end[0]);
    if (verdict_is(0, seq, RSN_UNKNOWN_TOKEN) && fill_cycle < grant && fill_cycle >= grant - 5)
      near_unknown++;
    if (verdict_is(0, seq, RSN_ACCEPT)) accepted++;

    // Answer whatever stayed open; an answer for a freed key changes nothing
    if (replace) report(0, RPT_EXCH_REJECT, MSG_REPLACE, token, 0, 0);
    report(0, RPT_CANCEL_ACK, 0, token, 0, 0);
    drain();
  end
  $display("cover close ahead: %0d closed one or two slots ahead, %0d accepted", near_unknown,
           accepted);
  if (near_unknown == 0) error("cover close ahead: no close landed one or two slots ahead");
  if (accepted == 0) error("cover close ahead: no cancel or replace was ahead of its fill");
  expect_records_in_use(0, "cover close ahead");
  check_state(4);
endtask

task automatic run_cover_test(string name, output bit found);
  found = 1;
  case (name)
    "cover_registers": test_cover_registers();
    "cover_close_ahead": test_cover_close_ahead();
    default: found = 0;
  endcase
endtask
