// MAC array: LANES lanes in pairs (p, LANES-1-p). A lane whose wordline is
// reflected sends its mirror term to its partner's column accumulator, and the
// row sums of the tree return to the column registers of the two rows of the
// wordline. Per-lane operands and the write-back word come out here. In the
// build and scale passes of the sample variant the column samples col_y take
// the place of b. The chips are kept per context, b and the column sums per
// bank.
module dmn_mac_array
  import dmn_pkg::*;
#(
  // Shadows the package value on purpose, so that a unit can be built for one context
  // verilator lint_off VARHIDDEN
  parameter  int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  parameter  int unsigned BANKS    = dmn_pkg::NBANKS,
  // verilator lint_on VARHIDDEN
  localparam int unsigned TERM_W   = SY_W + B_W + 2,
  localparam int unsigned MIRROR_W = SI_W + 1
) (
  input  logic                                        clk,
  input  logic                                        rst_n,
  input  logic      [   BANKS-1:0][L_W-1:0]           num_rows,
  input  logic      [CONTEXTS-1:0][L_W-1:0]           ctx_rows,
  input  logic      [   BANKS-1:0]                    rank1_active,
  // operand stage
  input  token_t                                      op_token,
  input  h_word_t                                     h_native,
  input  h_word_t                                     h_reflected,
  input  logic      [      1:0]                       h_code_native,
  input  logic      [      1:0]                       h_code_reflected,
  input  logic      [LANES-1:0][   1:0][    SY_W-1:0] sy_word,
  input  y_line_t                                     col_y,
  input  logic      [   BANKS-1:0][INV_M_W-1:0]       inv_m,
  // combine stage
  input  token_t                                      comb_token,
  input  logic      [LANES-1:0][   1:0][    SI_W-1:0] si_word,
  input  logic      [LANES-1:0][SI_W:0]               si_mirror_im,
  // term stage
  input  token_t                                      term_token,
  output logic      [LANES-1:0][   1:0][  TERM_W-1:0] lane_term,
  output logic      [LANES-1:0][   1:0][  TERM_W-1:0] lane_term_diag,
  output logic      [LANES-1:0]                       lane_native,
  output logic      [LANES-1:0]                       lane_reflected,
  output logic      [LANES-1:0]                       lane_diagonal,
  output logic      [LANES-1:0]                       lane_present,
  output logic      [LANES-1:0]                       lane_present_im,
  output logic      [LANES-1:0][   1:0][    SI_W-1:0] wr_line,
  output logic      [LANES-1:0][   1:0][MIRROR_W-1:0] mirror_line,
  // mirror accumulator stage
  input  token_t                                      acc_token,
  // row sum stage
  input  token_t                                      sum_token,
  input  t_word_t                                     native_sum,
  input  t_word_t                                     reflected_sum,
  // next user's chips
  input  logic                                        a_load,
  input  ctx_t                                        a_ctx,
  input  sig_word_t                                   a_chips,
  // column registers
  output b_word_t   [   BANKS-1:0][LANES-1:0]         col_b,
  output logic      [CONTEXTS-1:0][LANES-1:0][1:0]    col_code,
  output logic      [CONTEXTS-1:0]                    saturated,
  // Σ_y clamp of a scale token, in the cycle of its write
  output logic                                        scale_saturated,
  // a token at any stage of the lanes or columns, or a flag still to clear
  output logic                                        inflight
);

  function automatic int unsigned ctx_index(ctx_t ctx);
    return (CONTEXTS > 1) ? int'(ctx) : 0;
  endfunction

  // Row codes travel from the broadcast to the term stage
  localparam int unsigned CODE_STAGES = 5;

  logic [CODE_STAGES-1:0]      code_valid_q;
  logic [CODE_STAGES-1:0][1:0] code_native_q;
  logic [CODE_STAGES-1:0][1:0] code_reflected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_valid_q <= '0;
      code_native_q <= '0;
      code_reflected_q <= '0;
    end else begin
      code_valid_q <= {code_valid_q[CODE_STAGES-2:0], op_token.valid};
      if (op_token.valid) begin
        code_native_q[0] <= h_code_native;
        code_reflected_q[0] <= h_code_reflected;
      end
      for (int stage = 1; stage < CODE_STAGES; stage++) begin
        if (code_valid_q[stage-1]) begin
          code_native_q[stage] <= code_native_q[stage-1];
          code_reflected_q[stage] <= code_reflected_q[stage-1];
        end
      end
    end
  end

  // Lanes and their columns
  logic [LANES-1:0][1:0][MIRROR_W-1:0] mirror_out;
  logic [LANES-1:0]                    mirror_to_own;
  logic [LANES-1:0]                    mirror_to_partner;
  logic [LANES-1:0]                    term_saturated;
  logic [LANES-1:0]                    lane_scale_saturated;
  logic [LANES-1:0][CONTEXTS-1:0]      b_saturated;

  // Column registers by column, every bank or context side by side
  b_word_t [LANES-1:0][   BANKS-1:0]      column_b;
  logic    [LANES-1:0][CONTEXTS-1:0][1:0] column_code;
  logic    [  L_W-1:0]                    a_rows;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        col_b[bank][lane] = column_b[lane][bank];
      end
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        col_code[ctx][lane] = column_code[lane][ctx];
      end
    end
  end

  assign a_rows = ctx_rows[ctx_index(a_ctx)];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned PARTNER = LANES - 1 - lane;

    dmn_mac_lane #(
        .LANE (lane),
        .BANKS(BANKS)
    ) u_lane (
      .clk               (clk),
      .rst_n             (rst_n),
      .num_rows          (num_rows),
      .rank1_active      (rank1_active),
      .op_token          (op_token),
      .h_native          (h_native),
      .h_reflected       (h_reflected),
      .sy_word           (sy_word[lane]),
      .own_b             (column_b[lane]),
      .partner_b         (column_b[PARTNER]),
      .own_y             (col_y[lane]),
      .partner_y         (col_y[PARTNER]),
      .inv_m             (inv_m),
      .comb_token        (comb_token),
      .si_word           (si_word[lane]),
      .si_mirror_im      (si_mirror_im[lane]),
      .term_token        (term_token),
      .row_code_native   (code_native_q[CODE_STAGES-1]),
      .row_code_reflected(code_reflected_q[CODE_STAGES-1]),
      .term              (lane_term[lane]),
      .term_diag         (lane_term_diag[lane]),
      .wr_word           (wr_line[lane]),
      .mirror_word       (mirror_line[lane]),
      .term_native       (lane_native[lane]),
      .term_reflected    (lane_reflected[lane]),
      .term_diagonal     (lane_diagonal[lane]),
      .term_present      (lane_present[lane]),
      .term_present_im   (lane_present_im[lane]),
      .term_saturated    (term_saturated[lane]),
      .scale_saturated   (lane_scale_saturated[lane]),
      .mirror_out        (mirror_out[lane]),
      .mirror_to_own     (mirror_to_own[lane]),
      .mirror_to_partner (mirror_to_partner[lane])
    );

    dmn_mac_column #(
        .LANE    (lane),
        .CONTEXTS(CONTEXTS),
        .BANKS   (BANKS)
    ) u_column (
      .clk                 (clk),
      .rst_n               (rst_n),
      .num_rows            (num_rows),
      .acc_token           (acc_token),
      .sum_token           (sum_token),
      .own_mirror          (mirror_out[lane]),
      .own_mirror_valid    (mirror_to_own[lane]),
      .partner_mirror      (mirror_out[PARTNER]),
      .partner_mirror_valid(mirror_to_partner[PARTNER]),
      .row_sum             ((lane < HALF) ? native_sum : reflected_sum),
      .b_saturated         (b_saturated[lane]),
      .a_load              (a_load),
      .a_ctx               (a_ctx),
      .a_rows              (a_rows),
      .a_code              (a_chips[2*lane+:2]),
      .col_b               (column_b[lane]),
      .col_code            (column_code[lane])
    );
  end

  // Saturation of S' or b in any present lane. A lane flags S' while its
  // token is at the term stage, a column flags b in the cycle after the
  // finalize token's row-sum stage, each for its own context.
  logic [CONTEXTS-1:0] saturated_next;
  logic [CONTEXTS-1:0] saturated_q;

  always_comb begin
    saturated_next = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      saturated_next = saturated_next | b_saturated[lane];
    end
    if (|term_saturated) begin
      saturated_next[ctx_index(term_token.ctx)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q <= '0;
    end else begin
      saturated_q <= saturated_next;
    end
  end

  assign saturated = saturated_q;
  assign scale_saturated = |lane_scale_saturated;

  // Occupancy for the clock gate. Every lane shifts the same op_token.valid,
  // so code_valid_q stands for the valid chain of each lane. The tokens of
  // the later stages cover the term and mirror flags and the columns, and
  // saturated_next the saturation flags.
  logic inflight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= op_token.valid || (code_valid_q != '0) || comb_token.valid
          || term_token.valid || acc_token.valid || sum_token.valid || a_load || (|saturated_next);
    end
  end

  assign inflight = inflight_q;

endmodule
