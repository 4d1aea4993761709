// Bank and context isolation of the column registers, bound to every dmn_mac_column
module dmn_mac_column_checker
  import dmn_pkg::*;
#(
  parameter int unsigned LANE = 0,
  parameter int unsigned CONTEXTS = 1,
  parameter int unsigned BANKS = 1,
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
  input b_word_t [   BANKS-1:0]                           b_q,
  input logic    [   BANKS-1:0][1:0][   ACC_W-1:0]        acc_q,
  input logic    [   BANKS-1:0][1:0][ROWSUM_W-1:0]        rowsum_q,
  input logic    [1:0][   ACC_W-1:0]                      acc_held,
  input logic    [1:0][   ACC_W-1:0]                      final_acc,
  input logic    [1:0][ROWSUM_W-1:0]                      final_rowsum
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  function automatic logic of_context(ctx_t token_ctx, int unsigned ctx);
    return (CONTEXTS > 1) ? int'(token_ctx) == ctx : ctx == 0;
  endfunction

  function automatic logic of_bank(ap_bank_t token_bank, int unsigned bank);
    return (BANKS > 1) ? int'(token_bank) == bank : bank == 0;
  endfunction

  // A register of a bank changes only for a token of that bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    acc_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        acc_q[bank]
    ) |-> $past(
        acc_load && of_bank(acc_token.ap_bank, bank)
    ))
    else begin
      failures++;
      $error("dmn_mac_column_checker: column %0d accumulator of bank %0d moved by another",
             LANE, bank);
    end

    rowsum_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        rowsum_q[bank]
    ) |-> $past(
        rowsum_load && of_bank(sum_token.ap_bank, bank)
    ))
    else begin
      failures++;
      $error("dmn_mac_column_checker: column %0d row sum of bank %0d moved by another", LANE,
             bank);
    end

    b_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        b_q[bank]
    ) |-> $past(
        finalize && of_bank(sum_token.ap_bank, bank)
    ))
    else begin
      failures++;
      $error("dmn_mac_column_checker: column %0d b of bank %0d moved by another", LANE, bank);
    end
  end

  // A chip changes only for a load of its own context
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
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

  // The sums a token reads are those of its own bank
  function automatic int unsigned bank_index(ap_bank_t token_bank);
    return (BANKS > 1) ? int'(token_bank) : 0;
  endfunction

  acc_read_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_token.valid |-> acc_held == acc_q[bank_index(acc_token.ap_bank)])
  else begin
    failures++;
    $error("dmn_mac_column_checker: column %0d accumulator read for another bank", LANE);
  end

  sum_read_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_token.valid |-> final_acc == acc_q[bank_index(sum_token.ap_bank)] &&
        final_rowsum == rowsum_q[bank_index(sum_token.ap_bank)])
  else begin
    failures++;
    $error("dmn_mac_column_checker: column %0d sums read for another bank", LANE);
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
