// Reset and short mixed stream for the synthesized netlist and the RTL of lpw_top.
`timescale 1ns / 100ps

// Plain Verilog on purpose: Icarus runs it on the netlist and Verilator on the
// RTL, and the two transfer logs are compared line by line.
module lpw_gls_tb #(
    parameter int unsigned NumAccounts = 4,
    parameter int unsigned InstBuckets = 4,
    parameter int unsigned PosSets     = 8,
    parameter int unsigned IdxBuckets  = 8,
    parameter int unsigned NumRecords  = 128
);

  // REGISTERS AND CODES
  localparam [15:0] RegCtrl = 16'h0008;
  localparam [15:0] RegStatus = 16'h000C;
  localparam [15:0] RegTblSel = 16'h0040;
  localparam [15:0] RegTblIndex = 16'h0044;
  localparam [15:0] RegTblCmd = 16'h0048;
  localparam [15:0] RegTblData = 16'h0080;
  localparam [15:0] RegMode = 16'h1000;

  localparam integer TblInstrument = 1;
  localparam integer TblRefPrice = 2;
  localparam integer TblSessionCfg = 3;
  localparam integer TblAccountLim = 4;
  localparam integer TblAccountState = 6;
  localparam integer TblFirmLim = 10;

  localparam [7:0] MsgNew = 8'h01;
  localparam [7:0] MsgCancel = 8'h03;
  localparam [7:0] RptFill = 8'h11;
  localparam [7:0] RptCancelAck = 8'h12;

  localparam integer ResetCycles = 10;
  localparam integer InitWait = 300;
  localparam integer Timeout = 20000;

  // CLOCK AND PORTS
  reg clk = 1'b0;
  reg rst_ni = 1'b1;
  integer cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  reg  [  7:0] strat_tvalid = 8'h0;
  wire [  7:0] strat_tready;
  reg  [511:0] strat_tdata = 512'h0;
  reg  [  7:0] strat_tlast = 8'h0;
  wire [  7:0] rej_tvalid;
  reg  [  7:0] rej_tready = 8'hFF;
  wire [511:0] rej_tdata;
  wire [  7:0] rej_tlast;
  wire [  7:0] sess_tvalid;
  reg  [  7:0] sess_tready = 8'hFF;
  wire [511:0] sess_tdata;
  wire [  7:0] sess_tlast;
  wire [  7:0] sess_tuser;
  reg  [  7:0] rpt_tvalid = 8'h0;
  wire [  7:0] rpt_tready;
  reg  [511:0] rpt_tdata = 512'h0;
  reg  [  7:0] rpt_tlast = 8'h0;
  reg          ref_tvalid = 1'b0;
  wire         ref_tready;
  reg  [ 63:0] ref_tdata = 64'h0;
  reg          ref_tlast = 1'b0;
  wire         aud_tvalid;
  reg          aud_tready = 1'b1;
  wire [ 63:0] aud_tdata;
  wire         aud_tlast;
  reg          axil_awvalid = 1'b0;
  wire         axil_awready;
  reg  [ 15:0] axil_awaddr = 16'h0;
  reg          axil_wvalid = 1'b0;
  wire         axil_wready;
  reg  [ 31:0] axil_wdata = 32'h0;
  wire         axil_bvalid;
  reg          axil_bready = 1'b1;
  wire [  1:0] axil_bresp;
  reg          axil_arvalid = 1'b0;
  wire         axil_arready;
  reg  [ 15:0] axil_araddr = 16'h0;
  wire         axil_rvalid;
  reg          axil_rready = 1'b1;
  wire [ 31:0] axil_rdata;
  wire [  1:0] axil_rresp;
  reg  [ 63:0] time_ns = 64'h0000_0123_0000_0000;

  always @(posedge clk) time_ns <= time_ns + 64'd1;

  // DUT
`ifdef LPW_GLS_NETLIST
  lpw_top u_dut (
`else
  lpw_top #(
      .NumAccounts(NumAccounts),
      .InstBuckets(InstBuckets),
      .PosSets    (PosSets),
      .IdxBuckets (IdxBuckets),
      .NumRecords (NumRecords)
  ) u_dut (
`endif
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .time_i         (time_ns),
      .strat_tvalid_i (strat_tvalid),
      .strat_tready_o (strat_tready),
      .strat_tdata_i  (strat_tdata),
      .strat_tlast_i  (strat_tlast),
      .rej_tvalid_o   (rej_tvalid),
      .rej_tready_i   (rej_tready),
      .rej_tdata_o    (rej_tdata),
      .rej_tlast_o    (rej_tlast),
      .sess_tvalid_o  (sess_tvalid),
      .sess_tready_i  (sess_tready),
      .sess_tdata_o   (sess_tdata),
      .sess_tlast_o   (sess_tlast),
      .sess_tuser_o   (sess_tuser),
      .rpt_tvalid_i   (rpt_tvalid),
      .rpt_tready_o   (rpt_tready),
      .rpt_tdata_i    (rpt_tdata),
      .rpt_tlast_i    (rpt_tlast),
      .ref_tvalid_i   (ref_tvalid),
      .ref_tready_o   (ref_tready),
      .ref_tdata_i    (ref_tdata),
      .ref_tlast_i    (ref_tlast),
      .aud_tvalid_o   (aud_tvalid),
      .aud_tready_i   (aud_tready),
      .aud_tdata_o    (aud_tdata),
      .aud_tlast_o    (aud_tlast),
      .axil_awvalid_i (axil_awvalid),
      .axil_awready_o (axil_awready),
      .axil_awaddr_i  (axil_awaddr),
      .axil_awprot_i  (3'b000),
      .axil_wvalid_i  (axil_wvalid),
      .axil_wready_o  (axil_wready),
      .axil_wdata_i   (axil_wdata),
      .axil_wstrb_i   (4'hF),
      .axil_bvalid_o  (axil_bvalid),
      .axil_bready_i  (axil_bready),
      .axil_bresp_o   (axil_bresp),
      .axil_arvalid_i (axil_arvalid),
      .axil_arready_o (axil_arready),
      .axil_araddr_i  (axil_araddr),
      .axil_arprot_i  (3'b000),
      .axil_rvalid_o  (axil_rvalid),
      .axil_rready_i  (axil_rready),
      .axil_rdata_o   (axil_rdata),
      .axil_rresp_o   (axil_rresp),
      .kill_global_ai (1'b0),
      .kill_session_ai(8'h00)
  );

  // MONITOR
  // Inputs change on the falling edge and every transfer is taken half a
  // cycle later, before the rising edge that completes it.
  integer log_file;
  integer x_cycles = 0;
  integer session_beats = 0;
  integer aborts = 0;
  integer reject_beats = 0;
  integer audit_beats = 0;
  integer b_count = 0;
  integer r_count = 0;
  reg [31:0] r_data;
  reg [1:0] r_resp;
  reg out_of_reset = 1'b0;
  integer lane;

  wire [1187:0] outputs = {
    strat_tready,
    rej_tvalid,
    rej_tdata,
    rej_tlast,
    sess_tvalid,
    sess_tdata,
    sess_tlast,
    sess_tuser,
    rpt_tready,
    ref_tready,
    aud_tvalid,
    aud_tdata,
    aud_tlast,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_bresp,
    axil_arready,
    axil_rvalid,
    axil_rdata,
    axil_rresp
  };

  // Outputs in the order of the concatenation above, with the bits of each
  localparam integer NumGroups = 21;
  integer group_width[NumGroups] = '{8, 8, 512, 8, 8, 512, 8, 8, 8, 1, 1, 64, 1, 1, 1, 1, 2, 1, 1, 32, 2};
  integer group_x[NumGroups];
  integer group_first[NumGroups];
  integer group;
  integer group_low;
  reg [1187:0] group_mask;

  function automatic [8*16-1:0] group_name(input integer index);
    case (index)
      0: group_name = "strat_tready_o";
      1: group_name = "rej_tvalid_o";
      2: group_name = "rej_tdata_o";
      3: group_name = "rej_tlast_o";
      4: group_name = "sess_tvalid_o";
      5: group_name = "sess_tdata_o";
      6: group_name = "sess_tlast_o";
      7: group_name = "sess_tuser_o";
      8: group_name = "rpt_tready_o";
      9: group_name = "ref_tready_o";
      10: group_name = "aud_tvalid_o";
      11: group_name = "aud_tdata_o";
      12: group_name = "aud_tlast_o";
      13: group_name = "axil_awready_o";
      14: group_name = "axil_wready_o";
      15: group_name = "axil_bvalid_o";
      16: group_name = "axil_bresp_o";
      17: group_name = "axil_arready_o";
      18: group_name = "axil_rvalid_o";
      19: group_name = "axil_rdata_o";
      default: group_name = "axil_rresp_o";
    endcase
  endfunction

  initial
    for (group = 0; group < NumGroups; group = group + 1) begin
      group_x[group] = 0;
      group_first[group] = -1;
    end

  always @(negedge clk) begin
    #0.5;
    if (out_of_reset && (^outputs) === 1'bx) begin
      x_cycles = x_cycles + 1;
      group_low = 1188;
      for (group = 0; group < NumGroups; group = group + 1) begin
        group_low = group_low - group_width[group];
        group_mask = ((1188'b1 << group_width[group]) - 1'b1) << group_low;
        if ((^(outputs & group_mask)) === 1'bx) begin
          if (group_first[group] < 0) group_first[group] = cycle;
          group_x[group] = group_x[group] + 1;
        end
      end
    end
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (sess_tvalid[lane] && sess_tready[lane]) begin
        $fdisplay(log_file, "%0d session %0d %h last %b abort %b", cycle, lane,
                  sess_tdata[64*lane+:64], sess_tlast[lane], sess_tuser[lane]);
        session_beats = session_beats + 1;
        if (sess_tlast[lane] && sess_tuser[lane]) aborts = aborts + 1;
      end
      if (rej_tvalid[lane] && rej_tready[lane]) begin
        $fdisplay(log_file, "%0d reject %0d %h last %b", cycle, lane, rej_tdata[64*lane+:64],
                  rej_tlast[lane]);
        reject_beats = reject_beats + 1;
      end
    end
    if (aud_tvalid && aud_tready) begin
      $fdisplay(log_file, "%0d audit %h last %b", cycle, aud_tdata, aud_tlast);
      audit_beats = audit_beats + 1;
    end
    if (axil_bvalid && axil_bready) begin
      $fdisplay(log_file, "%0d write response %b", cycle, axil_bresp);
      b_count = b_count + 1;
    end
    if (axil_rvalid && axil_rready) begin
      $fdisplay(log_file, "%0d read %h response %b", cycle, axil_rdata, axil_rresp);
      r_data = axil_rdata;
      r_resp = axil_rresp;
      r_count = r_count + 1;
    end
  end

  // REGISTER ACCESS
  task automatic axil_write(input [15:0] address, input [31:0] data);
    reg address_done;
    reg data_done;
    integer count;
    begin
      count = b_count;
      @(negedge clk);
      axil_awvalid = 1'b1;
      axil_awaddr  = address;
      axil_wvalid  = 1'b1;
      axil_wdata   = data;
      address_done = 1'b0;
      data_done    = 1'b0;
      while (!address_done || !data_done) begin
        #0.5;
        if (axil_awvalid && axil_awready) address_done = 1'b1;
        if (axil_wvalid && axil_wready) data_done = 1'b1;
        @(negedge clk);
        if (address_done) axil_awvalid = 1'b0;
        if (data_done) axil_wvalid = 1'b0;
      end
      while (b_count == count) @(negedge clk);
    end
  endtask

  task automatic axil_read(input [15:0] address, output [31:0] data);
    integer count;
    begin
      count = r_count;
      @(negedge clk);
      axil_arvalid = 1'b1;
      axil_araddr  = address;
      #0.5;
      while (!axil_arready) begin
        @(negedge clk);
        #0.5;
      end
      @(negedge clk);
      axil_arvalid = 1'b0;
      while (r_count == count) @(negedge clk);
      data = r_data;
    end
  endtask

  // TABLE ACCESS
  reg [511:0] table_data;
  reg [ 31:0] read_word;

  task automatic table_command(input integer table_id, input integer index, input [31:0] command);
    integer polls;
    begin
      axil_write(RegTblSel, table_id);
      axil_write(RegTblIndex, index);
      axil_write(RegTblCmd, command);
      read_word = 32'h8000_0000;
      polls = 0;
      while (read_word[31] && polls < 100) begin
        axil_read(RegTblCmd, read_word);
        polls = polls + 1;
      end
      if (read_word[31] || read_word[30]) $display("table %0d index %0d: command %0d ended with %h",
                                                   table_id, index, command, read_word);
    end
  endtask

  task automatic table_write(input integer table_id, input integer index, input integer words);
    integer word;
    begin
      for (word = 0; word < words; word = word + 1)
      axil_write(RegTblData + 16'(4 * word), table_data[32*word+:32]);
      table_command(table_id, index, 2);
    end
  endtask

  task automatic table_read(input integer table_id, input integer index, input integer words);
    integer word;
    begin
      table_command(table_id, index, 1);
      for (word = 0; word < words; word = word + 1) axil_read(RegTblData + 16'(4 * word), read_word);
    end
  endtask

  // MESSAGES
  reg [63:0] beats[8];

  task automatic send_order(input integer port, input integer count);
    integer beat;
    begin
      for (beat = 0; beat < count; beat = beat + 1) begin
        @(negedge clk);
        strat_tvalid[port] = 1'b1;
        strat_tdata[64*port+:64] = beats[beat];
        strat_tlast[port] = (beat == count - 1);
        #0.5;
        while (!strat_tready[port]) begin
          @(negedge clk);
          #0.5;
        end
      end
      @(negedge clk);
      strat_tvalid[port] = 1'b0;
      strat_tlast[port]  = 1'b0;
    end
  endtask

  task automatic send_report(input integer session, input integer count);
    integer beat;
    begin
      for (beat = 0; beat < count; beat = beat + 1) begin
        @(negedge clk);
        rpt_tvalid[session] = 1'b1;
        rpt_tdata[64*session+:64] = beats[beat];
        rpt_tlast[session] = (beat == count - 1);
        #0.5;
        while (!rpt_tready[session]) begin
          @(negedge clk);
          #0.5;
        end
      end
      @(negedge clk);
      rpt_tvalid[session] = 1'b0;
      rpt_tlast[session]  = 1'b0;
    end
  endtask

  task automatic new_order(input integer port, input [7:0] session, input [7:0] side,
                           input [31:0] token, input [31:0] quantity, input [63:0] price);
    integer beat;
    begin
      beats[0] = {token, 8'd0, side, session, MsgNew};
      beats[1] = {quantity, 32'd100};
      beats[2] = price;
      beats[3] = 64'h0000_0000_C11E_0000 | token;
      for (beat = 4; beat < 8; beat = beat + 1) beats[beat] = {token, 32'(beat)};
      send_order(port, 8);
    end
  endtask

  task automatic cancel_order(input integer port, input [7:0] session, input [31:0] token);
    begin
      beats[0] = {token, 8'd0, 8'd0, session, MsgCancel};
      beats[1] = 64'h0;
      beats[2] = 64'h0;
      beats[3] = 64'h0000_0000_C11E_0000 | token;
      send_order(port, 4);
    end
  endtask

  task automatic report(input [7:0] kind, input [7:0] session, input [31:0] token,
                        input [31:0] quantity);
    begin
      beats[0] = {token, 8'd0, 8'd0, session, kind};
      beats[1] = {32'h0, quantity};
      beats[2] = 64'd500;
      beats[3] = {32'h5e55, 24'h0, session};
      send_report(session, 4);
    end
  endtask

  // SETUP
  task automatic setup();
    integer account;
    integer bucket;
    begin
      axil_write(RegMode, 0);
      axil_write(RegMode + 4, 0);

      table_data = 512'h0;
      table_data[9] = 1'b1;
      table_write(TblSessionCfg, 0 * 8 + 0, 1);
      table_data[8:0] = 9'd1;
      table_write(TblSessionCfg, 1 * 8 + 1, 1);

      for (account = 0; account < 2; account = account + 1) begin
        table_data = 512'h0;
        table_data[63:0] = 64'd1_000_000_000_000;
        table_data[127:64] = 64'd100_000_000;
        table_data[191:128] = 64'd100_000_000;
        table_data[255:192] = 64'h1000_0000_0000_0000;
        table_data[319:256] = 64'hF000_0000_0000_0000;
        table_data[351:320] = 32'd1000;
        table_data[352] = 1'b1;
        table_data[353] = 1'b1;
        table_data[367:360] = 8'h7F;
        table_write(TblAccountLim, account, 14);
      end
      table_data = 512'h0;
      table_data[63:0] = 64'd4_000_000_000_000;
      table_write(TblFirmLim, 0, 2);

      axil_write(RegCtrl, 1);
      read_word = 32'h2;
      while (read_word[1]) axil_read(RegStatus, read_word);

      // Instrument 100 is placed in the first slot of every bucket of way 0,
      // so its lookup finds it without the hash.
      for (bucket = 0; bucket < InstBuckets; bucket = bucket + 1) begin
        table_data = 512'h0;
        table_data[63:0] = 64'd500;
        table_data[64] = 1'b1;
        table_write(TblRefPrice, 2 * bucket, 3);
        table_data = 512'h0;
        table_data[31:0] = 32'd100;
        table_data[32] = 1'b1;
        table_data[95:64] = 32'd1;
        table_data[127:96] = 32'hFFFF_FFFF;
        table_write(TblInstrument, 2 * bucket, 6);
      end
    end
  endtask

  // STIMULUS
  integer wait_cycles;
  reg [8*256-1:0] log_name;

  initial begin
    if (!$value$plusargs("log=%s", log_name)) log_name = "transfers.log";
    log_file = $fopen(log_name, "w");
    #0.2 rst_ni = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_ni = 1'b1;
    out_of_reset = 1'b1;
    repeat (InitWait) @(negedge clk);

    setup();

    new_order(0, 8'd0, 8'd0, 32'd1, 32'd10, 64'd500);
    new_order(0, 8'd0, 8'd0, 32'd2, 32'd5000, 64'd500);
    new_order(1, 8'd1, 8'd1, 32'd3, 32'd20, 64'd499);
    cancel_order(0, 8'd0, 32'd1);
    repeat (40) @(negedge clk);
    table_read(TblAccountState, 0, 2);

    report(RptFill, 8'd1, 32'd3, 32'd20);
    report(RptCancelAck, 8'd0, 32'd1, 32'd0);
    repeat (40) @(negedge clk);

    table_read(TblAccountState, 0, 4);
    table_read(TblAccountState, 1, 4);
    axil_read(RegStatus, read_word);

    wait_cycles = 0;
    while (wait_cycles < 100 && cycle < Timeout) begin
      @(negedge clk);
      wait_cycles = wait_cycles + 1;
    end

    $fclose(log_file);
    for (group = 0; group < NumGroups; group = group + 1)
    if (group_x[group] != 0)
      $display("X on %0s in %0d cycles from cycle %0d", group_name(group), group_x[group],
               group_first[group]);
    $display("cycles %0d, session beats %0d, aborted messages %0d, reject beats %0d, audit beats %0d, reads %0d, X cycles %0d",
             cycle, session_beats, aborts, reject_beats, audit_beats, r_count, x_cycles);
    if (x_cycles == 0 && session_beats >= 20 && aborts >= 1 && reject_beats >= 2 && audit_beats >= 8
        && r_count >= 8)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * Timeout);
    $display("TEST FAILED timeout");
    $finish;
  end

endmodule
