// Operand isolation of one MAC lane, bound to every dmn_mac_lane
module dmn_mac_lane_checker
  import dmn_pkg::*;
#(
    parameter  int unsigned LANE     = 0,
    parameter  int unsigned BANKS    = 1,
    localparam int unsigned X_W      = (H_W > SY_W) ? H_W : SY_W
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rank1_active,
    input token_t                      op_token,
    input logic        [4:0]           role_op,
    input logic signed [3:0][ X_W-1:0] op_x_q,
    input logic signed [3:0][ B_W-1:0] op_y_q,
    input logic        [1:0][SY_W-1:0] sy_word,
    input token_t                      comb_token,
    input logic                        comb_present,
    input logic        [1:0][SI_W-1:0] si_word,
    input logic                        op_load,
    input logic                        pp_load_q,
    input logic                        save_load_q,
    input logic                        pre_load_q,
    input b_word_t     [   BANKS-1:0]  own_b,
    input b_word_t     [   BANKS-1:0]  partner_b,
    input b_word_t                     op_own_b,
    input b_word_t                     op_partner_b,
    input b_word_t                     comb_own_b
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // The load strobes of the multiplier pipeline follow the operand load
  // stage by stage, also in the first cycle after reset
  load_strobes_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
    {pp_load_q, save_load_q, pre_load_q} == {$past(op_load), $past(pp_load_q), $past(save_load_q)})
  else begin
    failures++;
    $error("dmn_mac_lane_checker: lane %0d multiplier load strobes out of step", LANE);
  end

  // An absent lane, or any lane while no rank-1 term is pending, keeps its
  // multiplier operands
  absent_operands_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (op_token.valid && (!role_op[3] || (op_token.mode == PASS_FUSED && !rank1_active))) |=>
        $stable(
      op_x_q
  ) && $stable(
      op_y_q
  ))
  else begin
    failures++;
    $error("dmn_mac_lane_checker: lane %0d operands moved while isolated", LANE);
  end

  // Stored words of an absent lane do not move either
  absent_sy_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (op_token.valid && op_token.mode == PASS_SY && !role_op[3]) |-> $stable(
      sy_word
  ))
  else begin
    failures++;
    $error("dmn_mac_lane_checker: lane %0d Σ_y word moved while absent", LANE);
  end

  absent_si_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (comb_token.valid && (comb_token.mode == PASS_FUSED || comb_token.mode == PASS_BUILD) &&
     !comb_present) |-> $stable(
      si_word
  ))
  else begin
    failures++;
    $error("dmn_mac_lane_checker: lane %0d Σ⁻¹ word moved while absent", LANE);
  end

  // A scale token brings the accumulator to the operand stage
  absent_accumulator_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (op_token.valid && op_token.mode == PASS_SCALE && !role_op[3]) |-> $stable(
      si_word
  ))
  else begin
    failures++;
    $error("dmn_mac_lane_checker: lane %0d accumulator moved while absent", LANE);
  end

  // b of this column and its partner, read for the token's own bank
  function automatic int unsigned bank_index(ap_bank_t bank);
    return (BANKS > 1) ? int'(bank) : 0;
  endfunction

  operand_b_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_token.valid |-> op_own_b == own_b[bank_index(op_token.ap_bank)] &&
        op_partner_b == partner_b[bank_index(op_token.ap_bank)])
  else begin
    failures++;
    $error("dmn_mac_lane_checker: lane %0d operand stage took b of another bank", LANE);
  end

  combine_b_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_token.valid |-> comb_own_b == own_b[bank_index(comb_token.ap_bank)])
  else begin
    failures++;
    $error("dmn_mac_lane_checker: lane %0d combine stage took b of another bank", LANE);
  end

endmodule
