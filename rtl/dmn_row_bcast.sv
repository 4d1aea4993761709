// Row broadcast of the two rows of a wordline to every lane.
// A fused token selects b of row w and of row LANES-1-w from the column
// registers of its bank, and their chip codes from those of its context. With
// a pending rank-1 term of the bank the selected
// b is scaled to h = sat(rnd(g·b_row)) over three more pipelined stages. A
// build token loads the h registers with the samples of its two rows instead.
// The Σ_y pass takes b of its two rows for q through a select of its own.
module dmn_row_bcast
  import dmn_pkg::*;
#(
  // Shadows the package value on purpose, so that a unit can be built for one context
  // verilator lint_off VARHIDDEN
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  parameter int unsigned BANKS    = dmn_pkg::NBANKS
  // verilator lint_on VARHIDDEN
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic     [CONTEXTS-1:0]                 flush,
  input  token_t                                  sel_token,
  input  logic     [   BANKS-1:0]                 rank1_active,
  input  g_value_t [   BANKS-1:0]                 rank1_g,
  input  b_word_t  [   BANKS-1:0][LANES-1:0]      col_b,
  input  logic     [CONTEXTS-1:0][LANES-1:0][1:0] col_code,
  // Σ_y token one stage before the row sums reach the scalar element
  // verilator lint_off UNUSEDSIGNAL
  input  token_t                                  q_token,
  // verilator lint_on UNUSEDSIGNAL
  // build token one cycle before the operand stage, and both y banks; the
  // token's wordline and bank are all that is read of it
  // verilator lint_off UNUSEDSIGNAL
  input  token_t                    row_y_token,
  // verilator lint_on UNUSEDSIGNAL
  input  y_line_t  [      1:0]      y_bank,
  // one cycle after the q token
  output b_word_t                   row_b_native,
  output b_word_t                   row_b_reflected,
  // four cycles after the select
  output h_word_t                   h_native,
  output h_word_t                   h_reflected,
  output logic     [      1:0]      h_code_native,
  output logic     [      1:0]      h_code_reflected,
  output logic     [CONTEXTS-1:0]   h_saturated,
  // a token in the select, product or rounding stages
  output logic                      inflight
);

  localparam int unsigned PROD_W = G_W + B_W;
  localparam int unsigned SHIFT = G_F + B_F - H_F;
  localparam int unsigned RND_W = PROD_W - SHIFT + 1;
  localparam int unsigned ROUND_HALF = 2 ** (SHIFT - 1);

  function automatic int unsigned ctx_index(ctx_t ctx);
    return (CONTEXTS > 1) ? int'(ctx) : 0;
  endfunction

  function automatic int unsigned bank_index(ap_bank_t bank);
    return (BANKS > 1) ? int'(bank) : 0;
  endfunction

  // Select stage
  token_t  [   3:0] token_q;
  logic    [WL_W:0] sel_reflected;
  b_word_t          b_native_q;
  b_word_t          b_reflected_q;
  logic    [   1:0] code_native_q   [4];
  logic    [   1:0] code_reflected_q[4];

  assign sel_reflected = (WL_W + 1)'(LANES - 1) - (WL_W + 1)'(sel_token.wordline);

  dmn_token_pipe #(
      .DEPTH   (4),
      .CONTEXTS(CONTEXTS)
  ) u_token (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .in_token   (sel_token),
    .stage_token(token_q),
    .inflight   (inflight)
  );

  always_ff @(posedge clk) begin
    if (sel_token.valid) begin
      b_native_q <= col_b[bank_index(sel_token.ap_bank)][sel_token.wordline];
      b_reflected_q <= col_b[bank_index(sel_token.ap_bank)][sel_reflected];
      code_native_q[0] <= col_code[ctx_index(sel_token.ctx)][sel_token.wordline];
      code_reflected_q[0] <= col_code[ctx_index(sel_token.ctx)][sel_reflected];
    end
    for (int stage = 1; stage < 4; stage++) begin
      if (token_q[stage-1].valid) begin
        code_native_q[stage] <= code_native_q[stage-1];
        code_reflected_q[stage] <= code_reflected_q[stage-1];
      end
    end
  end

  // q select of the Σ_y pass
  logic    [WL_W:0] q_reflected;
  b_word_t          q_b_native_q;
  b_word_t          q_b_reflected_q;

  assign q_reflected = (WL_W + 1)'(LANES - 1) - (WL_W + 1)'(q_token.wordline);

  always_ff @(posedge clk) begin
    if (q_token.valid) begin
      q_b_native_q <= col_b[bank_index(q_token.ap_bank)][q_token.wordline];
      q_b_reflected_q <= col_b[bank_index(q_token.ap_bank)][q_reflected];
    end
  end

  assign row_b_native = q_b_native_q;
  assign row_b_reflected = q_b_reflected_q;

  // Row samples of a build token, selected in each bank first
  logic    [WL_W:0] y_reflected_row;
  y_word_t [   1:0] y_native_bank;
  y_word_t [   1:0] y_reflected_bank;
  y_word_t          y_native;
  y_word_t          y_reflected;
  logic    [   3:0][H_W-1:0] h_y;

  assign y_reflected_row = (WL_W + 1)'(LANES - 1) - (WL_W + 1)'(row_y_token.wordline);

  for (genvar bank = 0; bank < 2; bank++) begin : g_y_bank
    assign y_native_bank[bank]    = y_bank[bank][row_y_token.wordline];
    assign y_reflected_bank[bank] = y_bank[bank][y_reflected_row];
  end

  assign y_native    = y_native_bank[row_y_token.bank];
  assign y_reflected = y_reflected_bank[row_y_token.bank];

  assign h_y = {
    H_W'(y_reflected.im), H_W'(y_reflected.re), H_W'(y_native.im), H_W'(y_native.re)
  };

  // Scale by g: four products, only while a rank-1 term of the token's bank
  // is pending. The
  // rounding stage adds the carry-save pair and the rounding half in one
  // carry-select sum.
  localparam int unsigned SAVE_W = PROD_W + 2;

  logic                               mult_load;
  logic                               save_load;
  logic                               round_load;
  g_value_t                           mult_g;
  logic     [         3:0][B_W-1:0] mult_b;
  logic     [         3:0][H_W-1:0] h_part_q;
  logic     [         3:0]          part_saturated;
  logic                               round_saturated;
  logic     [CONTEXTS-1:0]          saturated_q;

  assign mult_load = token_q[0].valid && token_q[0].mode == PASS_FUSED &&
      rank1_active[bank_index(token_q[0].ap_bank)];
  assign save_load = token_q[1].valid && token_q[1].mode == PASS_FUSED &&
      rank1_active[bank_index(token_q[1].ap_bank)];
  assign round_load = token_q[2].valid && token_q[2].mode == PASS_FUSED &&
      rank1_active[bank_index(token_q[2].ap_bank)];
  assign mult_g = rank1_g[bank_index(token_q[0].ap_bank)];
  assign mult_b = {b_reflected_q.im, b_reflected_q.re, b_native_q.im, b_native_q.re};

  for (genvar part = 0; part < 4; part++) begin : g_part
    logic        [SAVE_W-1:0] pair_sum;
    logic        [SAVE_W-1:0] pair_carry;
    logic        [SAVE_W-1:0] round_sum;
    logic        [SAVE_W-1:0] round_carry;
    logic        [SAVE_W-1:0] total;
    logic signed [ RND_W-1:0] rounded;
    logic                     too_high;
    logic                     too_low;

    dmn_mult_pipe #(
        .A_W    (G_W),
        .B_W    (B_W),
        .CHUNK_A((G_W + 3) / 4),
        .CHUNK_B((B_W + 2) / 3),
        .SAVE_W (SAVE_W)
    ) u_mult (
      .clk      (clk),
      .in_load  (mult_load),
      .in_a     (mult_g),
      .in_b     (mult_b[part]),
      .save_load(save_load),
      .out_sum  (pair_sum),
      .out_carry(pair_carry)
    );

    // Round, then clamp to the h format
    assign round_sum = pair_sum ^ pair_carry ^ SAVE_W'(ROUND_HALF);
    assign round_carry = ((pair_sum & pair_carry) | (pair_sum & SAVE_W'(ROUND_HALF)) |
                          (pair_carry & SAVE_W'(ROUND_HALF))) << 1;

    dmn_add_select #(
        .WIDTH   (SAVE_W),
        .SEGMENTS(5)
    ) u_round (
      .in_a   (round_sum),
      .in_b   (round_carry),
      .out_sum(total)
    );

    assign rounded = RND_W'($signed(total) >>> SHIFT);
    assign too_high = rounded > RND_W'(2 ** (H_W - 1) - 1);
    assign too_low = rounded < -RND_W'(2 ** (H_W - 1));
    assign part_saturated[part] = too_high || too_low;

    always_ff @(posedge clk) begin
      if (round_load) begin
        if (too_high) begin
          h_part_q[part] <= {1'b0, {(H_W - 1) {1'b1}}};
        end else if (too_low) begin
          h_part_q[part] <= {1'b1, {(H_W - 1) {1'b0}}};
        end else begin
          h_part_q[part] <= H_W'(rounded);
        end
      end else if (row_y_token.valid) begin
        h_part_q[part] <= h_y[part];
      end
    end
  end

  // Saturation counts only for present rows, in the token's own context
  assign round_saturated = round_load && (
      (token_q[2].native_present && (part_saturated[0] || part_saturated[1])) ||
      (token_q[2].reflected_present && (part_saturated[2] || part_saturated[3])));

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_saturated
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        saturated_q[ctx] <= 1'b0;
      end else begin
        saturated_q[ctx] <= round_saturated && ctx_index(token_q[2].ctx) == ctx;
      end
    end
  end

  assign h_native = '{im: h_part_q[1], re: h_part_q[0]};
  assign h_reflected = '{im: h_part_q[3], re: h_part_q[2]};
  assign h_code_native = code_native_q[3];
  assign h_code_reflected = code_reflected_q[3];
  assign h_saturated = saturated_q;

endmodule
