// Registers of one column of the MAC array: the chip a, b, the accumulator
// of the mirror terms that the fused pass sends to this column and the row
// sum of this column's row from the tree. The finalize token turns the two
// sums into b. Every register is kept per context, and each stage uses the set
// of its own token's context.
module dmn_mac_column
  import dmn_pkg::*;
#(
  parameter int unsigned LANE = 0,
  // Shadows the package value on purpose, so that a unit can be built for one context
  // verilator lint_off VARHIDDEN
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  // verilator lint_on VARHIDDEN
  localparam int unsigned MIRROR_W = SI_W + 1
) (
  input  logic                                         clk,
  input  logic                                         rst_n,
  input  logic    [CONTEXTS-1:0][L_W-1:0]              num_rows,
  // Tokens carry the fields of every unit, and a column reads a few of them
  // verilator lint_off UNUSEDSIGNAL
  input  token_t                          acc_token,
  input  token_t                          sum_token,
  // verilator lint_on UNUSEDSIGNAL
  // mirror terms from this lane and from its partner
  input  logic    [    1:0][MIRROR_W-1:0] own_mirror,
  input  logic                            own_mirror_valid,
  input  logic    [    1:0][MIRROR_W-1:0] partner_mirror,
  input  logic                            partner_mirror_valid,
  // row sum from the tree
  input  t_word_t                                      row_sum,
  output logic    [CONTEXTS-1:0]                       b_saturated,
  // next user's chip
  input  logic                                         a_load,
  input  ctx_t                                         a_ctx,
  input  logic    [         1:0]                       a_code,
  output b_word_t [CONTEXTS-1:0]                       col_b,
  output logic    [CONTEXTS-1:0][    1:0]              col_code
);

  localparam int unsigned PARTNER = LANES - 1 - LANE;
  localparam bit LOW_LANE = LANE < HALF;
  localparam int unsigned ACC_W = MIRROR_W + LANE_W;
  localparam int unsigned ROWSUM_W = SI_W + 1 + LANE_W;
  localparam int unsigned B_SHIFT = SI_F - B_F;
  localparam int unsigned FINAL_W = ROWSUM_W + 1 - B_SHIFT;

  function automatic int unsigned ctx_index(ctx_t ctx);
    return (CONTEXTS > 1) ? int'(ctx) : 0;
  endfunction

  logic    [CONTEXTS-1:0][1:0]               a_code_q;
  b_word_t [CONTEXTS-1:0]                    b_q;
  logic    [CONTEXTS-1:0][1:0][   ACC_W-1:0] acc_q;
  logic    [CONTEXTS-1:0][1:0][ROWSUM_W-1:0] rowsum_q;

  // Mirror accumulator, loaded by the first token of the pass
  int unsigned                 acc_ctx;
  logic                        acc_fused;
  logic                        acc_load;
  logic    [1:0][   ACC_W-1:0] acc_next;

  assign acc_ctx = ctx_index(acc_token.ctx);
  assign acc_fused = acc_token.valid && acc_token.mode == PASS_FUSED;
  assign acc_load  = acc_fused && (acc_token.first || own_mirror_valid || partner_mirror_valid);

  for (genvar part = 0; part < 2; part++) begin : g_acc
    logic [ACC_W-1:0] acc_base;
    logic [ACC_W-1:0] own_term;
    logic [ACC_W-1:0] partner_term;
    logic [ACC_W-1:0] acc_sum;
    logic [ACC_W-1:0] acc_carry;

    assign acc_base = acc_token.first ? '0 : acc_q[acc_ctx][part];
    assign own_term = own_mirror_valid ? ACC_W'($signed(own_mirror[part])) : '0;
    assign partner_term = partner_mirror_valid ? ACC_W'($signed(partner_mirror[part])) : '0;
    assign acc_sum = acc_base ^ own_term ^ partner_term;
    assign acc_carry = ((acc_base & own_term) | (acc_base & partner_term) |
                        (own_term & partner_term)) << 1;

    dmn_add_select #(
        .WIDTH   (ACC_W),
        .SEGMENTS(3)
    ) u_add (
      .in_a   (acc_sum),
      .in_b   (acc_carry),
      .out_sum(acc_next[part])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (acc_load) begin
      acc_q[acc_ctx] <= acc_next;
    end
  end

  // Row sum of this column's row from the tree
  int unsigned sum_ctx;
  logic        rowsum_load;

  assign sum_ctx = ctx_index(sum_token.ctx);

  if (LOW_LANE) begin : g_rowsum_native
    assign rowsum_load = sum_token.valid && sum_token.mode == PASS_FUSED &&
        sum_token.native_present && sum_token.wordline == WL_W'(LANE);
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rowsum_q <= '0;
      end else if (rowsum_load) begin
        rowsum_q[sum_ctx] <= {ROWSUM_W'(row_sum.im), ROWSUM_W'(row_sum.re)};
      end
    end
  end else begin : g_rowsum_reflected
    assign rowsum_load = sum_token.valid && sum_token.mode == PASS_FUSED &&
        sum_token.reflected_present && sum_token.wordline == WL_W'(PARTNER);
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rowsum_q <= '0;
      end else if (rowsum_load) begin
        rowsum_q[sum_ctx] <= {ROWSUM_W'(row_sum.im), ROWSUM_W'(row_sum.re)};
      end
    end
  end

  // b = sat(rnd(row sum + mirror sum, 11))
  logic                                     finalize;
  logic        [1:0][ROWSUM_W-1:0]          final_rowsum;
  logic        [1:0][   ACC_W-1:0]          final_acc;
  logic signed      [ FINAL_W-1:0]          final_part    [2];
  logic        [1:0]                        final_sat;
  b_word_t                                  b_next;
  logic        [CONTEXTS-1:0]               b_saturated_q;

  assign finalize = sum_token.valid && sum_token.mode == PASS_FINAL && sum_token.first &&
      !sum_token.last && (L_W'(LANE) < num_rows[sum_ctx]);
  assign final_rowsum = rowsum_q[sum_ctx];
  assign final_acc = acc_q[sum_ctx];

  for (genvar part = 0; part < 2; part++) begin : g_final
    logic [ROWSUM_W:0] total_sum;
    logic [ROWSUM_W:0] total_carry;
    logic [ROWSUM_W:0] total;
    logic signed [B_W-1:0] part_value;

    // Row sum, mirror sum and the rounding half in one carry-select sum
    assign total_sum = (ROWSUM_W + 1)'($signed(
        final_rowsum[part]
    )) ^ (ROWSUM_W + 1)'($signed(
        final_acc[part]
    )) ^ (ROWSUM_W + 1)'(2 ** (B_SHIFT - 1));
    assign total_carry = (((ROWSUM_W + 1)'($signed(
        final_rowsum[part]
    )) & (ROWSUM_W + 1)'($signed(
        final_acc[part]
    ))) | ((ROWSUM_W + 1)'($signed(
        final_rowsum[part]
    )) & (ROWSUM_W + 1)'(2 ** (B_SHIFT - 1))) | ((ROWSUM_W + 1)'($signed(
        final_acc[part]
    )) & (ROWSUM_W + 1)'(2 ** (B_SHIFT - 1)))) << 1;

    dmn_add_select #(
        .WIDTH   (ROWSUM_W + 1),
        .SEGMENTS(3)
    ) u_add (
      .in_a   (total_sum),
      .in_b   (total_carry),
      .out_sum(total)
    );

    assign final_part[part] = FINAL_W'($signed(total) >>> B_SHIFT);

    always_comb begin
      final_sat[part] = 1'b1;
      if (final_part[part] > FINAL_W'(2 ** (B_W - 1) - 1)) begin
        part_value = {1'b0, {(B_W - 1) {1'b1}}};
      end else if (final_part[part] < -FINAL_W'(2 ** (B_W - 1))) begin
        part_value = {1'b1, {(B_W - 1) {1'b0}}};
      end else begin
        part_value = B_W'(final_part[part]);
        final_sat[part] = 1'b0;
      end
    end

    if (part == 0) begin : g_re
      assign b_next.re = part_value;
    end else begin : g_im
      assign b_next.im = part_value;
    end
  end

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        b_q[ctx] <= '0;
        b_saturated_q[ctx] <= 1'b0;
        a_code_q[ctx] <= '0;
      end else begin
        b_saturated_q[ctx] <= finalize && sum_ctx == ctx && (final_sat != 2'b00);
        if (finalize && sum_ctx == ctx) begin
          b_q[ctx] <= b_next;
        end
        if (a_load && ctx_index(a_ctx) == ctx && (L_W'(LANE) < num_rows[ctx])) begin
          a_code_q[ctx] <= a_code;
        end
      end
    end
  end

  assign b_saturated = b_saturated_q;
  assign col_b = b_q;
  assign col_code = a_code_q;

endmodule
