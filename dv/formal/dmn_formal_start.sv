// Every trace of a proof starts in reset
module dmn_formal_start (
  input logic clk,
  input logic rst_n
);

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

endmodule
