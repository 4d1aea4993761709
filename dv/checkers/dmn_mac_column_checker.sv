// Context isolation of the column registers, bound to every dmn_mac_column
module dmn_mac_column_checker
  import dmn_pkg::*;
#(
  parameter int unsigned LANE = 0,
  parameter int unsigned CONTEXTS = 1,
  parameter int unsigned ACC_W = 1,
  parameter int unsigned ROWSUM_W = 1
) (
  input logic                                             clk,
  input logic                                             rst_n,
  input token_t                                           acc_token,
  input token_t                                           sum_token,
  input logic                                             acc_load,
  input logic                                             rowsum_load,
  input logic                                             finalize,
  input logic                                             a_load,
  input ctx_t                                             a_ctx,
  input logic    [CONTEXTS-1:0][1:0]                      a_code_q,
  input b_word_t [CONTEXTS-1:0]                           b_q,
  input logic    [CONTEXTS-1:0][1:0][   ACC_W-1:0]        acc_q,
  input logic    [CONTEXTS-1:0][1:0][ROWSUM_W-1:0]        rowsum_q,
  input logic    [1:0][   ACC_W-1:0]                      acc_held,
  input logic    [1:0][   ACC_W-1:0]                      final_acc,
  input logic    [1:0][ROWSUM_W-1:0]                      final_rowsum
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  function automatic logic of_context(ctx_t token_ctx, int unsigned ctx);
    return (CONTEXTS > 1) ? int'(token_ctx) == ctx : ctx == 0;
  endfunction

  // A register of a context changes only for a token of that context
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    acc_own_context :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        acc_q[ctx]
    ) |-> $past(
        acc_load && of_context(acc_token.ctx, ctx)
    ))
    else begin
      failures++;
      $error("dmn_mac_column_checker: column %0d accumulator of context %0d moved by another",
             LANE, ctx);
    end

    rowsum_own_context :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        rowsum_q[ctx]
    ) |-> $past(
        rowsum_load && of_context(sum_token.ctx, ctx)
    ))
    else begin
      failures++;
      $error("dmn_mac_column_checker: column %0d row sum of context %0d moved by another", LANE,
             ctx);
    end

    b_own_context :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        b_q[ctx]
    ) |-> $past(
        finalize && of_context(sum_token.ctx, ctx)
    ))
    else begin
      failures++;
      $error("dmn_mac_column_checker: column %0d b of context %0d moved by another", LANE, ctx);
    end

    code_own_context :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        a_code_q[ctx]
    ) |-> $past(
        a_load && of_context(a_ctx, ctx)
    ))
    else begin
      failures++;
      $error("dmn_mac_column_checker: column %0d chip of context %0d moved by another", LANE, ctx);
    end
  end

  // The sums a token reads are those of its own context
  function automatic int unsigned ctx_index(ctx_t token_ctx);
    return (CONTEXTS > 1) ? int'(token_ctx) : 0;
  endfunction

  acc_read_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_token.valid |-> acc_held == acc_q[ctx_index(acc_token.ctx)])
  else begin
    failures++;
    $error("dmn_mac_column_checker: column %0d accumulator read for another context", LANE);
  end

  sum_read_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_token.valid |-> final_acc == acc_q[ctx_index(sum_token.ctx)] &&
        final_rowsum == rowsum_q[ctx_index(sum_token.ctx)])
  else begin
    failures++;
    $error("dmn_mac_column_checker: column %0d sums read for another context", LANE);
  end

  // The first fused token of a pass starts the accumulator afresh
  first_token_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
    (acc_token.valid && acc_token.mode == PASS_FUSED && acc_token.first) |-> acc_load)
  else begin
    failures++;
    $error("dmn_mac_column_checker: column %0d first fused token did not load its accumulator",
           LANE);
  end

endmodule
