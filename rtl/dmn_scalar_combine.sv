// Cluster weights of the scalar element. From the ω and β of each cluster
// position we form w1 = ω·β and w2 = rnd(w1·β, 15), and then, each in its own
// pipelined multiplier, u = rnd(w2·c, 30), the weighted numerator sum N and
// the scaled steps dβ = rnd(d·β, 15). Outputs tagged with an older epoch than
// the current update are dropped.
module dmn_scalar_combine
  import dmn_pkg::*;
#(
  parameter  int unsigned N_W   = Q_W + C_F - Q_F + 3,
  localparam int unsigned POS_W = $clog2(NBANKS_MAX)
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 flush,
  input  logic                                 epoch,
  input  logic                                 start,
  input  beta_t             [NBANKS_MAX-1:0]   start_beta,
  input  weight_t           [NBANKS_MAX-1:0]   start_weight,
  output logic                                 weights_valid,
  input  logic                                 u_launch,
  input  logic              [     POS_W-1:0]   u_pos,
  input  c_value_t                             u_c,
  output logic                                 u_valid,
  output logic              [     POS_W-1:0]   u_out_pos,
  output c_value_t                             u_value,
  input  logic                                 n_launch,
  input  logic              [     POS_W-1:0]   n_pos,
  input  q_value_t                             n_q,
  input  c_value_t                             n_c,
  output logic                                 n_valid,
  output logic signed       [       N_W-1:0]   n_sum,
  input  logic                                 db_launch,
  input  e_value_t                             db_d,
  output logic                                 db_valid,
  output e_value_t          [NBANKS_MAX-1:0]   db_value,
  output logic                                 inflight
);

  localparam int unsigned W1_W = BETA_W + WEIGHT_W;
  localparam int unsigned WEIGHT_SHIFT = 30;
  localparam int unsigned Q_ALIGN = C_F - Q_F;
  localparam int unsigned Q_SCALED_W = Q_W + Q_ALIGN;
  localparam int unsigned U_P_W = C_W + W1_W + 1;
  localparam int unsigned N_P_W = Q_SCALED_W + W1_W + 2;
  localparam int unsigned DB_B_W = BETA_W + 1;
  localparam int unsigned DB_P_W = E_W + DB_B_W + 1;

  typedef struct packed {
    logic             epoch;
    logic [POS_W-1:0] pos;
  } tag_t;

  // Weights: w1 one cycle after start, w2 two cycles later
  beta_t   [NBANKS_MAX-1:0] beta_q;
  weight_t [NBANKS_MAX-1:0] weight_q;
  logic    [  W1_W-1:0] w1_q       [NBANKS_MAX];
  logic    [W1_W+BETA_W-1:0] w1_beta_q[NBANKS_MAX];
  logic    [  W1_W-1:0] w2_q       [NBANKS_MAX];
  logic    [       2:0] weight_stage;
  logic                 weights_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_stage <= '0;
    end else if (flush) begin
      weight_stage <= '0;
    end else begin
      weight_stage <= {weight_stage[1:0], start};
    end
  end

  assign weights_valid = weights_valid_q;

  always_ff @(posedge clk) begin
    if (start) begin
      beta_q   <= start_beta;
      weight_q <= start_weight;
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
      weights_valid_q <= 1'b0;
    end else if (flush || start) begin
      weights_valid_q <= 1'b0;
    end else if (weight_stage[2]) begin
      weights_valid_q <= 1'b1;
    end
  end

  // u = rnd(w2·c, 30)
  logic signed [ C_W-1:0] u_a[1];
  logic signed [W1_W-1:0] u_b[1];
  logic u_out_valid;
  tag_t u_out_tag;
  // the low WEIGHT_SHIFT bits only round
  // verilator lint_off UNUSEDSIGNAL
  logic signed [U_P_W-1:0] u_product;
  // verilator lint_on UNUSEDSIGNAL
  logic u_inflight;

  assign u_a[0] = u_c;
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
      .TAG_W($bits(tag_t))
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

  assign u_valid   = u_out_valid && u_out_tag.epoch == epoch;
  assign u_out_pos = u_out_tag.pos;
  assign u_value   = u_product[WEIGHT_SHIFT+:C_W];

  // N term rnd(w1·q·2^Q_ALIGN − w1·c, 30), added to the sum a cycle later
  logic signed [Q_SCALED_W-1:0] n_a[2];
  logic signed [W1_W-1:0] n_b[2];
  logic n_out_valid;
  tag_t n_out_tag;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [N_P_W-1:0] n_product;
  tag_t unused_n_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic n_inflight;

  assign n_a[0] = Q_SCALED_W'(n_q) <<< Q_ALIGN;
  assign n_a[1] = Q_SCALED_W'(n_c);
  assign n_b[0] = $signed(w1_q[n_pos]);
  assign n_b[1] = -$signed(w1_q[n_pos]);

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
      .TAG_W($bits(tag_t))
  ) u_n_mul (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(n_launch),
    .in_tag({epoch, n_pos}),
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
  logic [NBANKS_MAX-1:0] db_out_valid;
  logic [NBANKS_MAX-1:0] db_out_epoch;
  logic [NBANKS_MAX-1:0] db_inflight;

  for (genvar pos = 0; pos < NBANKS_MAX; pos++) begin : g_db
    logic signed [E_W-1:0] db_a[1];
    logic signed [DB_B_W-1:0] db_b[1];
    // verilator lint_off UNUSEDSIGNAL
    logic signed [DB_P_W-1:0] db_product;
    // verilator lint_on UNUSEDSIGNAL

    assign db_a[0] = db_d;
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

  assign inflight = weight_stage != '0 || u_inflight || n_inflight || n_valid || (|db_inflight);

endmodule
