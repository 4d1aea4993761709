// Cluster combining of the scalar element. We keep the c of every cluster
// position, form the weights w1 = ω·β and w2 = rnd(w1·β, 15), sum
// H = Σ u·c and take recip(H) while the passes run, add up N as each q
// arrives and launch N·m for e. Once the scalar element hands back d, each
// position gets dβ, D = 1 + dβ·c, recip(D) and g. The shared multiplier and
// the divider serve every step; products of an older update are dropped.
module dmn_scalar_combine
  import dmn_pkg::*;
#(
  localparam int unsigned POS_W  = $clog2(NBANKS_MAX),
  localparam int unsigned E_WIDE = E_W + 2
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             flush,
  // update of the scalar element
  input  logic                             busy,
  input  logic                             epoch,
  input  logic             [    APS_W-1:0] count,
  input  logic                             c_positive,
  input  logic                             c_valid,
  input  logic                             c_first,
  input  c_value_t                         c_value,
  input  logic             [    APS_W-1:0] cluster_count,
  input  beta_t            [NBANKS_MAX-1:0] cluster_beta,
  input  weight_t          [NBANKS_MAX-1:0] cluster_weight,
  // q of each pass and the end of the last
  input  logic                             q_final,
  input  logic             [    POS_W-1:0] final_pos,
  input  q_value_t                         q_value,
  input  logic                             q_done,
  // e = N·m before rounding, then d back from the clamp
  output logic                             h_known,
  output logic                             h_zero,
  output logic                             e_valid,
  output logic signed      [   E_WIDE-1:0] e_wide,
  output logic                             e_fits,
  output logic                             e_negative,
  input  logic                             d_valid,
  input  e_value_t                         d,
  // g of every position
  output logic                             denom_reject,
  output logic                             g_last,
  output g_value_t         [NBANKS_MAX-1:0] g_all,
  output logic                             g_saturated_any,
  output logic                             launch_square,
  output logic                             launch_cm,
  output logic                             launch_e,
  output logic                             launch_dc,
  output logic                             launch_g,
  output logic                             inflight
);

  // Scale steps of x = q·2^Q_ALIGN − c, D = 2^DENOM_SHIFT + dβ·c and the
  // rounding shifts n + RECIP_T − E_SHIFT of e and n + RECIP_T − G_SHIFT of g
  localparam int unsigned Q_ALIGN = C_F - Q_F;
  localparam int unsigned DENOM_SHIFT = E_F + C_F;
  localparam int unsigned E_SHIFT = C_F + E_F;
  localparam int unsigned G_SHIFT = C_F + G_F;

  // Reciprocal operands: H = Σ u·c below 2^(2·(C_W − 1) + 2) and D, both
  // positive. N sums up to NBANKS_MAX terms x.
  localparam int unsigned H_TOTAL_W = 2 * (C_W - 1) + 2;
  localparam int unsigned DENOM_W = E_W + C_W - 1;
  localparam int unsigned RECIP_X_W = H_TOTAL_W > DENOM_W ? H_TOTAL_W : DENOM_W;
  localparam int unsigned EXP_W = $clog2(RECIP_X_W);
  localparam int unsigned N_W = Q_W + Q_ALIGN + 3;

  // Shared multiplier: a is u, N, N − c, q·2^Q_ALIGN or ±dβ, b is c or a
  // mantissa. The widest results are N·m and H.
  localparam int unsigned MUL_A_MIN = E_W + 1 > C_W ? E_W + 1 : C_W;
  localparam int unsigned MUL_A_W = N_W > MUL_A_MIN ? N_W : MUL_A_MIN;
  localparam int unsigned MUL_B_W = C_W > RECIP_T + 1 ? C_W : RECIP_T + 1;
  localparam int unsigned E_PRODUCT_W = N_W + RECIP_T + 1;
  localparam int unsigned DC_PRODUCT_W = E_W + C_W;
  localparam int unsigned H_SIGNED_W = H_TOTAL_W + 1;
  localparam int unsigned MUL_P_MIN = DC_PRODUCT_W > H_SIGNED_W ? DC_PRODUCT_W : H_SIGNED_W;
  localparam int unsigned MUL_P_W = E_PRODUCT_W > MUL_P_MIN ? E_PRODUCT_W : MUL_P_MIN;
  localparam int unsigned MUL_LO_W = MUL_P_W / 2;
  localparam int unsigned MUL_A_SLICE = (MUL_A_W + 2) / 3;
  localparam int unsigned MUL_B_SLICE = (MUL_B_W + 2) / 3;
  localparam int unsigned CM_W = N_W + RECIP_T;
  localparam int unsigned MUL_ADD_MIN = H_SIGNED_W > DENOM_SHIFT + 2 ? H_SIGNED_W : DENOM_SHIFT + 2;
  localparam int unsigned MUL_ADD_W = CM_W > MUL_ADD_MIN ? CM_W : MUL_ADD_MIN;

  // The output shifter returns W = v·2^(1−s) for e and g, and W then rounds
  // to floor((W + 1) / 2). MUL_PRE keeps every right shift at zero or above.
  localparam int unsigned E_PRE = E_SHIFT - RECIP_T + 1;
  localparam int unsigned G_PRE = G_SHIFT - RECIP_T + 1;
  localparam int unsigned MUL_PRE = E_PRE > G_PRE ? E_PRE : G_PRE;
  localparam int unsigned MUL_OUT_W = MUL_P_W + MUL_PRE;
  localparam int unsigned SHIFT_W = $clog2(RECIP_X_W + MUL_PRE);
  localparam int unsigned G_WIDE = G_W + 2;

  // Weight products
  localparam int unsigned W1_W = BETA_W + WEIGHT_W;
  localparam int unsigned WEIGHT_SHIFT = 30;
  localparam int unsigned Q_SCALED_W = Q_W + Q_ALIGN;
  localparam int unsigned U_P_W = C_W + W1_W + 1;
  localparam int unsigned N_P_W = Q_SCALED_W + W1_W + 2;
  localparam int unsigned DB_B_W = BETA_W + 1;
  localparam int unsigned DB_P_W = E_W + DB_B_W + 1;

  localparam logic signed [G_W-1:0] G_MAX = {1'b0, {(G_W - 1) {1'b1}}};
  localparam logic signed [G_W-1:0] G_MIN = {1'b1, {(G_W - 1) {1'b0}}};

  typedef enum logic [2:0] {
    MUL_SQUARE = 3'd0,
    MUL_CM     = 3'd1,
    MUL_E      = 3'd2,
    MUL_DC     = 3'd3,
    MUL_G      = 3'd4
  } mul_op_e;

  typedef enum logic {
    RECIP_SQUARE = 1'b0,
    RECIP_DENOM  = 1'b1
  } recip_op_e;

  // Position of an operation in the cluster, and the update it belongs to
  typedef struct packed {
    logic             epoch;
    logic             last;
    logic [POS_W-1:0] pos;
  } step_tag_t;

  typedef struct packed {
    step_tag_t step;
    mul_op_e   op;
  } mul_tag_t;

  typedef struct packed {
    step_tag_t step;
    recip_op_e op;
  } div_tag_t;

  typedef struct packed {
    logic             epoch;
    logic [POS_W-1:0] pos;
  } weight_tag_t;

  // c of every position
  logic start;
  logic [POS_W-1:0] c_pos;
  logic c_is_last;
  logic c_unit;
  logic [POS_W-1:0] last_pos;
  logic [NBANKS_MAX-1:0] unit_q;
  logic beta_unit_q;
  logic fast_last;
  logic [POS_W-1:0] c_next_pos;
  logic [NBANKS_MAX-1:0] c_have;
  c_value_t c_store[NBANKS_MAX];

  assign start = c_valid && c_first;
  assign c_pos = c_first ? '0 : c_next_pos;
  assign c_is_last = c_first ? cluster_count == APS_W'(1) : c_next_pos == last_pos;
  assign c_unit = c_first ? cluster_weight[0] == WEIGHT_ONE && cluster_beta[0] == BETA_ONE
                          : unit_q[c_next_pos];
  assign last_pos = POS_W'(count - APS_W'(1));
  assign fast_last = unit_q[last_pos];

  always_ff @(posedge clk) begin
    if (start) begin
      for (int pos = 0; pos < NBANKS_MAX; pos++) begin
        unit_q[pos] <= cluster_weight[pos] == WEIGHT_ONE && cluster_beta[pos] == BETA_ONE;
      end
    end
    if (c_valid) begin
      c_store[c_pos] <= c_value;
    end
  end

  // β of every position in the cluster is one
  logic [NBANKS_MAX-1:0] beta_one_q;

  always_comb begin
    beta_unit_q = 1'b1;
    for (int pos = 0; pos < NBANKS_MAX; pos++) begin
      if (APS_W'(pos) < count && !beta_one_q[pos]) begin
        beta_unit_q = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int pos = 0; pos < NBANKS_MAX; pos++) begin
        beta_one_q[pos] <= cluster_beta[pos] == BETA_ONE;
      end
    end
  end

  // Weights: w1 one cycle after start, w2 two cycles later
  beta_t   [NBANKS_MAX-1:0] beta_q;
  weight_t [NBANKS_MAX-1:0] weight_q;
  logic    [  W1_W-1:0] w1_q       [NBANKS_MAX];
  logic    [W1_W+BETA_W-1:0] w1_beta_q[NBANKS_MAX];
  logic    [  W1_W-1:0] w2_q       [NBANKS_MAX];
  logic    [       2:0] weight_stage;
  logic                 weights_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_stage <= '0;
    end else if (flush) begin
      weight_stage <= '0;
    end else begin
      weight_stage <= {weight_stage[1:0], start};
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      beta_q   <= cluster_beta;
      weight_q <= cluster_weight;
    end
  end

  for (genvar pos = 0; pos < NBANKS_MAX; pos++) begin : g_weight
    always_ff @(posedge clk) begin
      if (weight_stage[0]) begin
        w1_q[pos] <= W1_W'(beta_q[pos]) * W1_W'(weight_q[pos]);
      end
      if (weight_stage[1]) begin
        w1_beta_q[pos] <= (W1_W + BETA_W)'(w1_q[pos]) * (W1_W + BETA_W)'(beta_q[pos]);
      end
      if (weight_stage[2]) begin
        w2_q[pos] <= W1_W'((w1_beta_q[pos] + (W1_W + BETA_W)'(1 << (BETA_F - 1))) >> BETA_F);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_valid <= 1'b0;
    end else if (flush || start) begin
      weights_valid <= 1'b0;
    end else if (weight_stage[2]) begin
      weights_valid <= 1'b1;
    end
  end

  // u = rnd(w2·c, 30) of each weighted position
  logic u_launch;
  logic [POS_W-1:0] u_pos;
  logic [NBANKS_MAX-1:0] u_started;
  logic [NBANKS_MAX-1:0] u_ready;
  c_value_t u_store[NBANKS_MAX];
  logic signed [ C_W-1:0] u_a[1];
  logic signed [W1_W-1:0] u_b[1];
  logic u_out_valid;
  weight_tag_t u_out_tag;
  // the low WEIGHT_SHIFT bits only round
  // verilator lint_off UNUSEDSIGNAL
  logic signed [U_P_W-1:0] u_product;
  // verilator lint_on UNUSEDSIGNAL
  logic u_inflight;
  logic u_valid;

  always_comb begin
    u_launch = 1'b0;
    u_pos = '0;
    for (int pos = NBANKS_MAX - 1; pos >= 0; pos--) begin
      if (c_have[pos] && !unit_q[pos] && !u_started[pos] && c_store[pos] > 0) begin
        u_launch = busy && weights_valid;
        u_pos = POS_W'(pos);
      end
    end
  end

  assign u_a[0] = c_store[u_pos];
  assign u_b[0] = $signed(w2_q[u_pos]);

  dmn_multiplier #(
      .NUM_PRODUCTS(1),
      .A_W(C_W),
      .B_W(W1_W),
      .A_SLICE((C_W + 2) / 3),
      .B_SLICE(W1_W / 2),
      .ADD_W(WEIGHT_SHIFT + 1),
      .P_W(U_P_W),
      .LO_W(U_P_W / 2),
      .PRE_SHIFT(0),
      .SHIFT_W(1),
      .TAG_W($bits(weight_tag_t))
  ) u_u_mul (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(u_launch),
    .in_tag({epoch, u_pos}),
    .in_a(u_a),
    .in_b(u_b),
    .in_addend((WEIGHT_SHIFT + 1)'(1) <<< (WEIGHT_SHIFT - 1)),
    .in_shift(1'b0),
    .out_valid(u_out_valid),
    .out_tag(u_out_tag),
    .out_value(u_product),
    .inflight(u_inflight)
  );

  assign u_valid = u_out_valid && u_out_tag.epoch == epoch;

  always_ff @(posedge clk) begin
    if (u_valid) begin
      u_store[u_out_tag.pos] <= u_product[WEIGHT_SHIFT+:C_W];
    end
  end

  // N term rnd(w1·q·2^Q_ALIGN − w1·c, 30), added to the sum a cycle later
  logic n_launch;
  logic n_valid;
  logic signed [N_W-1:0] n_sum;
  logic [APS_W-1:0] n_count;
  logic n_ready;
  logic n_last;
  logic n_alone;
  logic signed [Q_SCALED_W-1:0] n_a[2];
  logic signed [W1_W-1:0] n_b[2];
  logic n_out_valid;
  weight_tag_t n_out_tag;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [N_P_W-1:0] n_product;
  weight_tag_t unused_n_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic n_inflight;

  assign n_launch = busy && q_final && c_positive && !(final_pos == last_pos && fast_last);
  assign n_ready = n_count == (fast_last ? APS_W'(last_pos) : count);
  assign n_last = n_valid && n_count + APS_W'(1) == count;
  // A cluster of one launches e straight from the N product, a cycle ahead
  // of the sum, so that only the N multiply is added to the unit schedule
  assign n_alone = n_out_valid && n_out_tag.epoch == epoch && count == APS_W'(1);

  assign n_a[0] = Q_SCALED_W'(q_value) <<< Q_ALIGN;
  assign n_a[1] = Q_SCALED_W'(c_store[final_pos]);
  assign n_b[0] = $signed(w1_q[final_pos]);
  assign n_b[1] = -$signed(w1_q[final_pos]);

  dmn_multiplier #(
      .NUM_PRODUCTS(2),
      .A_W(Q_SCALED_W),
      .B_W(W1_W),
      .A_SLICE((Q_SCALED_W + 2) / 3),
      .B_SLICE(W1_W / 2),
      .ADD_W(WEIGHT_SHIFT + 1),
      .P_W(N_P_W),
      .LO_W(N_P_W / 2),
      .PRE_SHIFT(0),
      .SHIFT_W(1),
      .TAG_W($bits(weight_tag_t))
  ) u_n_mul (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(n_launch),
    .in_tag({epoch, final_pos}),
    .in_a(n_a),
    .in_b(n_b),
    .in_addend((WEIGHT_SHIFT + 1)'(1) <<< (WEIGHT_SHIFT - 1)),
    .in_shift(1'b0),
    .out_valid(n_out_valid),
    .out_tag(n_out_tag),
    .out_value(n_product),
    .inflight(n_inflight)
  );

  assign unused_n_tag = n_out_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_valid <= 1'b0;
    end else if (flush) begin
      n_valid <= 1'b0;
    end else begin
      n_valid <= n_out_valid && n_out_tag.epoch == epoch && !start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      n_sum <= '0;
    end else if (n_out_valid && n_out_tag.epoch == epoch) begin
      n_sum <= n_sum + N_W'(n_product[N_P_W-1:WEIGHT_SHIFT]);
    end
  end

  // dβ = rnd(d·β, 15) of every position at once
  logic db_launch;
  logic db_valid;
  e_value_t [NBANKS_MAX-1:0] db_value;
  logic [NBANKS_MAX-1:0] db_out_valid;
  logic [NBANKS_MAX-1:0] db_out_epoch;
  logic [NBANKS_MAX-1:0] db_inflight;

  for (genvar pos = 0; pos < NBANKS_MAX; pos++) begin : g_db
    logic signed [E_W-1:0] db_a[1];
    logic signed [DB_B_W-1:0] db_b[1];
    // verilator lint_off UNUSEDSIGNAL
    logic signed [DB_P_W-1:0] db_product;
    // verilator lint_on UNUSEDSIGNAL

    assign db_a[0] = d;
    assign db_b[0] = $signed({1'b0, beta_q[pos]});

    dmn_multiplier #(
        .NUM_PRODUCTS(1),
        .A_W(E_W),
        .B_W(DB_B_W),
        .A_SLICE((E_W + 2) / 3),
        .B_SLICE(DB_B_W),
        .ADD_W(BETA_F + 1),
        .P_W(DB_P_W),
        .LO_W(DB_P_W / 2),
        .PRE_SHIFT(0),
        .SHIFT_W(1),
        .TAG_W(1)
    ) u_db_mul (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(db_launch),
      .in_tag(epoch),
      .in_a(db_a),
      .in_b(db_b),
      .in_addend((BETA_F + 1)'(1) <<< (BETA_F - 1)),
      .in_shift(1'b0),
      .out_valid(db_out_valid[pos]),
      .out_tag(db_out_epoch[pos]),
      .out_value(db_product),
      .inflight(db_inflight[pos])
    );

    assign db_value[pos] = db_product[BETA_F+:E_W];
  end

  assign db_valid = &db_out_valid && db_out_epoch == {NBANKS_MAX{epoch}};

  // Shared multiplier and reciprocal pipeline
  logic mul_in_valid;
  mul_tag_t mul_in_tag;
  logic signed [MUL_A_W-1:0] mul_in_a[1];
  logic signed [MUL_B_W-1:0] mul_in_b[1];
  logic signed [MUL_ADD_W-1:0] mul_in_addend;
  logic [SHIFT_W-1:0] mul_in_shift;
  logic mul_out_valid;
  logic [$bits(mul_tag_t)-1:0] mul_out_bits;
  mul_tag_t mul_out_tag;
  logic signed [MUL_OUT_W-1:0] mul_out_value;

  logic div_in_valid;
  div_tag_t div_in_tag;
  logic [RECIP_X_W-1:0] div_in_value;
  logic div_out_valid;
  logic [$bits(div_tag_t)-1:0] div_out_bits;
  div_tag_t div_out_tag;
  logic [RECIP_T-1:0] div_out_mantissa;
  logic [EXP_W-1:0] div_out_exponent;
  logic shared_inflight;
  logic divider_inflight;

  logic mul_own;
  logic div_own;
  logic launch_square_now;
  logic square_done;
  logic cm_done;
  logic e_done;
  logic dc_done;
  logic g_done;
  logic denom_positive;

  logic cm_ready;
  logic m_ready;
  logic e_started;
  logic square_busy;
  logic [APS_W-1:0] square_count;
  logic [POS_W-1:0] square_pos;
  logic [ H_TOTAL_W-1:0] h_sum;
  logic square_ready;
  logic signed [MUL_A_W-1:0] square_a;
  logic dc_first;
  logic dc_active;
  logic [POS_W-1:0] dc_pos;
  logic dc_rejected;
  logic d_zero;

  logic [RECIP_T-1:0] c_mantissa_s0;
  logic [EXP_W-1:0] c_exponent_s0;
  logic signed [MUL_ADD_W-1:0] neg_cm_s0;
  logic signed [N_W-1:0] cm_a_s0;
  e_value_t [NBANKS_MAX-1:0] db_s0;
  logic signed [E_W:0] d_neg_s1;
  logic signed [E_W:0] db_neg_s1[NBANKS_MAX];

  assign mul_out_tag = mul_tag_t'(mul_out_bits);
  assign div_out_tag = div_tag_t'(div_out_bits);
  // An update rejected at its last D may leave reciprocals of earlier
  // positions in the divider. They carry the old epoch and are dropped.
  assign mul_own = busy && mul_out_valid && mul_out_tag.step.epoch == epoch;
  assign div_own = busy && div_out_valid && div_out_tag.step.epoch == epoch;
  assign d_zero = d == '0;

  // The square of the first position goes in with its c when it may; any
  // other waits until the previous one has been added into h_sum
  always_comb begin
    square_pos = POS_W'(square_count);
    square_ready = busy && !square_busy && !c_valid && square_count < count && c_have[square_pos]
        && c_store[square_pos] > 0 && (unit_q[square_pos] || u_ready[square_pos]);
    square_a = unit_q[square_pos] ? MUL_A_W'(c_store[square_pos])
                                  : MUL_A_W'(u_store[square_pos]);
    launch_square_now = c_valid && c_value > 0 && c_unit && (c_first || (!square_busy
        && square_pos == c_next_pos));
    launch_square = launch_square_now || square_ready;
    launch_cm = div_own && div_out_tag.op == RECIP_SQUARE && fast_last;
    launch_e = busy && !e_started && c_positive
        && (fast_last ? q_done && cm_ready : (n_ready || n_last || n_alone) && m_ready);
    dc_first = busy && (beta_unit_q ? d_valid && !d_zero : db_valid);
    launch_dc = dc_first || (busy && dc_active);
    db_launch = busy && d_valid && !d_zero && !beta_unit_q;
    launch_g = div_own && div_out_tag.op == RECIP_DENOM;
  end

  // Operand select; the launches of one update never coincide
  always_comb begin
    mul_in_valid        = 1'b0;
    mul_in_tag.op       = MUL_SQUARE;
    mul_in_tag.step     = '{epoch: epoch, last: 1'b0, pos: '0};
    mul_in_a[0]         = square_a;
    mul_in_b[0]         = MUL_B_W'(c_store[square_pos]);
    mul_in_addend       = MUL_ADD_W'($signed({1'b0, h_sum}));
    mul_in_shift        = SHIFT_W'(MUL_PRE);
    if (launch_square) begin
      mul_in_valid         = 1'b1;
      mul_in_tag.step.pos  = square_pos;
      mul_in_tag.step.last = square_pos == last_pos;
    end
    if (launch_square_now) begin
      mul_in_tag.step.pos  = c_pos;
      mul_in_tag.step.last = c_is_last;
      mul_in_a[0]          = MUL_A_W'(c_value);
      mul_in_b[0]          = MUL_B_W'(c_value);
      if (c_first) begin
        mul_in_tag.step.epoch = !epoch;
        mul_in_addend         = '0;
      end
    end
    if (launch_cm) begin
      mul_in_valid  = 1'b1;
      mul_in_tag.op = MUL_CM;
      mul_in_a[0]   = MUL_A_W'(cm_a_s0);
      mul_in_b[0]   = MUL_B_W'(div_out_mantissa);
      mul_in_addend = '0;
    end
    if (launch_e) begin
      // N·m = q·2^Q_ALIGN·m + (N − c)·m on the fast path, then
      // W = N·m·2^E_PRE >> n
      mul_in_valid  = 1'b1;
      mul_in_tag.op = MUL_E;
      mul_in_b[0]   = MUL_B_W'(c_mantissa_s0);
      mul_in_shift  = SHIFT_W'(c_exponent_s0) + SHIFT_W'(MUL_PRE - E_PRE);
      if (fast_last) begin
        mul_in_a[0]   = MUL_A_W'(q_value) <<< Q_ALIGN;
        mul_in_addend = neg_cm_s0;
      end else if (n_alone) begin
        mul_in_a[0]   = MUL_A_W'(N_W'(n_product[N_P_W-1:WEIGHT_SHIFT]));
        mul_in_addend = '0;
      end else begin
        mul_in_a[0]   = MUL_A_W'(n_sum);
        mul_in_addend = '0;
      end
    end
    if (launch_dc) begin
      mul_in_valid         = 1'b1;
      mul_in_tag.op        = MUL_DC;
      mul_in_tag.step.pos  = dc_pos;
      mul_in_tag.step.last = dc_pos == last_pos;
      if (beta_unit_q) begin
        mul_in_a[0] = MUL_A_W'(d);
      end else if (dc_first) begin
        mul_in_a[0] = MUL_A_W'(db_value[0]);
      end else begin
        mul_in_a[0] = MUL_A_W'(db_s0[dc_pos]);
      end
      mul_in_b[0]          = MUL_B_W'(c_store[dc_pos]);
      mul_in_addend        = MUL_ADD_W'(1) <<< DENOM_SHIFT;
    end
    if (launch_g) begin
      // W = −dβ·m·2^G_PRE >> n
      mul_in_valid    = 1'b1;
      mul_in_tag.op   = MUL_G;
      mul_in_tag.step = div_out_tag.step;
      mul_in_a[0]     = beta_unit_q ? MUL_A_W'(d_neg_s1) : MUL_A_W'(db_neg_s1[div_out_tag.step.pos]);
      mul_in_b[0]     = MUL_B_W'(div_out_mantissa);
      mul_in_addend   = '0;
      mul_in_shift    = SHIFT_W'(div_out_exponent) + SHIFT_W'(MUL_PRE - G_PRE);
    end
  end

  dmn_multiplier #(
      .NUM_PRODUCTS(1),
      .A_W(MUL_A_W),
      .B_W(MUL_B_W),
      .A_SLICE(MUL_A_SLICE),
      .B_SLICE(MUL_B_SLICE),
      .ADD_W(MUL_ADD_W),
      .P_W(MUL_P_W),
      .LO_W(MUL_LO_W),
      .PRE_SHIFT(MUL_PRE),
      .SHIFT_W(SHIFT_W),
      .TAG_W($bits(mul_tag_t))
  ) u_shared_mul (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(mul_in_valid),
    .in_tag(mul_in_tag),
    .in_a(mul_in_a),
    .in_b(mul_in_b),
    .in_addend(mul_in_addend),
    .in_shift(mul_in_shift),
    .out_valid(mul_out_valid),
    .out_tag(mul_out_bits),
    .out_value(mul_out_value),
    .inflight(shared_inflight)
  );

  always_comb begin
    square_done = mul_own && mul_out_tag.op == MUL_SQUARE;
    cm_done = mul_own && mul_out_tag.op == MUL_CM;
    e_done = mul_own && mul_out_tag.op == MUL_E;
    dc_done = mul_own && mul_out_tag.op == MUL_DC;
    g_done = mul_own && mul_out_tag.op == MUL_G;
    denom_positive = !mul_out_value[MUL_P_W-1] && mul_out_value[MUL_P_W-1:0] != '0;
    div_in_value = mul_out_value[RECIP_X_W-1:0];
    div_in_valid = (square_done && mul_out_tag.step.last && div_in_value != '0)
        || (dc_done && denom_positive);
    div_in_tag.op = dc_done ? RECIP_DENOM : RECIP_SQUARE;
    div_in_tag.step = mul_out_tag.step;
  end

  dmn_divider #(
      .X_W  (RECIP_X_W),
      .TAG_W($bits(div_tag_t))
  ) u_divider (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(div_in_valid),
    .in_tag(div_in_tag),
    .in_value(div_in_value),
    .out_valid(div_out_valid),
    .out_tag(div_out_bits),
    .out_mantissa(div_out_mantissa),
    .out_exponent(div_out_exponent),
    .inflight(divider_inflight)
  );

  // recip(H) and −(N − c)·m are kept for the e multiply
  always_ff @(posedge clk) begin
    if (div_own && div_out_tag.op == RECIP_SQUARE) begin
      c_mantissa_s0 <= div_out_mantissa;
      c_exponent_s0 <= div_out_exponent;
    end
  end

  always_ff @(posedge clk) begin
    if (cm_done) begin
      neg_cm_s0 <= mul_out_value[MUL_ADD_W-1:0];
    end
    cm_a_s0 <= n_sum - N_W'(c_store[last_pos]);
  end

  // H of the earlier positions
  always_ff @(posedge clk) begin
    if (start) begin
      h_sum <= '0;
    end else if (square_done && !mul_out_tag.step.last) begin
      h_sum <= mul_out_value[H_TOTAL_W-1:0];
    end
  end

  // e before its rounding, for the clamp
  assign e_valid = e_done;
  assign e_wide = mul_out_value[E_WIDE-1:0];
  assign e_fits = mul_out_value[MUL_OUT_W-1:E_WIDE-1] == '0
      || mul_out_value[MUL_OUT_W-1:E_WIDE-1] == '1;
  assign e_negative = mul_out_value[MUL_OUT_W-1];

  // dβ of every position, and their negatives for g
  always_ff @(posedge clk) begin
    if (d_valid) begin
      d_neg_s1 <= -(E_W + 1)'(d);
    end
    if (db_valid) begin
      db_s0 <= db_value;
    end
  end

  for (genvar pos = 0; pos < NBANKS_MAX; pos++) begin : g_db_neg
    always_ff @(posedge clk) begin
      db_neg_s1[pos] <= -(E_W + 1)'(db_s0[pos]);
    end
  end

  // g
  logic signed [G_WIDE-1:0] g_wide;
  logic signed [G_WIDE-1:0] g_value;
  logic g_fits;
  logic g_high;
  logic g_low;
  g_value_t g_next;
  g_value_t g_store[NBANKS_MAX];
  logic g_saturated;

  always_comb begin
    g_wide = mul_out_value[G_WIDE-1:0];
    g_fits = mul_out_value[MUL_OUT_W-1:G_WIDE-1] == '0 || mul_out_value[MUL_OUT_W-1:G_WIDE-1] == '1;
    g_value = G_WIDE'(((G_WIDE + 1)'(g_wide) + (G_WIDE + 1)'(1)) >>> 1);
    g_high = g_fits ? g_value > G_WIDE'(G_MAX) : !mul_out_value[MUL_OUT_W-1];
    g_low = g_fits ? g_value < G_WIDE'(G_MIN) : mul_out_value[MUL_OUT_W-1];
    if (g_high) begin
      g_next = G_MAX;
    end else if (g_low) begin
      g_next = G_MIN;
    end else begin
      g_next = g_value[G_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (g_done) begin
      g_store[mul_out_tag.step.pos] <= g_next;
    end
    if (start) begin
      for (int pos = 0; pos < NBANKS_MAX; pos++) begin
        g_store[pos] <= '0;
      end
    end
  end

  // Ends of the update: a D at or below zero, or the g of the last position
  always_comb begin
    denom_reject = dc_done && mul_out_tag.step.last && (dc_rejected || !denom_positive);
    g_last = g_done && mul_out_tag.step.last;
    g_saturated_any = g_saturated || g_high || g_low;
    for (int pos = 0; pos < NBANKS_MAX; pos++) begin
      g_all[pos] = POS_W'(pos) == mul_out_tag.step.pos ? g_next : g_store[pos];
    end
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_ready     <= 1'b0;
      m_ready      <= 1'b0;
      e_started    <= 1'b0;
      h_known      <= 1'b0;
      h_zero       <= 1'b0;
      c_next_pos   <= '0;
      c_have       <= '0;
      u_started    <= '0;
      u_ready      <= '0;
      n_count      <= '0;
      square_busy  <= 1'b0;
      square_count <= '0;
      dc_active    <= 1'b0;
      dc_pos       <= '0;
      dc_rejected  <= 1'b0;
      g_saturated  <= 1'b0;
    end else if (flush) begin
      cm_ready     <= 1'b0;
      m_ready      <= 1'b0;
      e_started    <= 1'b0;
      h_known      <= 1'b0;
      h_zero       <= 1'b0;
      c_have       <= '0;
      u_started    <= '0;
      u_ready      <= '0;
      square_busy  <= 1'b0;
      dc_active    <= 1'b0;
    end else if (start) begin
      cm_ready     <= 1'b0;
      m_ready      <= 1'b0;
      e_started    <= 1'b0;
      h_known      <= 1'b0;
      h_zero       <= 1'b0;
      c_next_pos   <= POS_W'(1);
      c_have       <= NBANKS_MAX'(1);
      u_started    <= '0;
      u_ready      <= '0;
      n_count      <= '0;
      square_busy  <= launch_square_now;
      square_count <= APS_W'(launch_square_now);
      dc_active    <= 1'b0;
      dc_pos       <= '0;
      dc_rejected  <= 1'b0;
      g_saturated  <= 1'b0;
    end else begin
      if (c_valid) begin
        c_next_pos <= c_next_pos + POS_W'(1);
        c_have[c_next_pos] <= 1'b1;
      end

      // weights
      if (u_launch) begin
        u_started[u_pos] <= 1'b1;
      end
      if (u_valid) begin
        u_ready[u_out_tag.pos] <= 1'b1;
      end
      if (n_valid) begin
        n_count <= n_count + APS_W'(1);
      end

      // H and its reciprocal
      if (launch_square) begin
        square_busy <= 1'b1;
        square_count <= square_count + APS_W'(1);
      end else if (square_done) begin
        square_busy <= 1'b0;
      end
      if (square_done && mul_out_tag.step.last) begin
        h_known <= 1'b1;
        h_zero  <= div_in_value == '0;
      end
      if (div_own && div_out_tag.op == RECIP_SQUARE) begin
        m_ready <= 1'b1;
      end
      if (cm_done) begin
        cm_ready <= 1'b1;
      end
      if (launch_e) begin
        e_started <= 1'b1;
      end

      // D of every position
      if (launch_dc) begin
        dc_pos    <= dc_pos + POS_W'(1);
        dc_active <= dc_pos != last_pos;
      end
      if (dc_done && !denom_positive) begin
        dc_rejected <= 1'b1;
      end
      if (g_done && (g_high || g_low)) begin
        g_saturated <= 1'b1;
      end
    end
  end

  assign inflight = weight_stage != '0 || u_inflight || n_inflight || n_valid || (|db_inflight)
      || shared_inflight || divider_inflight;

endmodule
