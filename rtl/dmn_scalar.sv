// Scalar element of the coordinate update: q, e, the clamp and g.
// Two row multipliers round and accumulate q during the Σ_y pass. Meanwhile a
// shared multiplier and the reciprocal pipeline form c^2, m = recip(c^2) and
// -c·m, so that after q_last only N·m, d·c, recip(1 + d·c) and -d·m remain.
// One update is in flight at a time, and its steps never share a cycle.
module dmn_scalar
  import dmn_pkg::*;
(
  input  logic     clk,
  input  logic     rst_n,
  input  logic     flush,
  input  logic     c_valid,
  input  c_value_t c_value,
  input  gamma_t   gamma_old,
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
  output gamma_t   result_gamma,
  output logic     result_rejected,
  output logic     result_saturated,
  // an update or one of its products in flight, or its result pending
  output logic     inflight
);

  // Row terms rnd(Re(conj(b)·t), 2·B_F − Q_F) and their exact sum
  localparam int unsigned ROW_SHIFT = 2 * B_F - Q_F;
  localparam int unsigned ROW_P_W = B_W + T_W + 1;
  localparam int unsigned ROW_LO_W = ROW_P_W / 2;
  localparam int unsigned ROW_A_SLICE = (B_W + 1) / 2;
  localparam int unsigned ROW_B_SLICE = (T_W + 3) / 4;
  localparam int unsigned TERM_W = ROW_P_W - ROW_SHIFT;
  localparam int unsigned ACC_W = TERM_W + LANE_W;

  // Scale steps of N = q·2^Q_ALIGN − c, D = 2^DENOM_SHIFT + d·c and the
  // rounding shifts n + RECIP_T − E_SHIFT of e and n + RECIP_T − G_SHIFT of g
  localparam int unsigned Q_ALIGN = C_F - Q_F;
  localparam int unsigned DENOM_SHIFT = E_F + C_F;
  localparam int unsigned E_SHIFT = C_F + E_F;
  localparam int unsigned G_SHIFT = C_F + G_F;

  // Reciprocal operands: c^2 and D = 2^DENOM_SHIFT + d·c, both positive
  localparam int unsigned SQUARE_W = 2 * (C_W - 1);
  localparam int unsigned DENOM_W = E_W + C_W - 1;
  localparam int unsigned RECIP_X_W = SQUARE_W > DENOM_W ? SQUARE_W : DENOM_W;
  localparam int unsigned EXP_W = $clog2(RECIP_X_W);

  // Shared multiplier: a is q·2^Q_ALIGN, −c, d or −d, b is c or a mantissa.
  // The widest results are N·m, with |N| < 2^(Q_SCALED_W − 1) + 2^(C_W − 1),
  // and d·c + 2^DENOM_SHIFT.
  localparam int unsigned Q_SCALED_W = Q_W + Q_ALIGN;
  localparam int unsigned MUL_A_MIN = E_W + 1 > C_W ? E_W + 1 : C_W;
  localparam int unsigned MUL_A_W = Q_SCALED_W > MUL_A_MIN ? Q_SCALED_W : MUL_A_MIN;
  localparam int unsigned MUL_B_W = C_W > RECIP_T + 1 ? C_W : RECIP_T + 1;
  localparam int unsigned E_PRODUCT_W = Q_SCALED_W + RECIP_T + 1;
  localparam int unsigned DC_PRODUCT_W = E_W + C_W;
  localparam int unsigned MUL_P_W = E_PRODUCT_W > DC_PRODUCT_W ? E_PRODUCT_W : DC_PRODUCT_W;
  localparam int unsigned MUL_LO_W = MUL_P_W / 2;
  localparam int unsigned MUL_A_SLICE = (MUL_A_W + 2) / 3;
  localparam int unsigned MUL_B_SLICE = (MUL_B_W + 2) / 3;
  localparam int unsigned CM_W = C_W + RECIP_T;
  localparam int unsigned MUL_ADD_W = CM_W > DENOM_SHIFT + 2 ? CM_W : DENOM_SHIFT + 2;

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
    logic present;
  } row_tag_t;

  // Update state
  logic busy;
  logic prep_valid;
  logic c_positive;
  logic q_done;
  logic cm_ready;
  logic e_started;
  logic d_valid;

  c_value_t c_s0;
  gamma_t gamma_old_s0;
  logic signed [C_W-1:0] c_neg_s1;
  e_value_t gamma_neg_s1;
  e_value_t gamma_room_s1;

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
    .in_tag({q_last, q_native_present}),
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

  // q accumulation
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

  // terms of an update arrive at least three cycles after its c_valid
  always_ff @(posedge clk) begin
    if (c_valid) begin
      q_acc <= '0;
    end else if (native_out_valid) begin
      q_acc <= q_acc + native_term + reflected_term;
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

  // Shared multiplier and reciprocal pipeline
  logic mul_in_valid;
  mul_op_e mul_in_op;
  logic signed [MUL_A_W-1:0] mul_in_a[1];
  logic signed [MUL_B_W-1:0] mul_in_b[1];
  logic signed [MUL_ADD_W-1:0] mul_in_addend;
  logic [SHIFT_W-1:0] mul_in_shift;
  logic mul_out_valid;
  logic [$bits(mul_op_e)-1:0] mul_out_tag;
  mul_op_e mul_out_op;
  logic signed [MUL_OUT_W-1:0] mul_out_value;

  logic div_in_valid;
  recip_op_e div_in_op;
  logic [RECIP_X_W-1:0] div_in_value;
  logic div_out_valid;
  logic [$bits(recip_op_e)-1:0] div_out_tag;
  recip_op_e div_out_op;
  logic [RECIP_T-1:0] div_out_mantissa;
  logic [EXP_W-1:0] div_out_exponent;
  logic shared_inflight;
  logic divider_inflight;

  logic launch_square;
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

  logic [RECIP_T-1:0] c_mantissa_s0;
  logic [EXP_W-1:0] c_exponent_s0;
  logic signed [MUL_ADD_W-1:0] neg_cm_s0;
  e_value_t d_s0;
  logic signed [E_W:0] d_neg_s1;
  logic d_zero;

  assign mul_out_op = mul_op_e'(mul_out_tag);
  assign div_out_op = recip_op_e'(div_out_tag);

  always_comb begin
    launch_square = c_valid && c_value > 0;
    launch_cm = busy && div_out_valid && div_out_op == RECIP_SQUARE;
    launch_e = busy && q_done && cm_ready && !e_started;
    launch_dc = busy && d_valid && !d_zero;
    launch_g = busy && div_out_valid && div_out_op == RECIP_DENOM;
  end

  // Operand select; the launches of one update never coincide
  always_comb begin
    mul_in_valid  = 1'b0;
    mul_in_op     = MUL_SQUARE;
    mul_in_a[0]   = MUL_A_W'(c_s0);
    mul_in_b[0]   = MUL_B_W'(c_s0);
    mul_in_addend = '0;
    mul_in_shift  = SHIFT_W'(MUL_PRE);
    if (launch_square) begin
      mul_in_valid = 1'b1;
      mul_in_a[0]  = MUL_A_W'(c_value);
      mul_in_b[0]  = MUL_B_W'(c_value);
    end
    if (launch_cm) begin
      mul_in_valid = 1'b1;
      mul_in_op    = MUL_CM;
      mul_in_a[0]  = MUL_A_W'(c_neg_s1);
      mul_in_b[0]  = MUL_B_W'(div_out_mantissa);
    end
    if (launch_e) begin
      // N·m = q·2^Q_ALIGN·m − c·m, then W = N·m·2^E_PRE >> n
      mul_in_valid  = 1'b1;
      mul_in_op     = MUL_E;
      mul_in_a[0]   = MUL_A_W'(q_value) <<< Q_ALIGN;
      mul_in_b[0]   = MUL_B_W'(c_mantissa_s0);
      mul_in_addend = neg_cm_s0;
      mul_in_shift  = SHIFT_W'(c_exponent_s0) + SHIFT_W'(MUL_PRE - E_PRE);
    end
    if (launch_dc) begin
      mul_in_valid  = 1'b1;
      mul_in_op     = MUL_DC;
      mul_in_a[0]   = MUL_A_W'(d_s0);
      mul_in_addend = MUL_ADD_W'(1) <<< DENOM_SHIFT;
    end
    if (launch_g) begin
      // W = −d·m·2^G_PRE >> n
      mul_in_valid = 1'b1;
      mul_in_op    = MUL_G;
      mul_in_a[0]  = MUL_A_W'(d_neg_s1);
      mul_in_b[0]  = MUL_B_W'(div_out_mantissa);
      mul_in_shift = SHIFT_W'(div_out_exponent) + SHIFT_W'(MUL_PRE - G_PRE);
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
      .TAG_W($bits(mul_op_e))
  ) u_shared_mul (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(mul_in_valid),
    .in_tag(mul_in_op),
    .in_a(mul_in_a),
    .in_b(mul_in_b),
    .in_addend(mul_in_addend),
    .in_shift(mul_in_shift),
    .out_valid(mul_out_valid),
    .out_tag(mul_out_tag),
    .out_value(mul_out_value),
    .inflight(shared_inflight)
  );

  always_comb begin
    square_done = busy && mul_out_valid && mul_out_op == MUL_SQUARE;
    cm_done = busy && mul_out_valid && mul_out_op == MUL_CM;
    e_done = busy && mul_out_valid && mul_out_op == MUL_E;
    dc_done = busy && mul_out_valid && mul_out_op == MUL_DC;
    g_done = busy && mul_out_valid && mul_out_op == MUL_G;
    denom_positive = !mul_out_value[MUL_P_W-1] && mul_out_value[MUL_P_W-1:0] != '0;
    div_in_valid = square_done || (dc_done && denom_positive);
    div_in_op = dc_done ? RECIP_DENOM : RECIP_SQUARE;
    div_in_value = mul_out_value[RECIP_X_W-1:0];
  end

  dmn_divider #(
      .X_W  (RECIP_X_W),
      .TAG_W($bits(recip_op_e))
  ) u_divider (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(div_in_valid),
    .in_tag(div_in_op),
    .in_value(div_in_value),
    .out_valid(div_out_valid),
    .out_tag(div_out_tag),
    .out_mantissa(div_out_mantissa),
    .out_exponent(div_out_exponent),
    .inflight(divider_inflight)
  );

  // recip(c^2) and −c·m are kept for the e multiply
  always_ff @(posedge clk) begin
    if (launch_cm) begin
      c_mantissa_s0 <= div_out_mantissa;
      c_exponent_s0 <= div_out_exponent;
    end
  end

  always_ff @(posedge clk) begin
    if (cm_done) begin
      neg_cm_s0 <= mul_out_value[MUL_ADD_W-1:0];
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

  always_ff @(posedge clk) begin
    if (d_valid) begin
      d_neg_s1 <= -(E_W + 1)'(d_s0);
    end
  end

  // g
  logic signed [G_WIDE-1:0] g_wide;
  logic signed [G_WIDE-1:0] g_value;
  logic g_fits;
  logic g_high;
  logic g_low;
  g_value_t g_next;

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
  logic finish_d_zero;
  logic finish_denom;
  logic finish;

  always_comb begin
    finish_c = busy && q_done && !c_positive;
    finish_d_zero = busy && d_valid && d_zero;
    finish_denom = dc_done && !denom_positive;
    finish = finish_c || finish_d_zero || finish_denom || g_done;
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      result_d <= g_done ? d_s0 : '0;
      result_g <= g_done ? g_next : '0;
      result_gamma <= (finish_c || finish_denom) ? gamma_old_s0 : gamma_new_s0;
      result_rejected <= finish_c || finish_denom;
      result_saturated <= q_saturated || (!finish_c && e_saturated_s0)
          || (g_done && (g_high || g_low));
    end
  end

  // Operands of the update
  always_ff @(posedge clk) begin
    if (c_valid) begin
      c_s0         <= c_value;
      gamma_old_s0 <= gamma_old;
    end
  end

  always_ff @(posedge clk) begin
    if (prep_valid) begin
      c_neg_s1      <= -c_s0;
      gamma_neg_s1  <= -E_W'(gamma_old_s0);
      gamma_room_s1 <= E_W'(GAMMA_MAX) - E_W'(gamma_old_s0);
    end
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      prep_valid   <= 1'b0;
      c_positive   <= 1'b0;
      q_done       <= 1'b0;
      cm_ready     <= 1'b0;
      e_started    <= 1'b0;
      d_valid      <= 1'b0;
      result_valid <= 1'b0;
    end else if (flush) begin
      busy         <= 1'b0;
      prep_valid   <= 1'b0;
      c_positive   <= 1'b0;
      q_done       <= 1'b0;
      cm_ready     <= 1'b0;
      e_started    <= 1'b0;
      d_valid      <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      prep_valid   <= c_valid;
      d_valid      <= e_done;
      result_valid <= finish;
      if (c_valid) begin
        busy       <= 1'b1;
        c_positive <= c_value > 0;
        q_done     <= 1'b0;
        cm_ready   <= 1'b0;
        e_started  <= 1'b0;
      end else begin
        if (finish) begin
          busy <= 1'b0;
        end
        if (native_out_valid && native_out_tag.last) begin
          q_done <= 1'b1;
        end
        if (cm_done) begin
          cm_ready <= 1'b1;
        end
        if (launch_e) begin
          e_started <= 1'b1;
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
          || native_inflight || reflected_inflight || shared_inflight || divider_inflight;
    end
  end

  assign inflight = inflight_q;

endmodule
