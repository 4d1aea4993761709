// Scalar element of the coordinate update: q, e, the clamp and g, combined
// over the access points of the user's cluster. Each c is followed by its Σ_y
// pass, whose row terms two multipliers round and accumulate into q. A shared
// multiplier and the reciprocal pipeline sum H = Σ u·c and form recip(H)
// while the passes run, so that after the last q only N·m, the clamp, the
// per-position D = 1 + dβ·c, their reciprocals and g remain. With one
// position of weight and β one, the weighting steps are skipped and the
// schedule is that of a single access point.
module dmn_scalar
  import dmn_pkg::*;
(
  input  logic     clk,
  input  logic     rst_n,
  input  logic     flush,
  input  logic     c_valid,
  input  logic     c_first = 1'b1,
  input  c_value_t c_value,
  input  gamma_t   gamma_old,
  input  logic     [APS_W-1:0] cluster_count = APS_W'(1),
  input  beta_t    [NBANKS_MAX-1:0] cluster_beta = {NBANKS_MAX{BETA_ONE}},
  input  weight_t  [NBANKS_MAX-1:0] cluster_weight = {NBANKS_MAX{WEIGHT_ONE}},
  input  logic     q_valid,
  input  logic     q_last,
  input  logic     q_native_present,
  input  b_word_t  q_b_native,
  input  t_word_t  q_t_native,
  input  logic     q_reflected_present,
  input  b_word_t  q_b_reflected,
  input  t_word_t  q_t_reflected,
  output logic     result_valid,
  output e_value_t result_d,
  output g_value_t result_g,
  output g_value_t [NBANKS_MAX-1:0] result_g_all,
  output gamma_t   result_gamma,
  output logic     result_rejected,
  output logic     result_saturated,
  // an update or one of its products in flight, or its result pending
  output logic     inflight
);

  localparam int unsigned POS_W = $clog2(NBANKS_MAX);

  // Row terms rnd(Re(conj(b)·t), 2·B_F − Q_F) and their exact sum
  localparam int unsigned ROW_SHIFT = 2 * B_F - Q_F;
  localparam int unsigned ROW_P_W = B_W + T_W + 1;
  localparam int unsigned ROW_LO_W = ROW_P_W / 2;
  localparam int unsigned ROW_A_SLICE = (B_W + 1) / 2;
  localparam int unsigned ROW_B_SLICE = (T_W + 3) / 4;
  localparam int unsigned TERM_W = ROW_P_W - ROW_SHIFT;
  localparam int unsigned ACC_W = TERM_W + LANE_W;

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
  localparam int unsigned E_WIDE = E_W + 2;
  localparam int unsigned G_WIDE = G_W + 2;

  localparam logic [GAMMA_W-1:0] GAMMA_MAX = '1;
  localparam logic signed [Q_W-1:0] Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam logic signed [Q_W-1:0] Q_MIN = {1'b1, {(Q_W - 1) {1'b0}}};
  localparam logic signed [E_W-1:0] E_MAX = {1'b0, {(E_W - 1) {1'b1}}};
  localparam logic signed [E_W-1:0] E_MIN = {1'b1, {(E_W - 1) {1'b0}}};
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

  typedef struct packed {
    logic last;
    logic first;
    logic present;
  } row_tag_t;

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

  // Update state
  logic busy;
  logic epoch;
  logic prep_valid;
  logic c_positive;
  logic q_done;
  logic cm_ready;
  logic m_ready;
  logic e_started;
  logic d_valid;
  logic h_known;
  logic h_zero;

  logic start;
  logic [POS_W-1:0] c_pos;
  logic c_is_last;
  logic c_unit;

  logic [APS_W-1:0] count_q;
  logic [POS_W-1:0] last_pos;
  logic [NBANKS_MAX-1:0] unit_q;
  logic beta_unit_q;
  logic fast_last;
  logic [POS_W-1:0] c_next_pos;
  logic [NBANKS_MAX-1:0] c_have;
  c_value_t c_store[NBANKS_MAX];
  gamma_t gamma_old_s0;
  e_value_t gamma_neg_s1;
  e_value_t gamma_room_s1;

  assign start = c_valid && c_first;
  assign c_pos = c_first ? '0 : c_next_pos;
  assign c_is_last = c_first ? cluster_count == APS_W'(1) : c_next_pos == last_pos;
  assign c_unit = c_first ? cluster_weight[0] == WEIGHT_ONE && cluster_beta[0] == BETA_ONE
                          : unit_q[c_next_pos];
  assign last_pos = POS_W'(count_q - APS_W'(1));
  assign fast_last = unit_q[last_pos];

  // Row multipliers
  logic native_inflight;
  logic reflected_inflight;
  logic signed [B_W-1:0] native_a[2];
  logic signed [T_W-1:0] native_b[2];
  logic signed [B_W-1:0] reflected_a[2];
  logic signed [T_W-1:0] reflected_b[2];
  logic native_out_valid;
  logic reflected_out_valid;
  row_tag_t native_out_tag;
  logic reflected_out_present;
  logic q_fresh;
  // the low ROW_SHIFT bits only round
  // verilator lint_off UNUSEDSIGNAL
  logic signed [ROW_P_W-1:0] native_product;
  logic signed [ROW_P_W-1:0] reflected_product;
  // verilator lint_on UNUSEDSIGNAL

  assign native_a    = '{q_b_native.re, q_b_native.im};
  assign native_b    = '{q_t_native.re, q_t_native.im};
  assign reflected_a = '{q_b_reflected.re, q_b_reflected.im};
  assign reflected_b = '{q_t_reflected.re, q_t_reflected.im};

  dmn_multiplier #(
      .NUM_PRODUCTS(2),
      .A_W(B_W),
      .B_W(T_W),
      .A_SLICE(ROW_A_SLICE),
      .B_SLICE(ROW_B_SLICE),
      .ADD_W(ROW_SHIFT + 1),
      .P_W(ROW_P_W),
      .LO_W(ROW_LO_W),
      .PRE_SHIFT(0),
      .SHIFT_W(1),
      .TAG_W($bits(row_tag_t))
  ) u_native_mul (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(q_valid),
    .in_tag({q_last, q_fresh, q_native_present}),
    .in_a(native_a),
    .in_b(native_b),
    .in_addend((ROW_SHIFT + 1)'(1) <<< (ROW_SHIFT - 1)),
    .in_shift(1'b0),
    .out_valid(native_out_valid),
    .out_tag(native_out_tag),
    .out_value(native_product),
    .inflight(native_inflight)
  );

  dmn_multiplier #(
      .NUM_PRODUCTS(2),
      .A_W(B_W),
      .B_W(T_W),
      .A_SLICE(ROW_A_SLICE),
      .B_SLICE(ROW_B_SLICE),
      .ADD_W(ROW_SHIFT + 1),
      .P_W(ROW_P_W),
      .LO_W(ROW_LO_W),
      .PRE_SHIFT(0),
      .SHIFT_W(1),
      .TAG_W(1)
  ) u_reflected_mul (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(q_valid),
    .in_tag(q_reflected_present),
    .in_a(reflected_a),
    .in_b(reflected_b),
    .in_addend((ROW_SHIFT + 1)'(1) <<< (ROW_SHIFT - 1)),
    .in_shift(1'b0),
    .out_valid(reflected_out_valid),
    .out_tag(reflected_out_present),
    .out_value(reflected_product),
    .inflight(reflected_inflight)
  );

  // q accumulation, restarted by the first term of each pass
  logic signed [ACC_W-1:0] q_acc;
  logic signed [ACC_W-1:0] native_term;
  logic signed [ACC_W-1:0] reflected_term;

  always_comb begin
    native_term    = '0;
    reflected_term = '0;
    if (native_out_tag.present) begin
      native_term = ACC_W'($signed(native_product[ROW_P_W-1:ROW_SHIFT]));
    end
    if (reflected_out_valid && reflected_out_present) begin
      reflected_term = ACC_W'($signed(reflected_product[ROW_P_W-1:ROW_SHIFT]));
    end
  end

  always_ff @(posedge clk) begin
    if (native_out_valid) begin
      q_acc <= (native_out_tag.first ? '0 : q_acc) + native_term + reflected_term;
    end
  end

  // q saturation
  logic q_high;
  logic q_low;
  logic q_saturated;
  q_value_t q_value;

  always_comb begin
    q_high = q_acc > ACC_W'(Q_MAX);
    q_low = q_acc < ACC_W'(Q_MIN);
    q_saturated = q_high || q_low;
    if (q_high) begin
      q_value = Q_MAX;
    end else if (q_low) begin
      q_value = Q_MIN;
    end else begin
      q_value = q_acc[Q_W-1:0];
    end
  end

  // Pass ends: q of position final_pos is in q_acc while q_final is high
  logic q_final;
  logic [POS_W-1:0] final_pos;
  logic [POS_W-1:0] y_pos;
  logic q_sat_earlier;

  // Cluster weights, u, the N sum and dβ
  logic weights_valid;
  logic u_launch;
  logic [POS_W-1:0] u_pos;
  logic u_valid;
  logic [POS_W-1:0] u_out_pos;
  c_value_t u_value;
  logic [NBANKS_MAX-1:0] u_started;
  logic [NBANKS_MAX-1:0] u_ready;
  c_value_t u_store[NBANKS_MAX];
  logic n_launch;
  logic n_valid;
  logic signed [N_W-1:0] n_sum;
  logic [APS_W-1:0] n_count;
  logic n_ready;
  logic n_last;
  logic db_launch;
  logic db_valid;
  e_value_t [NBANKS_MAX-1:0] db_value;
  logic combine_inflight;
  e_value_t d_s0;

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

  assign n_launch = busy && q_final && c_positive && !(final_pos == last_pos && fast_last);
  assign n_ready = n_count == (fast_last ? APS_W'(last_pos) : count_q);
  assign n_last = n_valid && n_count + APS_W'(1) == count_q;

  dmn_scalar_combine #(
      .N_W(N_W)
  ) u_combine (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .epoch(epoch),
    .start(start),
    .start_beta(cluster_beta),
    .start_weight(cluster_weight),
    .weights_valid(weights_valid),
    .u_launch(u_launch),
    .u_pos(u_pos),
    .u_c(c_store[u_pos]),
    .u_valid(u_valid),
    .u_out_pos(u_out_pos),
    .u_value(u_value),
    .n_launch(n_launch),
    .n_pos(final_pos),
    .n_q(q_value),
    .n_c(c_store[final_pos]),
    .n_valid(n_valid),
    .n_sum(n_sum),
    .db_launch(db_launch),
    .db_d(d_s0),
    .db_valid(db_valid),
    .db_value(db_value),
    .inflight(combine_inflight)
  );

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
  logic launch_square;
  logic launch_square_now;
  logic launch_cm;
  logic launch_e;
  logic launch_dc;
  logic launch_g;
  logic square_done;
  logic cm_done;
  logic e_done;
  logic dc_done;
  logic g_done;
  logic denom_positive;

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

  logic [RECIP_T-1:0] c_mantissa_s0;
  logic [EXP_W-1:0] c_exponent_s0;
  logic signed [MUL_ADD_W-1:0] neg_cm_s0;
  logic signed [N_W-1:0] cm_a_s0;
  e_value_t [NBANKS_MAX-1:0] db_s0;
  logic signed [E_W:0] d_neg_s1;
  logic signed [E_W:0] db_neg_s1[NBANKS_MAX];
  logic d_zero;

  assign mul_out_tag = mul_tag_t'(mul_out_bits);
  assign div_out_tag = div_tag_t'(div_out_bits);
  // An update rejected at its last D may leave reciprocals of earlier
  // positions in the divider. They carry the old epoch and are dropped.
  assign mul_own = busy && mul_out_valid && mul_out_tag.step.epoch == epoch;
  assign div_own = busy && div_out_valid && div_out_tag.step.epoch == epoch;

  // The square of the first position goes in with its c when it may; any
  // other waits until the previous one has been added into h_sum
  always_comb begin
    square_pos = POS_W'(square_count);
    square_ready = busy && !square_busy && !c_valid && square_count < count_q && c_have[square_pos]
        && c_store[square_pos] > 0 && (unit_q[square_pos] || u_ready[square_pos]);
    square_a = unit_q[square_pos] ? MUL_A_W'(c_store[square_pos])
                                  : MUL_A_W'(u_store[square_pos]);
    launch_square_now = c_valid && c_value > 0 && c_unit && (c_first || (!square_busy
        && square_pos == c_next_pos));
    launch_square = launch_square_now || square_ready;
    launch_cm = div_own && div_out_tag.op == RECIP_SQUARE && fast_last;
    launch_e = busy && !e_started && c_positive && (fast_last ? q_done && cm_ready
                                                              : (n_ready || n_last) && m_ready);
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
        mul_in_a[0] = MUL_A_W'(d_s0);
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
  end

  // H of the earlier positions
  always_ff @(posedge clk) begin
    if (start) begin
      h_sum <= '0;
    end else if (square_done && !mul_out_tag.step.last) begin
      h_sum <= mul_out_value[H_TOTAL_W-1:0];
    end
  end

  // e, the clamp and d
  logic signed [E_WIDE-1:0] e_wide;
  logic signed [E_WIDE-1:0] e_value;
  logic e_fits;
  logic e_high;
  logic e_low;
  logic signed [E_WIDE:0] f_value;
  e_value_t d_next;
  gamma_t gamma_next;
  logic clip_next;
  gamma_t gamma_new_s0;
  logic e_saturated_s0;

  always_comb begin
    e_wide = mul_out_value[E_WIDE-1:0];
    e_fits = mul_out_value[MUL_OUT_W-1:E_WIDE-1] == '0 || mul_out_value[MUL_OUT_W-1:E_WIDE-1] == '1;
    e_value = E_WIDE'(((E_WIDE + 1)'(e_wide) + (E_WIDE + 1)'(1)) >>> 1);
    e_high = e_fits ? e_value > E_WIDE'(E_MAX) : !mul_out_value[MUL_OUT_W-1];
    e_low = e_fits ? e_value < E_WIDE'(E_MIN) : mul_out_value[MUL_OUT_W-1];

    // f = γ̂_old + e, formed from W directly
    f_value = (E_WIDE + 1)'(((E_WIDE + 2)'($signed({2'b00, gamma_old_s0, 1'b0})) +
                             (E_WIDE + 2)'(e_wide) + (E_WIDE + 2)'(1)) >>> 1);

    clip_next = 1'b0;
    if (e_high) begin
      d_next     = gamma_room_s1;
      gamma_next = GAMMA_MAX;
      clip_next  = 1'b1;
    end else if (e_low || f_value < 0) begin
      d_next     = gamma_neg_s1;
      gamma_next = '0;
    end else if (f_value > $signed((E_WIDE + 1)'(GAMMA_MAX))) begin
      d_next     = gamma_room_s1;
      gamma_next = GAMMA_MAX;
      clip_next  = 1'b1;
    end else begin
      d_next     = e_value[E_W-1:0];
      gamma_next = f_value[GAMMA_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (e_done) begin
      d_s0           <= d_next;
      gamma_new_s0   <= gamma_next;
      e_saturated_s0 <= e_high || e_low || clip_next;
    end
  end

  assign d_zero = d_s0 == '0;

  // dβ of every position, and their negatives for g
  always_ff @(posedge clk) begin
    if (d_valid) begin
      d_neg_s1 <= -(E_W + 1)'(d_s0);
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

  // Finish
  logic finish_c;
  logic finish_h;
  logic finish_d_zero;
  logic finish_denom;
  logic finish_g;
  logic finish_keep;
  logic finish;

  always_comb begin
    finish_c = busy && q_done && !c_positive;
    finish_h = busy && q_done && c_positive && h_known && h_zero;
    finish_d_zero = busy && d_valid && d_zero;
    finish_denom = dc_done && mul_out_tag.step.last && (dc_rejected || !denom_positive);
    finish_g = g_done && mul_out_tag.step.last;
    finish_keep = finish_c || finish_h || finish_denom;
    finish = finish_keep || finish_d_zero || finish_g;
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      result_d <= finish_g ? d_s0 : '0;
      for (int pos = 0; pos < NBANKS_MAX; pos++) begin
        if (!finish_g) begin
          result_g_all[pos] <= '0;
        end else if (POS_W'(pos) == mul_out_tag.step.pos) begin
          result_g_all[pos] <= g_next;
        end else begin
          result_g_all[pos] <= g_store[pos];
        end
      end
      result_gamma <= finish_keep ? gamma_old_s0 : gamma_new_s0;
      result_rejected <= finish_keep;
      result_saturated <= q_sat_earlier || q_saturated
          || (!finish_c && !finish_h && e_saturated_s0)
          || (finish_g && (g_saturated || g_high || g_low));
    end
  end

  assign result_g = result_g_all[0];

  // Operands of the update
  always_ff @(posedge clk) begin
    if (start) begin
      gamma_old_s0 <= gamma_old;
      count_q      <= cluster_count;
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
      if (APS_W'(pos) < count_q && !beta_one_q[pos]) begin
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

  always_ff @(posedge clk) begin
    if (prep_valid) begin
      gamma_neg_s1  <= -E_W'(gamma_old_s0);
      gamma_room_s1 <= E_W'(GAMMA_MAX) - E_W'(gamma_old_s0);
    end
    cm_a_s0 <= n_sum - N_W'(c_store[last_pos]);
    if (u_valid) begin
      u_store[u_out_pos] <= u_value;
    end
    if (g_done) begin
      g_store[mul_out_tag.step.pos] <= g_next;
    end
    if (start) begin
      for (int pos = 0; pos < NBANKS_MAX; pos++) begin
        g_store[pos] <= '0;
      end
    end
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      epoch        <= 1'b0;
      prep_valid   <= 1'b0;
      c_positive   <= 1'b0;
      q_done       <= 1'b0;
      cm_ready     <= 1'b0;
      m_ready      <= 1'b0;
      e_started    <= 1'b0;
      d_valid      <= 1'b0;
      h_known      <= 1'b0;
      h_zero       <= 1'b0;
      result_valid <= 1'b0;
      c_next_pos   <= '0;
      c_have       <= '0;
      q_fresh      <= 1'b0;
      q_final      <= 1'b0;
      final_pos    <= '0;
      y_pos        <= '0;
      q_sat_earlier <= 1'b0;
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
      busy         <= 1'b0;
      prep_valid   <= 1'b0;
      c_positive   <= 1'b0;
      q_done       <= 1'b0;
      cm_ready     <= 1'b0;
      m_ready      <= 1'b0;
      e_started    <= 1'b0;
      d_valid      <= 1'b0;
      h_known      <= 1'b0;
      h_zero       <= 1'b0;
      result_valid <= 1'b0;
      c_have       <= '0;
      q_fresh      <= 1'b0;
      q_final      <= 1'b0;
      u_started    <= '0;
      u_ready      <= '0;
      square_busy  <= 1'b0;
      dc_active    <= 1'b0;
    end else begin
      prep_valid   <= c_valid;
      d_valid      <= e_done;
      result_valid <= finish;
      q_final      <= native_out_valid && native_out_tag.last;
      if (c_valid) begin
        q_fresh <= 1'b1;
      end else if (q_valid) begin
        q_fresh <= 1'b0;
      end
      if (start) begin
        busy          <= 1'b1;
        epoch         <= !epoch;
        c_positive    <= c_value > 0;
        q_done        <= 1'b0;
        cm_ready      <= 1'b0;
        m_ready       <= 1'b0;
        e_started     <= 1'b0;
        h_known       <= 1'b0;
        h_zero        <= 1'b0;
        c_next_pos    <= POS_W'(1);
        c_have        <= NBANKS_MAX'(1);
        y_pos         <= '0;
        q_sat_earlier <= 1'b0;
        u_started     <= '0;
        u_ready       <= '0;
        n_count       <= '0;
        square_busy   <= launch_square_now;
        square_count  <= APS_W'(launch_square_now);
        dc_active     <= 1'b0;
        dc_pos        <= '0;
        dc_rejected   <= 1'b0;
        g_saturated   <= 1'b0;
      end else begin
        if (finish) begin
          busy <= 1'b0;
        end
        if (c_valid) begin
          c_positive <= c_positive && c_value > 0;
          c_next_pos <= c_next_pos + POS_W'(1);
          c_have[c_next_pos] <= 1'b1;
        end

        // passes
        if (native_out_valid && native_out_tag.last) begin
          final_pos <= y_pos;
          y_pos <= y_pos + POS_W'(1);
          if (y_pos == last_pos) begin
            q_done <= 1'b1;
          end
        end
        if (q_final) begin
          q_sat_earlier <= q_sat_earlier || q_saturated;
        end

        // weights
        if (u_launch) begin
          u_started[u_pos] <= 1'b1;
        end
        if (u_valid) begin
          u_ready[u_out_pos] <= 1'b1;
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
  end

  // Occupancy for the clock gate, from every valid flag above and the
  // inputs that set them
  logic inflight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= c_valid || q_valid || busy || prep_valid || d_valid || result_valid
          || native_inflight || reflected_inflight || shared_inflight || divider_inflight
          || combine_inflight;
    end
  end

  assign inflight = inflight_q;

endmodule
