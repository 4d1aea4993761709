// Clock gate without its latch, for equivalence proofs of its users
module dmn_clock_gate (
  input  logic clk,
  input  logic enable,
  input  logic test_mode,
  output logic clk_gated
);
  assign clk_gated = clk && (enable || test_mode);
endmodule
