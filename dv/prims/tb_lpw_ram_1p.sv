// Random testbench for the single-port RAM wrapper.
module tb_lpw_ram_1p #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
  parameter bit Pipelined = 1'b0,
  parameter int unsigned MacroGroups = 1,
  parameter int Cycles = 20000
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Words = (Width + 31) / 32;
  localparam int unsigned Latency = Pipelined ? ((MacroGroups > 1) ? 4 : 3) : 1;
  localparam int unsigned History = 8;

  logic             clk = 1'b0;
  logic             rst_ni = 1'b0;
  logic             req = 1'b0;
  logic             we = 1'b0;
  logic [AddrW-1:0] addr = '0;
  logic [Width-1:0] wdata = '0;
  logic [Width-1:0] rdata;
  logic             rvalid;

  lpw_ram_1p #(
    .Depth      (Depth),
    .Width      (Width),
    .Pipelined  (Pipelined),
    .MacroGroups(MacroGroups)
  ) dut (
    .clk_i  (clk),
    .rst_ni (rst_ni),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o (rdata),
    .rvalid_o(rvalid)
  );

  always #5 clk = !clk;

  // REFERENCE MODEL
  logic [Width-1:0] model_mem             [Depth];
  bit               model_known           [Depth];
  logic [Width-1:0] expected;
  bit               expected_valid = 1'b0;
  int               checks = 0;
  int               errors = 0;

  // Reads in flight, by issue cycle, for the valid and pipelined data checks
  bit               issued_read           [History];
  bit               issued_known          [History];
  logic [Width-1:0] issued_data           [History];
  int               recent_writes = 0;
  logic [AddrW-1:0] last_addr;
  bit               last_write = 1'b0;

  function automatic logic [Width-1:0] random_word();
    logic [Words*32-1:0] word;
    for (int i = 0; i < Words; i++) word[i*32+:32] = $urandom();
    return word[Width-1:0];
  endfunction

  function automatic logic [AddrW-1:0] random_addr(int window);
    return AddrW'($urandom_range(0, window - 1));
  endfunction

  initial begin
    int seed;
    int slot;
    int window;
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

      // Check the read issued one cycle ago, or the held word
      if (!Pipelined && expected_valid) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 5)
            $display("ERROR cycle %0d: rdata %h expected %h", cycle, rdata, expected);
        end
      end

      // Traffic mode every 500 cycles
      if (cycle % 500 == 0) begin
        window = ($urandom_range(0, 2) == 0) ? ((Depth < 4) ? Depth : 4) : Depth;
        write_pct = $urandom_range(10, 70);
      end

      // Reset in mid-traffic, then an access in the first cycle after it
      if (cycle % 6000 == 5000) begin
        req = 1'b0;
        rst_ni = 1'b0;
        // A pipelined write still in its group registers is dropped by reset
        if (Pipelined && last_write) model_known[last_addr] = 1'b0;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_ni = 1'b1;
        expected_valid = 1'b0;
        last_write = 1'b0;
        for (int i = 0; i < History; i++) issued_read[i] = 1'b0;
      end

      req = ($urandom_range(0, 99) < 80);
      we = ($urandom_range(0, 99) < write_pct);
      addr = random_addr(window);
      wdata = random_word();

      issued_read[cycle%History] = req && !we;
      issued_known[cycle%History] = model_known[addr];
      issued_data[cycle%History] = model_mem[addr];
      if (req && !we && last_write && addr == last_addr) recent_writes++;
      last_write = req && we;
      last_addr = addr;

      if (req && we) begin
        model_mem[addr]   = wdata;
        model_known[addr] = 1'b1;
      end else if (req) begin
        expected = model_mem[addr];
        expected_valid = model_known[addr];
      end
    end

    @(negedge clk);
    if (errors == 0 && checks > Cycles / 4 && recent_writes > 0) begin
      $display("TEST PASSED: %0d checks, %0d reads behind a write, latency %0d", checks,
               recent_writes, Latency);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks, %0d reads behind a write", errors, checks,
               recent_writes);
      $fatal(1);
    end
  end

endmodule
