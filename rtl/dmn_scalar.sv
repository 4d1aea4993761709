// Scalar element of the coordinate update: q, e, the clamp and d, with the
// cluster combining (N, H, 1/H, dβ, D and g) in dmn_scalar_combine. Each c
// is followed by its Σ_y pass, whose row terms two multipliers round and
// accumulate into q. H and recip(H) form while the passes run, so that after
// the last q only N·m, the clamp and the g of every position remain. With
// one position of weight and β one, the weighting steps are skipped and the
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

  localparam int unsigned E_WIDE = E_W + 2;

  localparam logic [GAMMA_W-1:0] GAMMA_MAX = '1;
  localparam logic signed [Q_W-1:0] Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam logic signed [Q_W-1:0] Q_MIN = {1'b1, {(Q_W - 1) {1'b0}}};
  localparam logic signed [E_W-1:0] E_MAX = {1'b0, {(E_W - 1) {1'b1}}};
  localparam logic signed [E_W-1:0] E_MIN = {1'b1, {(E_W - 1) {1'b0}}};

  typedef struct packed {
    logic last;
    logic first;
    logic present;
  } row_tag_t;

  // Update state
  logic busy;
  logic epoch;
  logic prep_valid;
  logic c_positive;
  logic q_done;
  logic d_valid;
  logic h_known;
  logic h_zero;

  logic start;
  logic [APS_W-1:0] count_q;
  logic [POS_W-1:0] last_pos;
  gamma_t gamma_old_s0;
  e_value_t gamma_neg_s1;
  e_value_t gamma_room_s1;

  assign start = c_valid && c_first;
  assign last_pos = POS_W'(count_q - APS_W'(1));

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

  // Cluster combining and e
  logic e_valid;
  logic signed [E_WIDE-1:0] e_wide;
  logic e_fits;
  logic e_negative;
  e_value_t d_s0;
  logic denom_reject;
  logic g_last;
  g_value_t [NBANKS_MAX-1:0] g_all;
  logic g_saturated_any;
  // the launches are read by the checker
  // verilator lint_off UNUSEDSIGNAL
  logic launch_square;
  logic launch_cm;
  logic launch_e;
  logic launch_dc;
  logic launch_g;
  // verilator lint_on UNUSEDSIGNAL
  logic combine_inflight;

  dmn_scalar_combine u_combine (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .busy(busy),
    .epoch(epoch),
    .count(count_q),
    .c_positive(c_positive),
    .c_valid(c_valid),
    .c_first(c_first),
    .c_value(c_value),
    .cluster_count(cluster_count),
    .cluster_beta(cluster_beta),
    .cluster_weight(cluster_weight),
    .q_final(q_final),
    .final_pos(final_pos),
    .q_value(q_value),
    .q_done(q_done),
    .h_known(h_known),
    .h_zero(h_zero),
    .e_valid(e_valid),
    .e_wide(e_wide),
    .e_fits(e_fits),
    .e_negative(e_negative),
    .d_valid(d_valid),
    .d(d_s0),
    .denom_reject(denom_reject),
    .g_last(g_last),
    .g_all(g_all),
    .g_saturated_any(g_saturated_any),
    .launch_square(launch_square),
    .launch_cm(launch_cm),
    .launch_e(launch_e),
    .launch_dc(launch_dc),
    .launch_g(launch_g),
    .inflight(combine_inflight)
  );

  // e, the clamp and d
  logic signed [E_WIDE-1:0] e_value;
  logic e_high;
  logic e_low;
  logic signed [E_WIDE:0] f_value;
  e_value_t d_next;
  gamma_t gamma_next;
  logic clip_next;
  gamma_t gamma_new_s0;
  logic e_saturated_s0;

  always_comb begin
    e_value = E_WIDE'(((E_WIDE + 1)'(e_wide) + (E_WIDE + 1)'(1)) >>> 1);
    e_high = e_fits ? e_value > E_WIDE'(E_MAX) : !e_negative;
    e_low = e_fits ? e_value < E_WIDE'(E_MIN) : e_negative;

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
    if (e_valid) begin
      d_s0           <= d_next;
      gamma_new_s0   <= gamma_next;
      e_saturated_s0 <= e_high || e_low || clip_next;
    end
  end

  // Finish
  logic d_zero;
  logic finish_c;
  logic finish_h;
  logic finish_d_zero;
  logic finish_keep;
  logic finish;

  assign d_zero = d_s0 == '0;

  always_comb begin
    finish_c = busy && q_done && !c_positive;
    finish_h = busy && q_done && c_positive && h_known && h_zero;
    finish_d_zero = busy && d_valid && d_zero;
    finish_keep = finish_c || finish_h || denom_reject;
    finish = finish_keep || finish_d_zero || g_last;
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      result_d <= g_last ? d_s0 : '0;
      result_g_all <= g_last ? g_all : '0;
      result_gamma <= finish_keep ? gamma_old_s0 : gamma_new_s0;
      result_rejected <= finish_keep;
      result_saturated <= q_sat_earlier || q_saturated
          || (!finish_c && !finish_h && e_saturated_s0)
          || (g_last && g_saturated_any);
    end
  end

  assign result_g = result_g_all[0];

  // Operands of the update
  always_ff @(posedge clk) begin
    if (start) begin
      gamma_old_s0 <= gamma_old;
      count_q      <= cluster_count;
    end
    if (prep_valid) begin
      gamma_neg_s1  <= -E_W'(gamma_old_s0);
      gamma_room_s1 <= E_W'(GAMMA_MAX) - E_W'(gamma_old_s0);
    end
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy          <= 1'b0;
      epoch         <= 1'b0;
      prep_valid    <= 1'b0;
      c_positive    <= 1'b0;
      q_done        <= 1'b0;
      d_valid       <= 1'b0;
      result_valid  <= 1'b0;
      q_fresh       <= 1'b0;
      q_final       <= 1'b0;
      final_pos     <= '0;
      y_pos         <= '0;
      q_sat_earlier <= 1'b0;
    end else if (flush) begin
      busy         <= 1'b0;
      prep_valid   <= 1'b0;
      c_positive   <= 1'b0;
      q_done       <= 1'b0;
      d_valid      <= 1'b0;
      result_valid <= 1'b0;
      q_fresh      <= 1'b0;
      q_final      <= 1'b0;
    end else begin
      prep_valid   <= c_valid;
      d_valid      <= e_valid;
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
        y_pos         <= '0;
        q_sat_earlier <= 1'b0;
      end else begin
        if (finish) begin
          busy <= 1'b0;
        end
        if (c_valid) begin
          c_positive <= c_positive && c_value > 0;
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
          || native_inflight || reflected_inflight || combine_inflight;
    end
  end

  assign inflight = inflight_q;

endmodule
