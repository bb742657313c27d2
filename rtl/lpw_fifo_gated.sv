// First-word fall-through FIFO of flop words with gated write clocks.
`include "lpw_assert.svh"

// In the macro build every word's flops sit behind the platform's clock gate
// and are clocked only in the cycle the word is written, so no word needs a
// hold multiplexer. The read select is a registered one-hot pointer, so the
// head is an AND-OR of the words without an address decode. Ports and cycles
// are those of lpw_fifo.
module lpw_fifo_gated #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [LevelW-1:0] level_o
);

  logic                         push;
  logic                         pop;
  logic [LevelW-1:0]            level_q;
  logic [ Depth-1:0]            write_select_q;  // one-hot
  logic [ Depth-1:0]            read_select_q;  // one-hot
  logic [ Depth-1:0][Width-1:0] words;

  assign in_ready_o = (level_q != LevelW'(Depth));
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign out_valid_o = (level_q != '0);
  assign level_o = level_q;

  function automatic logic [Depth-1:0] rotate(input logic [Depth-1:0] select);
    logic [Depth-1:0] next;
    for (int w = 0; w < Depth; w++) begin
      next[(w+1)%Depth] = select[w];
    end
    return next;
  endfunction

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q        <= '0;
      write_select_q <= Depth'(1);
      read_select_q  <= Depth'(1);
    end else begin
      if (push != pop) begin
        level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
      end
      if (push) begin
        write_select_q <= rotate(write_select_q);
      end
      if (pop) begin
        read_select_q <= rotate(read_select_q);
      end
    end
  end

  // WORDS
  for (genvar w = 0; w < Depth; w++) begin : g_word
    logic             write;
    logic [Width-1:0] word_q;

    assign write = push && write_select_q[w];
    assign words[w] = word_q;

`ifdef LPW_ASAP7_MACROS
    logic word_clk;

    lpw_clock_gate u_clock_gate (
        .clk_i        (clk_i),
        .enable_i     (write),
        .test_enable_i(1'b0),
        .clk_o        (word_clk)
    );

    always_ff @(posedge word_clk) begin
      word_q <= in_data_i;
    end
`else
    always_ff @(posedge clk_i) begin
      if (write) begin
        word_q <= in_data_i;
      end
    end
`endif
  end

  // READ
  always_comb begin
    out_data_o = '0;
    for (int w = 0; w < Depth; w++) begin
      out_data_o |= words[w] & {Width{read_select_q[w]}};
    end
  end

  // ASSERTIONS
  `LPW_ASSERT_STATIC(DepthPositive_A, Depth > 0)
  `LPW_ASSERT_STATIC(WidthPositive_A, Width > 0)
  `LPW_ASSERT_KNOWN(HandshakeKnown_A, {in_valid_i, out_ready_i})
  `LPW_ASSERT(WriteOneHot_A,
              (write_select_q != '0) && ((write_select_q & (write_select_q - 1'b1)) == '0))
  `LPW_ASSERT(ReadOneHot_A,
              (read_select_q != '0) && ((read_select_q & (read_select_q - 1'b1)) == '0))
  `LPW_ASSERT(LevelInRange_A, 32'(level_q) <= Depth)
  `LPW_ASSERT(NoOverflow_A, !push || (32'(level_q) < Depth))
  `LPW_ASSERT(NoUnderflow_A, !pop || (level_q != '0))
  `LPW_ASSERT(EmptyWhenPointersMeet_A,
              (write_select_q != read_select_q) || (level_q == '0) || (32'(level_q) == Depth))
  `LPW_ASSERT_NEXT(OutValidHeld_A, out_valid_o && !out_ready_i, out_valid_o)
  `LPW_ASSERT_NEXT(OutDataHeld_A, out_valid_o && !out_ready_i, out_data_o == $past(out_data_o))

endmodule
