// Testbench for the reset synchronizer with resets at random times.
module tb_lpw_reset_sync #(
  parameter int Toggles = 2000
);

  timeunit 1ns; timeprecision 100ps;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic rst_no;

  lpw_reset_sync dut (
    .clk_i (clk),
    .rst_ni(rst_ni),
    .rst_no(rst_no)
  );

  // Rising edges at 5 ns modulo 10 ns
  always #5 clk = !clk;

  // REFERENCE MODEL
  // Output released on the second edge after the input is released
  int edges = 0;
  int checks = 0;
  int short_pulses = 0;
  int errors = 0;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) edges <= 0;
    else if (edges < 2) edges <= edges + 1;
  end

  task automatic check(string where, bit expected);
    checks++;
    if (rst_no !== expected) begin
      errors++;
      if (errors <= 5)
        $display("ERROR %s at %0t: rst_no %b expected %b", where, $time, rst_no, expected);
    end
  endtask

  always @(posedge clk) begin
    #1 check("after edge", edges >= 2);
  end

  always @(negedge rst_ni) begin
    #0.5 check("at assertion", 1'b0);
  end

  initial begin
    int seed;
    int delay;
    longint last_toggle;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    last_toggle = 0;

    // Toggle the reset input at random times, never at or just after a clock edge
    for (int n = 0; n < Toggles; n++) begin
      delay = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 8) : $urandom_range(1, 40);
      while ((($time + delay) % 10 == 5) || (($time + delay) % 10 == 6)) delay++;
      #(delay);
      if (!rst_ni && ($time - last_toggle < 10)) short_pulses++;
      last_toggle = $time;
      rst_ni = !rst_ni;
    end

    #30;
    if (errors == 0 && checks > Toggles && short_pulses > 0) begin
      $display("TEST PASSED: %0d checks, %0d short pulses", checks, short_pulses);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks, %0d short pulses", errors, checks,
               short_pulses);
      $fatal(1);
    end
  end

endmodule
