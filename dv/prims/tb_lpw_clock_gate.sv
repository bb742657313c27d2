// Random testbench for the clock gate's behavioural model.
module tb_lpw_clock_gate #(
    parameter int Cycles = 4000
);

  logic clk = 1'b0;
  logic enable = 1'b0;
  logic test_enable = 1'b0;
  logic gated;

  lpw_clock_gate dut (
      .clk_i        (clk),
      .enable_i     (enable),
      .test_enable_i(test_enable),
      .clk_o        (gated)
  );

  always #5 clk = !clk;

  // REFERENCE MODEL
  // The gated clock follows the clock in a high phase exactly when the enable
  // was set at the end of the low phase before it, and stays low otherwise.
  logic    open_phase = 1'b0;
  int      checks = 0;
  int      errors = 0;
  int      expected_edges = 0;
  int      gated_edges = 0;
  int      open_count = 0;
  realtime clk_rise = 0;

  task automatic check(string where, logic expected);
    checks++;
    if (gated !== expected) begin
      errors++;
      if (errors <= 5) $display("ERROR %s at %0t: gated clock %b expected %b", where, $realtime, gated, expected);
    end
  endtask

  always @(posedge clk) clk_rise = $realtime;

  // A rising gated edge only at a rising clock edge, so it has no glitch
  always @(posedge gated) begin
    gated_edges++;
    if ($realtime != clk_rise || clk !== 1'b1) begin
      errors++;
      if (errors <= 5) $display("ERROR gated clock rose at %0t away from a clock edge", $realtime);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // low phase: the enable is taken, and may change more than once
      @(negedge clk);
      #1 check("low phase", 1'b0);
      enable      = 1'($urandom_range(0, 1));
      test_enable = ($urandom_range(0, 7) == 0);
      #2;
      if ($urandom_range(0, 3) == 0) enable = !enable;
      open_phase = enable || test_enable;

      // high phase: a change of the enable waits for the next low phase
      @(posedge clk);
      if (open_phase) begin
        expected_edges++;
        open_count++;
      end
      #1 check("high phase", open_phase);
      if ($urandom_range(0, 1) == 0) enable = !enable;
      if ($urandom_range(0, 7) == 0) test_enable = !test_enable;
      #2 check("high phase after an enable change", open_phase);
    end

    @(negedge clk);
    if (errors == 0 && checks == 3 * Cycles && gated_edges == expected_edges && open_count > Cycles / 4 &&
        open_count < Cycles * 3 / 4) begin
      $display("TEST PASSED: %0d checks, %0d gated edges of %0d", checks, gated_edges, Cycles);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks, %0d gated edges, %0d expected", errors, checks,
               gated_edges, expected_edges);
      $fatal(1);
    end
  end

endmodule
