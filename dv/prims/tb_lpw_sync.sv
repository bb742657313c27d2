// Random testbench for the flop synchronizer.
module tb_lpw_sync #(
  parameter int unsigned Width = 4,
  parameter int unsigned Stages = 2,
  parameter logic [Width-1:0] ResetValue = '0,
  parameter int Cycles = 5000
);

  logic             clk = 1'b0;
  logic             rst_ni = 1'b0;
  logic [Width-1:0] d = '0;
  logic [Width-1:0] q;

  lpw_sync #(
    .Width(Width),
    .Stages(Stages),
    .ResetValue(ResetValue)
  ) dut (
    .clk_i (clk),
    .rst_ni(rst_ni),
    .d_i   (d),
    .q_o   (q)
  );

  always #5 clk = !clk;

  // REFERENCE MODEL
  logic [Width-1:0] pipe       [$];
  int               checks = 0;
  int               errors = 0;

  task automatic check(string where);
    checks++;
    if (q !== pipe[0]) begin
      errors++;
      if (errors <= 5) $display("ERROR %s: q %h expected %h", where, q, pipe[0]);
    end
  endtask

  task automatic reset_model();
    pipe.delete();
    repeat (Stages) pipe.push_back(ResetValue);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    reset_model();

    repeat (2) @(negedge clk);
    rst_ni = 1'b1;
    pipe.push_back(d);
    void'(pipe.pop_front());

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      check("after edge");

      // Reset between edges, in mid-traffic
      if (cycle % 1000 == 700) begin
        #2 rst_ni = 1'b0;
        #1 reset_model();
        check("in reset");
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_ni = 1'b1;
        check("after reset");
      end

      d = Width'($urandom());
      pipe.push_back(d);
      void'(pipe.pop_front());
    end

    @(negedge clk);
    if (errors == 0 && checks > Cycles) begin
      $display("TEST PASSED: %0d checks", checks);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
