// Clock gate wrapper.
module tk_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  // BEHAVIOURAL LATCH GATE
  logic enable_latched;

  always_latch begin
    if (!clk_i) begin
      enable_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latched;
`endif

  // ASSERTIONS
  // The gate has no reset, and every enable behind it comes from reset
  // flops, so the checks run from the first edge.
  `include "tk_assert.svh"

  `TK_ASSERT_KNOWN(enable_known_a, en_i, clk_i, 1'b1)
  `TK_ASSERT_KNOWN(test_enable_known_a, test_en_i, clk_i, 1'b1)
  `TK_COVER(gated_c, !en_i && !test_en_i, clk_i, 1'b1)
  `TK_COVER(clocked_c, en_i, clk_i, 1'b1)

endmodule
