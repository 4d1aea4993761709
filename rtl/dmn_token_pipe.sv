// Delay line for pass tokens; a payload is held while no token passes. A flush
// removes the tokens of its own context only.
module dmn_token_pipe
  import dmn_pkg::*;
#(
  parameter int unsigned DEPTH    = 1,
  // Shadows the package value on purpose, so that a unit can be built for one context
  // verilator lint_off VARHIDDEN
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
  // verilator lint_on VARHIDDEN
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic               [CONTEXTS-1:0] flush,
  input  token_t             in_token,
  output token_t [DEPTH-1:0] stage_token,
  output logic               inflight
);

  logic   [DEPTH-1:0] valid_q;
  token_t [DEPTH-1:0] payload_q;

  function automatic logic flushed(ctx_t ctx);
    return (CONTEXTS > 1) ? flush[ctx] : flush[0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= in_token.valid && !flushed(in_token.ctx);
      for (int stage = 1; stage < DEPTH; stage++) begin
        valid_q[stage] <= valid_q[stage-1] && !flushed(payload_q[stage-1].ctx);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_token.valid) begin
      payload_q[0] <= in_token;
    end
    for (int stage = 1; stage < DEPTH; stage++) begin
      if (valid_q[stage-1]) begin
        payload_q[stage] <= payload_q[stage-1];
      end
    end
  end

  always_comb begin
    for (int stage = 0; stage < DEPTH; stage++) begin
      stage_token[stage] = payload_q[stage];
      stage_token[stage].valid = valid_q[stage];
    end
  end

  // Occupancy for the clock gate, registered from the valid bits that the
  // edge will set, so it is high in exactly the cycles with a token in a
  // stage. It ignores the flush and stays high for one cycle after one, so
  // that a flag set from a stage in the flush cycle gets the edge that clears
  // it.
  logic inflight_next;
  logic inflight_q;

  always_comb begin
    inflight_next = in_token.valid;
    for (int stage = 0; stage < DEPTH - 1; stage++) begin
      inflight_next = inflight_next || valid_q[stage];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= inflight_next;
    end
  end

  assign inflight = inflight_q;

endmodule
