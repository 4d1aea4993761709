// Per-context flush of a token delay line, bound to every dmn_token_pipe
module dmn_token_pipe_checker
  import dmn_pkg::*;
#(
  parameter int unsigned DEPTH = 1,
  parameter int unsigned CONTEXTS = 1
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic   [CONTEXTS-1:0]            flush,
  input token_t                           in_token,
  input logic   [   DEPTH-1:0]            valid_q,
  input token_t [   DEPTH-1:0]            payload_q
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // Whether the entering token and each stage's token meet a flush of their context
  logic               in_flushed;
  logic [DEPTH-1:0]   stage_flushed;

  always_comb begin
    in_flushed = (CONTEXTS > 1) ? flush[in_token.ctx] : flush[0];
    for (int stage = 0; stage < DEPTH; stage++) begin
      stage_flushed[stage] = (CONTEXTS > 1) ? flush[payload_q[stage].ctx] : flush[0];
    end
  end

  // A token moves on unless its own context is flushed, and keeps its context
  entering_token :
  assert property (@(posedge clk) disable iff (!rst_n) in_token.valid |=> valid_q[0] == !$past(
      in_flushed
  ) && payload_q[0].ctx == $past(
      in_token.ctx
  ))
  else begin
    failures++;
    $error("dmn_token_pipe_checker: entering token of context %0d mishandled", $past(in_token.ctx));
  end

  for (genvar stage = 1; stage < DEPTH; stage++) begin : g_stage
    stage_token :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[stage-1] |=> valid_q[stage] == !$past(
        stage_flushed[stage-1]
    ) && payload_q[stage].ctx == $past(
        payload_q[stage-1].ctx
    ))
    else begin
      failures++;
      $error("dmn_token_pipe_checker: token at stage %0d mishandled", stage);
    end

    no_token_made :
    assert property (@(posedge clk) disable iff (!rst_n) !valid_q[stage-1] |=> !valid_q[stage])
    else begin
      failures++;
      $error("dmn_token_pipe_checker: token appeared at stage %0d", stage);
    end
  end

endmodule
