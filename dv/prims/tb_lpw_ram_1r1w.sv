// Random testbench for the two-port RAM wrapper.
module tb_lpw_ram_1r1w #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
  parameter bit ReadStage = 1'b0,
  parameter int unsigned ReadGroups = 1,
  parameter bit Pipelined = 1'b0,
  parameter int unsigned MacroGroups = 1,
  parameter int Cycles = 20000
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Words = (Width + 31) / 32;
  localparam int unsigned Latency = Pipelined ? ((MacroGroups > 1) ? 4 : 3) : (ReadStage ? 2 : 1);
  localparam int unsigned History = 8;

  logic             clk = 1'b0;
  logic             rst_ni = 1'b0;
  logic             re = 1'b0;
  logic [AddrW-1:0] raddr = '0;
  logic [Width-1:0] rdata;
  logic             rvalid;
  logic             we = 1'b0;
  logic [AddrW-1:0] waddr = '0;
  logic [Width-1:0] wdata = '0;

  // Each read goes to the copy of its address group
  localparam int unsigned GroupW = $clog2(ReadGroups);
  logic [ReadGroups-1:0]            group_re;
  logic [ReadGroups-1:0][AddrW-1:0] group_raddr;

  always_comb begin
    for (int g = 0; g < ReadGroups; g++) begin
      group_re[g]    = re && ((32'(raddr) >> (AddrW - GroupW)) == g);
      group_raddr[g] = group_re[g] ? raddr : '0;
    end
  end

  lpw_ram_1r1w #(
    .Depth     (Depth),
    .Width     (Width),
    .ReadStage  (ReadStage),
    .ReadGroups (ReadGroups),
    .Pipelined  (Pipelined),
    .MacroGroups(MacroGroups)
  ) dut (
    .clk_i  (clk),
    .rst_ni (rst_ni),
    .re_i   (group_re),
    .raddr_i(group_raddr),
    .rdata_o (rdata),
    .rvalid_o(rvalid),
    .we_i   (we),
    .waddr_i(waddr),
    .wdata_i(wdata)
  );

  always #5 clk = !clk;

  // REFERENCE MODEL
  logic [Width-1:0] model_mem             [Depth];
  bit               model_known           [Depth];
  logic [Width-1:0] expected;
  bit               expected_valid = 1'b0;
  logic [Width-1:0] expected_late;  // with the read stage, data of the read before
  bit               expected_late_valid = 1'b0;
  int               checks = 0;
  int               collisions = 0;
  int               errors = 0;

  // Reads in flight, by issue cycle, for the valid and pipelined data checks
  bit               issued_read           [History];
  bit               issued_known          [History];
  logic [Width-1:0] issued_data           [History];
  int               recent_writes = 0;
  logic [AddrW-1:0] last_waddr;
  bit               last_we = 1'b0;

  function automatic logic [Width-1:0] random_word();
    logic [Words*32-1:0] word;
    for (int i = 0; i < Words; i++) word[i*32+:32] = $urandom();
    return word[Width-1:0];
  endfunction

  initial begin
    int seed;
    int slot;
    int window;
    int read_pct;
    int write_pct;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    if (Pipelined && lpw_pkg::ram_read_latency(MacroGroups) != Latency) begin
      $display("TEST FAILED: ram_read_latency(%0d) is %0d, expected %0d", MacroGroups,
               lpw_pkg::ram_read_latency(MacroGroups), Latency);
      $fatal(1);
    end

    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // Read valid exactly Latency cycles after each read
      slot = (cycle + History - Latency) % History;
      if (rvalid !== issued_read[slot]) begin
        errors++;
        if (errors <= 5)
          $display("ERROR cycle %0d: rvalid %b expected %b", cycle, rvalid, issued_read[slot]);
      end
      if (Pipelined && issued_read[slot] && issued_known[slot]) begin
        checks++;
        if (rdata !== issued_data[slot]) begin
          errors++;
          if (errors <= 5)
            $display("ERROR cycle %0d: rdata %h expected %h", cycle, rdata, issued_data[slot]);
        end
      end

      if (!Pipelined && (ReadStage ? expected_late_valid : expected_valid)) begin
        checks++;
        if (rdata !== (ReadStage ? expected_late : expected)) begin
          errors++;
          if (errors <= 5)
            $display("ERROR cycle %0d: rdata %h expected %h", cycle, rdata,
                     ReadStage ? expected_late : expected);
        end
      end
      expected_late = expected;
      expected_late_valid = expected_valid;

      // Traffic mode every 500 cycles
      if (cycle % 500 == 0) begin
        window = ($urandom_range(0, 2) == 0) ? ((Depth < 4) ? Depth : 4) : Depth;
        read_pct = $urandom_range(30, 100);
        write_pct = $urandom_range(30, 100);
      end

      // Reset in mid-traffic, then an access in the first cycle after it
      if (cycle % 6000 == 5000) begin
        re = 1'b0;
        we = 1'b0;
        rst_ni = 1'b0;
        // A pipelined write still in its group registers is dropped by reset
        if (Pipelined && last_we) model_known[last_waddr] = 1'b0;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_ni = 1'b1;
        expected_valid = 1'b0;
        expected_late_valid = 1'b0;
        last_we = 1'b0;
        for (int i = 0; i < History; i++) issued_read[i] = 1'b0;
      end

      re = ($urandom_range(0, 99) < read_pct);
      we = ($urandom_range(0, 99) < write_pct);
      raddr = AddrW'($urandom_range(0, window - 1));
      waddr = AddrW'($urandom_range(0, window - 1));
      wdata = random_word();

      // Read first, so a read of the word being written sees the old data
      if (re) begin
        expected = model_mem[raddr];
        expected_valid = model_known[raddr];
        if (we && raddr == waddr && model_known[raddr]) collisions++;
        if (last_we && raddr == last_waddr) recent_writes++;
      end
      issued_read[cycle%History] = re;
      issued_known[cycle%History] = model_known[raddr];
      issued_data[cycle%History] = model_mem[raddr];
      last_we = we;
      last_waddr = waddr;
      if (we) begin
        model_mem[waddr]   = wdata;
        model_known[waddr] = 1'b1;
      end
    end

    @(negedge clk);
    if (errors == 0 && checks > Cycles / 4 && collisions > 0 && recent_writes > 0) begin
      $display("TEST PASSED: %0d checks, %0d collisions, %0d reads behind a write, latency %0d",
               checks, collisions, recent_writes, Latency);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks, %0d collisions, %0d reads behind a write",
               errors, checks, collisions, recent_writes);
      $fatal(1);
    end
  end

endmodule
