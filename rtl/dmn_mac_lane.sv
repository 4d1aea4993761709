// One complex MAC lane. In a fused pass the lane forms
// S' = sat(S + rnd(h_row·conj(b_col))) and its conjugate mirror, in a Σ_y pass
// the doubled product Σ_y·b_col. A build pass adds y_row·conj(y_col) to the
// stored accumulator, and a scale pass turns the accumulator into Σ_y with
// inv_m. A lane below LANES/2 works on its partner's column while its wordline
// is reflected, and on the diagonal it uses its four real multipliers for the
// two real diagonal elements. The column registers and job values of every
// bank come in, and each stage takes those of its own token's bank.
module dmn_mac_lane
  import dmn_pkg::*;
#(
  parameter int unsigned LANE = 0,
  // Shadows the package value on purpose, so that a unit can be built for one context
  // verilator lint_off VARHIDDEN
  parameter int unsigned BANKS = dmn_pkg::NBANKS,
  // verilator lint_on VARHIDDEN
  localparam int unsigned TERM_W = SY_W + B_W + 2,
  localparam int unsigned MIRROR_W = SI_W + 1
) (
  input  logic                                           clk,
  input  logic                                           rst_n,
  input  logic    [   BANKS-1:0][    L_W-1:0]            num_rows,
  input  logic    [   BANKS-1:0]                         rank1_active,
  // Tokens carry the fields of every unit, and a lane reads a few of them
  // verilator lint_off UNUSEDSIGNAL
  // operand stage
  input  token_t                          op_token,
  input  h_word_t                         h_native,
  input  h_word_t                         h_reflected,
  input  logic    [    1:0][    SY_W-1:0] sy_word,
  input  b_word_t [   BANKS-1:0]                         own_b,
  input  b_word_t [   BANKS-1:0]                         partner_b,
  input  y_word_t                                        own_y,
  input  y_word_t                                        partner_y,
  input  logic    [   BANKS-1:0][INV_M_W-1:0]            inv_m,
  // combine stage
  input  token_t                          comb_token,
  input  logic    [    1:0][    SI_W-1:0] si_word,
  input  logic    [ SI_W:0]               si_mirror_im,
  // term stage
  input  token_t                          term_token,
  // verilator lint_on UNUSEDSIGNAL
  input  logic    [    1:0]               row_code_native,
  input  logic    [    1:0]               row_code_reflected,
  output logic    [    1:0][  TERM_W-1:0] term,
  output logic    [    1:0][  TERM_W-1:0] term_diag,
  output logic    [    1:0][    SI_W-1:0] wr_word,
  output logic    [    1:0][MIRROR_W-1:0] mirror_word,
  output logic                            term_native,
  output logic                            term_reflected,
  output logic                            term_diagonal,
  output logic                            term_present,
  output logic                            term_present_im,
  output logic                            term_saturated,
  output logic                            scale_saturated,
  // mirror term for the accumulator of the element's column
  output logic    [    1:0][MIRROR_W-1:0] mirror_out,
  output logic                            mirror_to_own,
  output logic                            mirror_to_partner
);

  localparam bit LOW_LANE = LANE < HALF;
  localparam int unsigned X_W = (H_W > SY_W) ? H_W : SY_W;
  localparam int unsigned PROD_W = X_W + B_W;
  localparam int unsigned RANK1_SHIFT = H_F + B_F - SI_F;
  localparam int unsigned RANK1_W = PROD_W + 1 - RANK1_SHIFT;
  localparam int unsigned PRE_W = (RANK1_W > TERM_W) ? RANK1_W : TERM_W;
  localparam int unsigned ROUND_HALF = 2 ** (RANK1_SHIFT - 1);
  localparam int unsigned SCALE_SHIFT = INV_M_F;
  localparam int unsigned SCALE_HALF = 2 ** (SCALE_SHIFT - 1);
  localparam int unsigned ROLE_STAGES = 5;
  localparam int unsigned SAVE_W = PROD_W + 2;

  localparam logic signed [SI_W-1:0] SI_MAX = {1'b0, {(SI_W - 1) {1'b1}}};
  localparam logic signed [SI_W-1:0] SI_MIN = {1'b1, {(SI_W - 1) {1'b0}}};
  localparam logic signed [SY_W-1:0] SY_MAX = {1'b0, {(SY_W - 1) {1'b1}}};
  localparam logic signed [SY_W-1:0] SY_MIN = {1'b1, {(SY_W - 1) {1'b0}}};

  function automatic int unsigned bank_index(ap_bank_t bank);
    return (BANKS > 1) ? int'(bank) : 0;
  endfunction

  // Values of the operand token's bank and of the combine token's
  logic    [    L_W-1:0] op_rows;
  logic                  op_rank1_active;
  logic    [INV_M_W-1:0] op_inv_m;
  b_word_t               op_own_b;
  b_word_t               op_partner_b;
  logic                  comb_rank1_active;
  b_word_t               comb_own_b;

  assign op_rows = num_rows[bank_index(op_token.ap_bank)];
  assign op_rank1_active = rank1_active[bank_index(op_token.ap_bank)];
  assign op_inv_m = inv_m[bank_index(op_token.ap_bank)];
  assign op_own_b = own_b[bank_index(op_token.ap_bank)];
  assign op_partner_b = partner_b[bank_index(op_token.ap_bank)];
  assign comb_rank1_active = rank1_active[bank_index(comb_token.ap_bank)];
  assign comb_own_b = own_b[bank_index(comb_token.ap_bank)];

  // Role at the operand stage, carried to the term stage; role_q[k] belongs
  // to the token k + 1 stages behind the operand stage
  logic [            4:0] role_op;
  logic [            4:0] role_q       [ROLE_STAGES];
  logic [ROLE_STAGES-1:0] role_valid_q;

  dmn_lane_role #(
      .LANE(LANE)
  ) u_role (
    .token          (op_token),
    .num_rows       (op_rows),
    .role_native    (role_op[0]),
    .role_reflected (role_op[1]),
    .role_diagonal  (role_op[2]),
    .role_present   (role_op[3]),
    .role_present_im(role_op[4])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role_valid_q <= '0;
      for (int stage = 0; stage < ROLE_STAGES; stage++) begin
        role_q[stage] <= '0;
      end
    end else begin
      role_valid_q <= {role_valid_q[ROLE_STAGES-2:0], op_token.valid};
      if (op_token.valid) begin
        role_q[0] <= role_op;
      end
      for (int stage = 1; stage < ROLE_STAGES; stage++) begin
        if (role_valid_q[stage-1]) begin
          role_q[stage] <= role_q[stage-1];
        end
      end
    end
  end

  // Operand select: absent lanes and an idle rank-1 term hold the operands
  logic                           op_fused;
  logic                           op_sy;
  logic                           op_build;
  logic                           op_scale;
  logic                           op_load;
  logic                           pp_load_q;
  logic                           save_load_q;
  logic                           pre_load_q;
  logic                           add_product_q;
  logic                           ctrl_add_q;
  logic        [    1:0]          sy_q;
  logic        [    1:0]          build_q;
  logic        [    1:0]          scale_q;
  b_word_t                        b_select;
  b_word_t                        b_second;
  y_word_t                        y_select;
  y_word_t                        y_second;
  logic signed [B_W-1:0]          inv_m_operand;
  logic signed [X_W-1:0]          acc_re;
  logic signed [X_W-1:0]          acc_im;
  h_word_t                        h_select;
  logic signed [X_W-1:0]          sy_re;
  logic signed [X_W-1:0]          sy_im;
  logic signed [X_W-1:0]          h_native_re;
  logic signed [X_W-1:0]          h_native_im;
  logic signed [X_W-1:0]          h_reflected_re;
  logic signed [X_W-1:0]          h_reflected_im;
  logic signed [X_W-1:0]          h_select_re;
  logic signed [X_W-1:0]          h_select_im;
  logic signed [    3:0][X_W-1:0] op_x;
  logic signed [    3:0][B_W-1:0] op_y;
  logic signed [    3:0][X_W-1:0] op_x_q;
  logic signed [    3:0][B_W-1:0] op_y_q;

  assign op_fused = op_token.mode == PASS_FUSED;
  assign op_sy = op_token.mode == PASS_SY;
  assign op_build = op_token.mode == PASS_BUILD;
  assign op_scale = op_token.mode == PASS_SCALE;
  assign op_load = op_token.valid && role_op[3] &&
      ((op_fused && op_rank1_active) || op_sy || op_build || op_scale);

  assign b_select = role_op[1] ? op_partner_b : op_own_b;
  assign b_second = role_op[2] ? op_partner_b : b_select;
  assign y_select = role_op[1] ? partner_y : own_y;
  assign y_second = role_op[2] ? partner_y : y_select;
  assign inv_m_operand = B_W'({1'b0, op_inv_m});

  // A scale token brings the accumulator here, read early from the Σ⁻¹
  // memory. Its parts fit Y_ACC_W bits, so the truncation is exact.
  assign acc_re = X_W'($signed(si_word[0]));
  assign acc_im = X_W'($signed(si_word[1]));
  assign h_select = role_op[1] ? h_reflected : h_native;
  assign sy_re = X_W'($signed(sy_word[0]));
  assign sy_im = X_W'($signed(sy_word[1]));
  assign h_native_re = X_W'($signed(h_native.re));
  assign h_native_im = X_W'($signed(h_native.im));
  assign h_reflected_re = X_W'($signed(h_reflected.re));
  assign h_reflected_im = X_W'($signed(h_reflected.im));
  assign h_select_re = X_W'($signed(h_select.re));
  assign h_select_im = X_W'($signed(h_select.im));

  // A build token finds the row samples in the h registers of the row
  // broadcast, so it shares the operand order of the fused pass
  always_comb begin
    if (op_sy) begin
      if (role_op[2]) begin
        op_x = {sy_im, sy_im, sy_re, sy_re};
      end else begin
        op_x = {sy_re, sy_im, sy_im, sy_re};
      end
    end else if (op_scale) begin
      op_x = {X_W'(0), acc_im, X_W'(0), acc_re};
    end else begin
      if (role_op[2]) begin
        op_x = {h_reflected_im, h_reflected_re, h_native_im, h_native_re};
      end else begin
        op_x = {h_select_re, h_select_im, h_select_im, h_select_re};
      end
    end
    if (op_scale) begin
      op_y = {B_W'(0), inv_m_operand, B_W'(0), inv_m_operand};
    end else if (op_build) begin
      op_y = {B_W'(y_second.im), B_W'(y_second.re), B_W'(y_select.im), B_W'(y_select.re)};
    end else begin
      op_y = {b_second.im, b_second.re, b_select.im, b_select.re};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_x_q <= '0;
      op_y_q <= '0;
      pp_load_q <= 1'b0;
      save_load_q <= 1'b0;
      pre_load_q <= 1'b0;
      add_product_q <= 1'b0;
      sy_q <= '0;
      build_q <= '0;
      scale_q <= '0;
    end else begin
      pp_load_q <= op_load;
      save_load_q <= pp_load_q;
      pre_load_q <= save_load_q;
      add_product_q <= pre_load_q && ctrl_add_q;
      sy_q <= {sy_q[0], op_sy};
      build_q <= {build_q[0], op_build};
      scale_q <= {scale_q[0], op_scale};
      if (op_load) begin
        op_x_q <= op_x;
        op_y_q <= op_y;
      end
    end
  end

  // Four real multipliers, each product as a carry-save pair
  logic [SAVE_W-1:0] pair_sum  [4];
  logic [SAVE_W-1:0] pair_carry[4];

  for (genvar mult = 0; mult < 4; mult++) begin : g_mult
    dmn_mult_pipe #(
        .A_W    (X_W),
        .B_W    (B_W),
        .CHUNK_A((X_W + 1) / 2),
        .CHUNK_B((B_W + 1) / 2),
        .SAVE_W (SAVE_W)
    ) u_mult (
      .clk      (clk),
      .in_load  (pp_load_q),
      .in_a     (op_x_q[mult]),
      .in_b     (op_y_q[mult]),
      .save_load(save_load_q),
      .out_sum  (pair_sum[mult]),
      .out_carry(pair_carry[mult])
    );
  end

  // Rounding stage. Each slot sums up to two products given as pairs, a
  // negated pair entering as its complement plus two, and a constant:
  //   fused  rnd(P_re, 14), rnd(P_im, 14) and -rnd(P_im, 14) for the mirror,
  //          with -rnd(x, 14) = floor((2^13 - 1 - x) / 2^14)
  //   Σ_y    the terms doubled off the diagonal, or the four products alone
  //          on it
  //   build  P_re and P_im as in the fused pass, exact
  //   scale  rnd(A_re·inv_m, 16) in slot 0 and rnd(A_im·inv_m, 16) in slot 1
  localparam int unsigned OUT_SHIFT = 0;
  localparam int unsigned OUT_PLAIN = 1;
  localparam int unsigned OUT_DOUBLE = 2;
  localparam int unsigned OUT_SCALE = 3;

  logic [3:0][SAVE_W-1:0] slot_a;
  logic [3:0][SAVE_W-1:0] slot_b;
  logic [3:0][SAVE_W-1:0] slot_c;
  logic [3:0][SAVE_W-1:0] slot_d;
  logic [3:0][SAVE_W-1:0] slot_k;
  logic [3:0][SAVE_W-1:0] slot_total;
  logic [3:0][ PRE_W-1:0] pre_next;
  // The fourth word serves the diagonal lanes below LANES/2 only
  // verilator lint_off UNUSEDSIGNAL
  logic [3:0][ PRE_W-1:0] pre_q;
  // verilator lint_on UNUSEDSIGNAL

  // Slot controls, decoded one stage early from lane copies of the mode and
  // the role, so that no broadcast signal fans out into the adders
  logic                   ctrl_sy;
  logic                   ctrl_build;
  logic                   ctrl_scale;
  logic                   ctrl_fused;
  logic                   ctrl_diagonal;
  logic [2:1]             ctrl_alternate_q;
  logic [2:0]             ctrl_use_q;
  logic [2:0]             ctrl_invert_q;
  logic [3:0]             ctrl_round_q;
  logic [3:0]             ctrl_scale_round_q;
  logic [3:0][       1:0] ctrl_low_q;
  logic [3:0][       1:0] ctrl_out_q;

  assign ctrl_sy = sy_q[1];
  assign ctrl_build = build_q[1];
  assign ctrl_scale = scale_q[1];
  assign ctrl_fused = !ctrl_sy && !ctrl_build && !ctrl_scale;
  assign ctrl_diagonal = role_q[1][2];

  always_ff @(posedge clk) begin
    if (save_load_q) begin
      ctrl_alternate_q <= {ctrl_sy, ctrl_sy && ctrl_diagonal};
      ctrl_use_q <= {
        !ctrl_sy,
        !(ctrl_sy && ctrl_diagonal) && !ctrl_scale,
        !(ctrl_sy && ctrl_diagonal) && !ctrl_scale
      };
      ctrl_invert_q <= {
        1'b1, (ctrl_fused || ctrl_build) && !ctrl_diagonal, ctrl_sy && !ctrl_diagonal
      };
      ctrl_round_q <= {1'b0, ctrl_fused, ctrl_fused, ctrl_fused};
      ctrl_scale_round_q <= {1'b0, 1'b0, ctrl_scale, ctrl_scale};
      ctrl_add_q <= ctrl_fused || ctrl_build;
      ctrl_low_q <= {
        2'd0,
        ctrl_fused ? 2'd1 : 2'd0,
        ((ctrl_fused || ctrl_build) && !ctrl_diagonal) ? 2'd2 : 2'd0,
        (ctrl_sy && !ctrl_diagonal) ? 2'd2 : 2'd0
      };
      for (int slot = 0; slot < 4; slot++) begin
        if (ctrl_fused) begin
          ctrl_out_q[slot] <= 2'(OUT_SHIFT);
        end else if (ctrl_scale) begin
          ctrl_out_q[slot] <= 2'(OUT_SCALE);
        end else if (ctrl_build || ctrl_diagonal || slot >= 2) begin
          ctrl_out_q[slot] <= 2'(OUT_PLAIN);
        end else begin
          ctrl_out_q[slot] <= 2'(OUT_DOUBLE);
        end
      end
    end
  end

  // Slot operands: slot 0 adds products 0 and 1, slot 1 products 2 and 3 (or
  // 1 alone), slot 2 products 3 and 2 (or 2 alone), slot 3 product 3
  always_comb begin
    slot_a[0] = pair_sum[0];
    slot_b[0] = pair_carry[0];
    slot_a[1] = ctrl_alternate_q[1] ? pair_sum[1] : pair_sum[2];
    slot_b[1] = ctrl_alternate_q[1] ? pair_carry[1] : pair_carry[2];
    slot_a[2] = ctrl_alternate_q[2] ? pair_sum[2] : pair_sum[3];
    slot_b[2] = ctrl_alternate_q[2] ? pair_carry[2] : pair_carry[3];
    slot_a[3] = pair_sum[3];
    slot_b[3] = pair_carry[3];
    slot_c[0] = (pair_sum[1] ^ {SAVE_W{ctrl_invert_q[0]}}) & {SAVE_W{ctrl_use_q[0]}};
    slot_d[0] = (pair_carry[1] ^ {SAVE_W{ctrl_invert_q[0]}}) & {SAVE_W{ctrl_use_q[0]}};
    slot_c[1] = (pair_sum[3] ^ {SAVE_W{ctrl_invert_q[1]}}) & {SAVE_W{ctrl_use_q[1]}};
    slot_d[1] = (pair_carry[3] ^ {SAVE_W{ctrl_invert_q[1]}}) & {SAVE_W{ctrl_use_q[1]}};
    slot_c[2] = (pair_sum[2] ^ {SAVE_W{ctrl_invert_q[2]}}) & {SAVE_W{ctrl_use_q[2]}};
    slot_d[2] = (pair_carry[2] ^ {SAVE_W{ctrl_invert_q[2]}}) & {SAVE_W{ctrl_use_q[2]}};
    slot_c[3] = '0;
    slot_d[3] = '0;
    for (int slot = 0; slot < 4; slot++) begin
      slot_k[slot] = (ctrl_round_q[slot] ? SAVE_W'(ROUND_HALF) : '0) |
          (ctrl_scale_round_q[slot] ? SAVE_W'(SCALE_HALF) : '0) | SAVE_W'(ctrl_low_q[slot]);
    end
  end

  for (genvar slot = 0; slot < 4; slot++) begin : g_slot
    logic [SAVE_W-1:0] first_sum;
    logic [SAVE_W-1:0] first_carry;
    logic [SAVE_W-1:0] second_sum;
    logic [SAVE_W-1:0] second_carry;
    logic [SAVE_W-1:0] third_sum;
    logic [SAVE_W-1:0] third_carry;

    // Five vectors to two in three 3:2 levels, then one carry-select sum
    assign first_sum = slot_a[slot] ^ slot_b[slot] ^ slot_c[slot];
    assign first_carry = ((slot_a[slot] & slot_b[slot]) | (slot_a[slot] & slot_c[slot]) |
                          (slot_b[slot] & slot_c[slot])) << 1;
    assign second_sum = first_sum ^ first_carry ^ slot_d[slot];
    assign second_carry = ((first_sum & first_carry) | (first_sum & slot_d[slot]) |
                           (first_carry & slot_d[slot])) << 1;
    assign third_sum = second_sum ^ second_carry ^ slot_k[slot];
    assign third_carry = ((second_sum & second_carry) | (second_sum & slot_k[slot]) |
                          (second_carry & slot_k[slot])) << 1;

    dmn_add_select #(
        .WIDTH   (SAVE_W),
        .SEGMENTS(4)
    ) u_add (
      .in_a   (third_sum),
      .in_b   (third_carry),
      .out_sum(slot_total[slot])
    );
  end

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      unique case (ctrl_out_q[slot])
        2'(OUT_SHIFT): begin
          pre_next[slot] = PRE_W'($signed(slot_total[slot]) >>> RANK1_SHIFT);
        end
        2'(OUT_DOUBLE): begin
          pre_next[slot] = PRE_W'(slot_total[slot] << 1);
        end
        2'(OUT_SCALE): begin
          pre_next[slot] = PRE_W'($signed(slot_total[slot]) >>> SCALE_SHIFT);
        end
        default: begin
          pre_next[slot] = PRE_W'(slot_total[slot]);
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pre_load_q) begin
      pre_q[2:0] <= pre_next[2:0];
    end
  end

  if (LOW_LANE) begin : g_pre_diag
    always_ff @(posedge clk) begin
      if (pre_load_q) begin
        pre_q[3] <= pre_next[3];
      end
    end
  end else begin : g_no_pre_diag
    // Lanes at or above LANES/2 are never diagonal
    // verilator lint_off UNUSEDSIGNAL
    logic [PRE_W-1:0] unused_pre;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_pre = pre_next[3];
    assign pre_q[3]   = '0;
  end

  // Combine stage: S' = sat(S + rnd(P)) and the mirror -sat(S_im + rnd(P_im))
  // from the stored conjugate, which clamps to [-SI_MAX, -SI_MIN]. Without a
  // pending correction the rounded term is zero, because no product was
  // formed for this token. A build token adds its exact product the same way.
  logic                                   comb_diagonal;
  logic                                   comb_present;
  logic                                   comb_present_im;
  logic                                   comb_fused;
  logic                                   comb_sy;
  logic                                   comb_c;
  logic                                   comb_build;
  logic                                   comb_scale;
  logic                                   term_load;
  logic        [         2:0][   PRE_W:0] comb_addend;
  logic        [         2:0][   PRE_W:0] comb_base;
  logic        [         2:0][   PRE_W:0] comb_total;
  logic signed [     PRE_W:0]             sum_re;
  logic signed [     PRE_W:0]             sum_im;
  logic signed [     PRE_W:0]             sum_mirror;
  logic                                   sat_re;
  logic                                   sat_im;
  logic signed [    SI_W-1:0]             new_re;
  logic signed [    SI_W-1:0]             new_im;
  logic signed [MIRROR_W-1:0]             new_mirror;
  logic signed [     PRE_W-1:0]           scaled_re;
  logic signed [     PRE_W-1:0]           scaled_im;
  logic                                   sy_sat_re;
  logic                                   sy_sat_im;
  logic signed [    SY_W-1:0]             sy_re_new;
  logic signed [    SY_W-1:0]             sy_im_new;
  logic                                   scale_saturated_q;
  logic        [         1:0][TERM_W-1:0] term_next;
  logic        [         1:0][TERM_W-1:0] term_q;
  logic        [         1:0][TERM_W-1:0] term_diag_q;
  logic signed [MIRROR_W-1:0]             mirror_im_q;
  logic                                   term_saturated_q;

  assign comb_present_im = role_q[3][4];
  assign comb_present = role_q[3][3];
  assign comb_diagonal = role_q[3][2];
  assign comb_fused = comb_token.mode == PASS_FUSED;
  assign comb_sy = comb_token.mode == PASS_SY;
  assign comb_c = comb_token.mode == PASS_FINAL && !comb_token.first;
  assign comb_build = comb_token.mode == PASS_BUILD;
  assign comb_scale = comb_token.mode == PASS_SCALE;
  assign term_load = comb_token.valid && comb_present &&
      (comb_fused || comb_sy || comb_c || comb_build || comb_scale);

  assign comb_base[0] = (PRE_W + 1)'($signed(si_word[0]));
  assign comb_base[1] = (PRE_W + 1)'($signed(si_word[1]));
  assign comb_base[2] = (PRE_W + 1)'($signed(si_mirror_im));

  for (genvar part = 0; part < 3; part++) begin : g_comb
    assign comb_addend[part] = add_product_q ? (PRE_W + 1)'($signed(pre_q[part])) : '0;

    dmn_add_select #(
        .WIDTH   (PRE_W + 1),
        .SEGMENTS(3)
    ) u_add (
      .in_a   (comb_base[part]),
      .in_b   (comb_addend[part]),
      .out_sum(comb_total[part])
    );
  end

  assign sum_re = $signed(comb_total[0]);
  assign sum_im = $signed(comb_total[1]);
  assign sum_mirror = $signed(comb_total[2]);

  always_comb begin
    sat_re = 1'b1;
    sat_im = 1'b1;
    if (sum_re > (PRE_W + 1)'(SI_MAX)) begin
      new_re = SI_MAX;
    end else if (sum_re < (PRE_W + 1)'(SI_MIN)) begin
      new_re = SI_MIN;
    end else begin
      new_re = SI_W'(sum_re);
      sat_re = 1'b0;
    end
    if (sum_im > (PRE_W + 1)'(SI_MAX)) begin
      new_im = SI_MAX;
    end else if (sum_im < (PRE_W + 1)'(SI_MIN)) begin
      new_im = SI_MIN;
    end else begin
      new_im = SI_W'(sum_im);
      sat_im = 1'b0;
    end
  end

  always_comb begin
    if (sum_mirror > -(PRE_W + 1)'(SI_MIN)) begin
      new_mirror = -MIRROR_W'(SI_MIN);
    end else if (sum_mirror < -(PRE_W + 1)'(SI_MAX)) begin
      new_mirror = -MIRROR_W'(SI_MAX);
    end else begin
      new_mirror = MIRROR_W'(sum_mirror);
    end
  end

  // Σ_y of a scale token, clamped to S15
  assign scaled_re = $signed(pre_q[0]);
  assign scaled_im = $signed(pre_q[1]);

  always_comb begin
    sy_sat_re = 1'b1;
    sy_sat_im = 1'b1;
    if (scaled_re > PRE_W'(SY_MAX)) begin
      sy_re_new = SY_MAX;
    end else if (scaled_re < PRE_W'(SY_MIN)) begin
      sy_re_new = SY_MIN;
    end else begin
      sy_re_new = SY_W'(scaled_re);
      sy_sat_re = 1'b0;
    end
    if (scaled_im > PRE_W'(SY_MAX)) begin
      sy_im_new = SY_MAX;
    end else if (scaled_im < PRE_W'(SY_MIN)) begin
      sy_im_new = SY_MIN;
    end else begin
      sy_im_new = SY_W'(scaled_im);
      sy_sat_im = 1'b0;
    end
  end

  always_comb begin
    if (comb_fused || comb_build) begin
      term_next[0] = TERM_W'(new_re);
      term_next[1] = TERM_W'(new_im);
    end else if (comb_scale) begin
      term_next[0] = TERM_W'(sy_re_new);
      term_next[1] = TERM_W'(sy_im_new);
    end else if (comb_sy) begin
      term_next[0] = TERM_W'(pre_q[0]);
      term_next[1] = TERM_W'(pre_q[1]);
    end else begin
      term_next[0] = TERM_W'(comb_own_b.re);
      term_next[1] = TERM_W'(comb_own_b.im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_q <= '0;
      mirror_im_q <= '0;
      term_saturated_q <= 1'b0;
      scale_saturated_q <= 1'b0;
    end else begin
      term_saturated_q <= term_load && comb_fused && comb_rank1_active &&
          (sat_re || (sat_im && (!comb_diagonal || comb_present_im)));
      scale_saturated_q <= term_load && comb_scale &&
          (sy_sat_re || (sy_sat_im && (!comb_diagonal || comb_present_im)));
      if (term_load) begin
        term_q <= term_next;
        if (comb_fused && !comb_diagonal) begin
          mirror_im_q <= new_mirror;
        end
      end
    end
  end

  if (LOW_LANE) begin : g_diag_term
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        term_diag_q <= '0;
      end else if (term_load && comb_sy && comb_diagonal) begin
        term_diag_q[0] <= TERM_W'(pre_q[2]);
        term_diag_q[1] <= TERM_W'(pre_q[3]);
      end
    end
  end else begin : g_no_diag_term
    assign term_diag_q = '0;
  end

  assign term = term_q;
  assign term_diag = term_diag_q;
  assign wr_word = {SI_W'(term_q[1]), SI_W'(term_q[0])};
  assign mirror_word = {mirror_im_q, MIRROR_W'($signed(term_q[0]))};
  assign {term_present_im, term_present, term_diagonal, term_reflected, term_native} = role_q[4];
  assign term_saturated = term_saturated_q;
  assign scale_saturated = scale_saturated_q;

  // Mirror term conj(S')·a_row for the accumulator of the element's column,
  // registered before the accumulator
  logic                                     term_fused;
  logic        [         1:0]               mirror_code;
  logic signed [MIRROR_W-1:0]               mirror_re;
  logic signed [MIRROR_W-1:0]               mirror_im;
  logic        [         1:0][MIRROR_W-1:0] mirror_next;
  logic        [         1:0][MIRROR_W-1:0] mirror_q;
  logic                                     mirror_own_q;
  logic                                     mirror_partner_q;

  assign term_fused  = term_token.valid && term_token.mode == PASS_FUSED;
  assign mirror_code = term_reflected ? row_code_reflected : row_code_native;
  assign mirror_re   = MIRROR_W'($signed(term_q[0]));
  assign mirror_im   = mirror_im_q;

  always_comb begin
    unique case (mirror_code)
      2'd0: mirror_next = {mirror_im, mirror_re};
      2'd1: mirror_next = {mirror_re, -mirror_im};
      2'd2: mirror_next = {-mirror_im, -mirror_re};
      default: mirror_next = {-mirror_re, mirror_im};
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_q <= '0;
      mirror_own_q <= 1'b0;
      mirror_partner_q <= 1'b0;
    end else begin
      mirror_own_q <= term_fused && term_native && term_present;
      mirror_partner_q <= term_fused && term_reflected && term_present;
      if (term_fused && term_present && !term_diagonal) begin
        mirror_q <= mirror_next;
      end
    end
  end

  assign mirror_out = mirror_q;
  assign mirror_to_own = mirror_own_q;
  assign mirror_to_partner = mirror_partner_q;

endmodule
