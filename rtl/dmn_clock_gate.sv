// Clock gate: the enable is latched while the clock is low, so the gated clock never glitches
module dmn_clock_gate (
  input  logic clk,
  input  logic enable,
  input  logic test_mode,
  output logic clk_gated
);

`ifdef DMN_ASAP7_ICG

  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk),
    .ENA (enable),
    .SE  (test_mode),
    .GCLK(clk_gated)
  );

`else

  // Simulation model. The gated clock is a continuous assignment from clk and
  // the latch, so flops on clk and on clk_gated sample the same values at an
  // edge.
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable || test_mode;
    end
  end

  assign clk_gated = clk && enable_latched;

`endif

endmodule
