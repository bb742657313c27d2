// Random testbench for the FIFO wrappers.
module tb_lpw_fifo #(
  parameter int unsigned Width = 16,
  parameter int unsigned Depth = 4,
  parameter int Cycles = 30000,
  parameter bit Gated = 1'b0,  // lpw_fifo_gated in place of lpw_fifo
  parameter bit HeadReg = 1'b0
);

  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam int unsigned Words = (Width + 31) / 32;

  logic              clk = 1'b0;
  logic              rst_ni = 1'b0;
  logic              in_valid = 1'b0;
  logic              in_ready;
  logic [ Width-1:0] in_data = '0;
  logic              out_valid;
  logic              out_ready = 1'b0;
  logic [ Width-1:0] out_data;
  logic [LevelW-1:0] level;

  if (Gated) begin : g_gated
    lpw_fifo_gated #(
      .Width(Width),
      .Depth(Depth)
    ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .level_o    (level)
    );
  end else begin : g_plain
    lpw_fifo #(
      .Width  (Width),
      .Depth  (Depth),
      .HeadReg(HeadReg)
    ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .level_o    (level)
    );
  end

  always #5 clk = !clk;

  // REFERENCE MODEL
  logic [Width-1:0] model           [$];
  int               pops = 0;
  int               full_cycles = 0;
  int               errors = 0;

  function automatic logic [Width-1:0] random_word();
    logic [Words*32-1:0] word;
    for (int i = 0; i < Words; i++) word[i*32+:32] = $urandom();
    return word[Width-1:0];
  endfunction

  task automatic check(int cycle);
    bit bad;
    bad = (32'(level) != model.size()) || (in_ready !== (model.size() < Depth)) ||
        (out_valid !== (model.size() != 0)) || (out_valid && out_data !== model[0]);
    if (bad) begin
      errors++;
      if (errors <= 5) begin
        $display("ERROR cycle %0d: level %0d ready %b valid %b data %h, model size %0d head %h",
                 cycle, level, in_ready, out_valid, out_data, model.size(),
                 (model.size() != 0) ? model[0] : '0);
      end
    end
  endtask

  initial begin
    int seed;
    int in_pct;
    int out_pct;
    bit push;
    bit pop;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      check(cycle);
      if (model.size() == Depth) full_cycles++;

      // Traffic mode every 200 cycles: fill, drain, full rate or random
      if (cycle % 200 == 0) begin
        case ($urandom_range(
          0, 3
        ))
          0: begin
            in_pct  = 90;
            out_pct = 20;
          end
          1: begin
            in_pct  = 20;
            out_pct = 90;
          end
          2: begin
            in_pct  = 100;
            out_pct = 100;
          end
          default: begin
            in_pct  = $urandom_range(0, 100);
            out_pct = $urandom_range(0, 100);
          end
        endcase
      end

      // Reset in mid-traffic with the inputs still toggling
      if (cycle % 7000 == 6000) begin
        rst_ni = 1'b0;
        repeat ($urandom_range(
          1, 3
        )) begin
          in_valid  = 1'($urandom_range(0, 1));
          out_ready = 1'($urandom_range(0, 1));
          in_data   = random_word();
          @(negedge clk);
        end
        rst_ni = 1'b1;
        model.delete();
        check(cycle);
      end

      in_valid = ($urandom_range(0, 99) < in_pct);
      out_ready = ($urandom_range(0, 99) < out_pct);
      in_data = random_word();

      push = in_valid && in_ready;
      pop = out_valid && out_ready;
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) model.push_back(in_data);
    end

    @(negedge clk);
    if (errors == 0 && pops > Cycles / 10 && full_cycles > 0) begin
      $display("TEST PASSED: %0d transfers, %0d cycles full", pops, full_cycles);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors, %0d transfers, %0d cycles full", errors, pops,
               full_cycles);
      $fatal(1);
    end
  end

endmodule
