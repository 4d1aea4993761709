// Registers of one column of the MAC array: the chip a, b, the accumulator
// of the mirror terms that the fused pass sends to this column and the row
// sum of this column's row from the tree. The finalize token turns the two
// sums into b. The chip is kept per context and the rest per bank, and each
// stage uses the set of its own token's context or bank.
module dmn_mac_column
  import dmn_pkg::*;
#(
  parameter int unsigned LANE = 0,
  // Shadows the package value on purpose, so that a unit can be built for one context
  // verilator lint_off VARHIDDEN
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  parameter int unsigned BANKS = dmn_pkg::NBANKS,
  // verilator lint_on VARHIDDEN
  localparam int unsigned MIRROR_W = SI_W + 1
) (
  input  logic                                         clk,
  input  logic                                         rst_n,
  input  logic    [   BANKS-1:0][L_W-1:0]              num_rows,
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
  input  logic    [       L_W-1:0]                     a_rows,
  input  logic    [         1:0]                       a_code,
  output b_word_t [   BANKS-1:0]                       col_b,
  output logic    [CONTEXTS-1:0][    1:0]              col_code
);

  localparam int unsigned PARTNER = LANES - 1 - LANE;
  localparam bit LOW_LANE = LANE < HALF;
  localparam int unsigned ACC_W = MIRROR_W + LANE_W;
  localparam int unsigned ROWSUM_W = SI_W + 1 + LANE_W;
  localparam int unsigned B_SHIFT = SI_F - B_F;
  localparam int unsigned FINAL_W = ROWSUM_W + 1 - B_SHIFT;

  function automatic logic of_context(ctx_t token_ctx, int unsigned ctx);
    return (CONTEXTS > 1) ? int'(token_ctx) == ctx : 1'b1;
  endfunction

  function automatic logic of_bank(ap_bank_t token_bank, int unsigned bank);
    return (BANKS > 1) ? int'(token_bank) == bank : 1'b1;
  endfunction

  logic    [CONTEXTS-1:0][1:0]               a_code_q;
  b_word_t [   BANKS-1:0]                    b_q;
  logic    [   BANKS-1:0][1:0][   ACC_W-1:0] acc_q;
  logic    [   BANKS-1:0][1:0][ROWSUM_W-1:0] rowsum_q;

  // Registers of the bank of the accumulator stage and of the row-sum stage.
  // The selects are spelled out, so that no index can run past the banks of
  // a one-bank build.
  //
  // The mirror and row sums are kept per bank, not per context. A context
  // may issue the fused passes of two banks back to back, and the second
  // pass's first token reaches the accumulator stage before the first pass's
  // finalize token reaches the row-sum stage. That first token loads its own
  // bank's accumulator instead of adding, so the other bank's sums stay
  // intact until their finalize.
  logic    [   BANKS-1:0]                    acc_match;
  logic    [   BANKS-1:0]                    sum_match;
  logic    [1:0][   ACC_W-1:0]               acc_held;
  logic    [1:0][   ACC_W-1:0]               final_acc;
  logic    [1:0][ROWSUM_W-1:0]               final_rowsum;
  logic    [       L_W-1:0]                  sum_rows;

  always_comb begin
    acc_held = acc_q[0];
    final_acc = acc_q[0];
    final_rowsum = rowsum_q[0];
    sum_rows = num_rows[0];
    for (int bank = 0; bank < BANKS; bank++) begin
      acc_match[bank] = of_bank(acc_token.ap_bank, bank);
      sum_match[bank] = of_bank(sum_token.ap_bank, bank);
      if (acc_match[bank]) begin
        acc_held = acc_q[bank];
      end
      if (sum_match[bank]) begin
        final_acc = acc_q[bank];
        final_rowsum = rowsum_q[bank];
        sum_rows = num_rows[bank];
      end
    end
  end

  // Mirror accumulator, loaded by the first token of the pass
  logic                        acc_fused;
  logic                        acc_load;
  logic    [1:0][   ACC_W-1:0] acc_next;

  assign acc_fused = acc_token.valid && acc_token.mode == PASS_FUSED;
  assign acc_load  = acc_fused && (acc_token.first || own_mirror_valid || partner_mirror_valid);

  for (genvar part = 0; part < 2; part++) begin : g_acc
    logic [ACC_W-1:0] acc_base;
    logic [ACC_W-1:0] own_term;
    logic [ACC_W-1:0] partner_term;
    logic [ACC_W-1:0] acc_sum;
    logic [ACC_W-1:0] acc_carry;

    assign acc_base = acc_token.first ? '0 : acc_held[part];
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

  // Row sum of this column's row from the tree
  logic rowsum_load;

  if (LOW_LANE) begin : g_rowsum_native
    assign rowsum_load = sum_token.valid && sum_token.mode == PASS_FUSED &&
        sum_token.native_present && sum_token.wordline == WL_W'(LANE);
  end else begin : g_rowsum_reflected
    assign rowsum_load = sum_token.valid && sum_token.mode == PASS_FUSED &&
        sum_token.reflected_present && sum_token.wordline == WL_W'(PARTNER);
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_sums
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_q[bank] <= '0;
        rowsum_q[bank] <= '0;
      end else begin
        if (acc_load && acc_match[bank]) begin
          acc_q[bank] <= acc_next;
        end
        if (rowsum_load && sum_match[bank]) begin
          rowsum_q[bank] <= {ROWSUM_W'(row_sum.im), ROWSUM_W'(row_sum.re)};
        end
      end
    end
  end

  // b = sat(rnd(row sum + mirror sum, 11))
  logic                                     finalize;
  logic signed      [ FINAL_W-1:0]          final_part    [2];
  logic        [1:0]                        final_sat;
  b_word_t                                  b_next;
  logic        [CONTEXTS-1:0]               b_saturated_q;

  assign finalize = sum_token.valid && sum_token.mode == PASS_FINAL && sum_token.first &&
      !sum_token.last && (L_W'(LANE) < sum_rows);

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

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        b_q[bank] <= '0;
      end else if (finalize && sum_match[bank]) begin
        b_q[bank] <= b_next;
      end
    end
  end

  // Saturation of b counts for the finalize token's context
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        b_saturated_q[ctx] <= 1'b0;
        a_code_q[ctx] <= '0;
      end else begin
        b_saturated_q[ctx] <= finalize && of_context(sum_token.ctx, ctx) &&
            (final_sat != 2'b00);
        if (a_load && of_context(a_ctx, ctx) && (L_W'(LANE) < a_rows)) begin
          a_code_q[ctx] <= a_code;
        end
      end
    end
  end

  assign b_saturated = b_saturated_q;
  assign col_b = b_q;
  assign col_code = a_code_q;

endmodule
