// Random testbench for the single-port RAM wrapper.
module tb_lpw_ram_1p #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
  parameter int Cycles = 20000
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Words = (Width + 31) / 32;

  logic             clk = 1'b0;
  logic             rst_ni = 1'b0;
  logic             req = 1'b0;
  logic             we = 1'b0;
  logic [AddrW-1:0] addr = '0;
  logic [Width-1:0] wdata = '0;
  logic [Width-1:0] rdata;

  lpw_ram_1p #(
    .Depth(Depth),
    .Width(Width)
  ) dut (
    .clk_i  (clk),
    .rst_ni (rst_ni),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  always #5 clk = !clk;

  // REFERENCE MODEL
  logic [Width-1:0] model_mem             [Depth];
  bit               model_known           [Depth];
  logic [Width-1:0] expected;
  bit               expected_valid = 1'b0;
  int               checks = 0;
  int               errors = 0;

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
    int window;
    int write_pct;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // Check the read issued one cycle ago, or the held word
      if (expected_valid) begin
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
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_ni = 1'b1;
        expected_valid = 1'b0;
      end

      req = ($urandom_range(0, 99) < 80);
      we = ($urandom_range(0, 99) < write_pct);
      addr = random_addr(window);
      wdata = random_word();

      if (req && we) begin
        model_mem[addr]   = wdata;
        model_known[addr] = 1'b1;
      end else if (req) begin
        expected = model_mem[addr];
        expected_valid = model_known[addr];
      end
    end

    @(negedge clk);
    if (errors == 0 && checks > Cycles / 4) begin
      $display("TEST PASSED: %0d checks", checks);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
