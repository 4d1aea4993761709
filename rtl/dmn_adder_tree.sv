// Adder tree of the MAC array. Every cycle it returns the native row sum of
// the wordline (all lanes in native or diagonal role) and the reflected row sum
// (lanes below LANES/2 in reflected role, and the diagonal lane's imaginary
// half). Fused terms are rotated by the chip of their column on the way in; the
// c token sums Re(conj(a_r)·b_r) over every present column. LATENCY counts
// the sum stages after the input stage. The chips are those of the input
// token's context.
module dmn_adder_tree
  import dmn_pkg::*;
#(
  parameter  int unsigned LATENCY  = 3,
  // Shadows the package value on purpose, so that a unit can be built for one context
  // verilator lint_off VARHIDDEN
  parameter  int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  // verilator lint_on VARHIDDEN
  localparam int unsigned TERM_W   = SY_W + B_W + 2
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic    [ CONTEXTS-1:0]              flush,
  input  token_t                               in_token,
  input  logic    [LANES-1:0][1:0][TERM_W-1:0] lane_term,
  input  logic    [ HALF-1:0][1:0][TERM_W-1:0] lane_term_diag,
  input  logic    [LANES-1:0]                  lane_native,
  input  logic    [ HALF-1:0]                  lane_reflected,
  input  logic    [LANES-1:0]                  lane_diagonal,
  input  logic    [LANES-1:0]                  lane_present,
  input  logic    [ HALF-1:0]                  lane_present_im,
  input  logic    [ CONTEXTS-1:0][LANES-1:0][1:0] col_code,
  output token_t                               out_token,
  output t_word_t                              native_sum,
  output t_word_t                              reflected_sum,
  // a token in the input or sum stages
  output logic                                 inflight
);

  // Multiply by j^code. A negated part comes out complemented with its flag
  // set, and the tree adds the missing one.
  function automatic t_word_t rotate(t_word_t value, logic [1:0] code);
    t_word_t rotated;
    unique case (code)
      2'd0: rotated = value;
      2'd1: begin
        rotated.re = ~value.im;
        rotated.im = value.re;
      end
      2'd2: begin
        rotated.re = ~value.re;
        rotated.im = ~value.im;
      end
      default: begin
        rotated.re = value.im;
        rotated.im = ~value.re;
      end
    endcase
    return rotated;
  endfunction

  function automatic logic [1:0] rotate_negate(logic [1:0] code);
    unique case (code)
      2'd0: return 2'b00;
      2'd1: return 2'b01;
      2'd2: return 2'b11;
      default: return 2'b10;
    endcase
  endfunction

  // Re(conj(j^code)·value) as a real word, negated by the same rule
  function automatic t_word_t conj_real(t_word_t value, logic [1:0] code);
    t_word_t result;
    result.im = '0;
    unique case (code)
      2'd0: result.re = value.re;
      2'd1: result.re = value.im;
      2'd2: result.re = ~value.re;
      default: result.re = ~value.im;
    endcase
    return result;
  endfunction

  function automatic t_word_t widen(logic [1:0][TERM_W-1:0] term);
    t_word_t word;
    word.re = T_W'($signed(term[0]));
    word.im = T_W'($signed(term[1]));
    return word;
  endfunction

  token_t [LATENCY:0] token_q;

  dmn_token_pipe #(
      .DEPTH   (LATENCY + 1),
      .CONTEXTS(CONTEXTS)
  ) u_token (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .in_token   (in_token),
    .stage_token(token_q),
    .inflight   (inflight)
  );

  // Input stage: route and rotate
  logic    [LANES-1:0][1:0] token_code;
  logic                     fused;
  logic                     quadratic;
  logic                     c_sum;
  t_word_t [LANES-1:0]      native_in_q;
  t_word_t [ HALF-1:0]      reflected_in_q;
  logic    [LANES-1:0][1:0] native_negate_q;
  logic    [ HALF-1:0][1:0] reflected_negate_q;

  assign token_code = col_code[(CONTEXTS > 1) ? int'(in_token.ctx) : 0];
  assign fused = in_token.mode == PASS_FUSED;
  assign quadratic = in_token.mode == PASS_SY;
  assign c_sum = in_token.mode == PASS_FINAL && !in_token.first;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_native_in
    t_word_t    term_word;
    t_word_t    real_word;
    t_word_t    native_in;
    logic [1:0] native_negate;

    assign term_word = widen(lane_term[lane]);
    assign real_word = '{re: term_word.re, im: '0};

    always_comb begin
      native_in = '0;
      native_negate = 2'b00;
      if (lane_present[lane]) begin
        if (fused && lane_native[lane]) begin
          native_in = rotate(term_word, token_code[lane]);
          native_negate = rotate_negate(token_code[lane]);
        end else if (fused && lane_diagonal[lane]) begin
          native_in = rotate(real_word, token_code[lane]);
          native_negate = rotate_negate(token_code[lane]);
        end else if (quadratic && (lane_native[lane] || lane_diagonal[lane])) begin
          native_in = term_word;
        end else if (c_sum) begin
          native_in = conj_real(term_word, token_code[lane]);
          native_negate = {1'b0, token_code[lane][1]};
        end
      end
    end

    always_ff @(posedge clk) begin
      if (in_token.valid) begin
        native_in_q[lane] <= native_in;
        native_negate_q[lane] <= native_negate;
      end
    end
  end

  for (genvar lane = 0; lane < HALF; lane++) begin : g_reflected_in
    t_word_t    term_word;
    t_word_t    imag_word;
    t_word_t    reflected_in;
    logic [1:0] reflected_negate;
    logic [1:0] code;

    assign term_word = widen(lane_term[lane]);
    assign imag_word = '{re: term_word.im, im: '0};
    assign code = token_code[LANES-1-lane];

    always_comb begin
      reflected_in = '0;
      reflected_negate = 2'b00;
      if (lane_reflected[lane] && lane_present[lane]) begin
        if (fused) begin
          reflected_in = rotate(term_word, code);
          reflected_negate = rotate_negate(code);
        end else if (quadratic) begin
          reflected_in = term_word;
        end
      end else if (lane_diagonal[lane] && lane_present_im[lane]) begin
        if (fused) begin
          reflected_in = rotate(imag_word, code);
          reflected_negate = rotate_negate(code);
        end else if (quadratic) begin
          reflected_in = widen(lane_term_diag[lane]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (in_token.valid) begin
        reflected_in_q[lane] <= reflected_in;
        reflected_negate_q[lane] <= reflected_negate;
      end
    end
  end

  // Two trees of equal latency
  logic [LATENCY-1:0] stage_load;

  for (genvar stage = 0; stage < LATENCY; stage++) begin : g_load
    assign stage_load[stage] = token_q[stage].valid;
  end

  dmn_sum_tree #(
      .INPUTS (LANES),
      .LATENCY(LATENCY)
  ) u_native (
    .clk       (clk),
    .stage_load(stage_load),
    .in_word   (native_in_q),
    .in_negate (native_negate_q),
    .out_sum   (native_sum)
  );

  dmn_sum_tree #(
      .INPUTS (HALF),
      .LATENCY(LATENCY)
  ) u_reflected (
    .clk       (clk),
    .stage_load(stage_load),
    .in_word   (reflected_in_q),
    .in_negate (reflected_negate_q),
    .out_sum   (reflected_sum)
  );

  assign out_token = token_q[LATENCY];

endmodule
