// Protocol and result invariants of dmn_scalar, bound into every instance
module dmn_scalar_checker
  import dmn_pkg::*;
#(
    parameter int unsigned LATENCY_MAX = 34,
    parameter int unsigned PASS_MIN = 20,
    parameter int unsigned CLUSTER_EXTRA = 7
) (
    input logic     clk,
    input logic     rst_n,
    input logic     flush,
    input logic     c_valid,
    input logic     c_first,
    input logic     [APS_W-1:0] cluster_count,
    input beta_t    [NBANKS_MAX-1:0] cluster_beta,
    input weight_t  [NBANKS_MAX-1:0] cluster_weight,
    input gamma_t   gamma_old,
    input logic     q_valid,
    input logic     q_last,
    input logic     result_valid,
    input e_value_t result_d,
    input g_value_t result_g,
    input g_value_t [NBANKS_MAX-1:0] result_g_all,
    input gamma_t   result_gamma,
    input logic     result_rejected,
    input logic     result_saturated,
    input logic     launch_square,
    input logic     launch_cm,
    input logic     launch_e,
    input logic     launch_dc,
    input logic     launch_g
);

  localparam int unsigned TIMER_W = 8;

  // Update tracking: c and pass counts of the open update
  logic open;
  logic last_seen;
  logic [APS_W-1:0] count;
  logic [APS_W-1:0] c_seen;
  logic [APS_W-1:0] passes_seen;
  logic unit;
  logic [TIMER_W-1:0] latency_limit;
  gamma_t gamma_expected;
  logic [TIMER_W-1:0] since_c;
  logic [TIMER_W-1:0] since_last;
  logic [TIMER_W-1:0] pass_length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open        <= 1'b0;
      last_seen   <= 1'b0;
      since_c     <= '0;
      since_last  <= '0;
      pass_length <= '0;
    end else if (flush) begin
      open      <= 1'b0;
      last_seen <= 1'b0;
    end else begin
      if (c_valid) begin
        open      <= 1'b1;
        last_seen <= 1'b0;
        since_c   <= '0;
      end else if (result_valid) begin
        open <= 1'b0;
      end else if (open && since_c != '1) begin
        since_c <= since_c + 1'b1;
      end
      if (q_valid && q_last && passes_seen + 1'b1 == count) begin
        last_seen   <= 1'b1;
        since_last  <= TIMER_W'(1);
        pass_length <= since_c + 1'b1;
      end else if (last_seen && since_last != '1) begin
        since_last <= since_last + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid && c_first) begin
      gamma_expected <= gamma_old;
      count          <= cluster_count;
      unit           <= cluster_count == APS_W'(1) && cluster_beta[0] == BETA_ONE
          && cluster_weight[0] == WEIGHT_ONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_seen      <= '0;
      passes_seen <= '0;
    end else if (c_valid && c_first) begin
      c_seen      <= APS_W'(1);
      passes_seen <= '0;
    end else begin
      if (c_valid) begin
        c_seen <= c_seen + 1'b1;
      end
      if (q_valid && q_last) begin
        passes_seen <= passes_seen + 1'b1;
      end
    end
  end

  assign latency_limit = unit ? TIMER_W'(LATENCY_MAX)
                              : TIMER_W'(LATENCY_MAX + CLUSTER_EXTRA) + TIMER_W'(count) - 1'b1;

  // Handshake order: c_1, Y_1, c_2, Y_2, ... up to the cluster count
  a_c_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid && c_first |-> !open && !result_valid);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_first |-> cluster_count >= APS_W'(1) && cluster_count <= APS_W'(NBANKS_MAX));

  a_c_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && !c_first |-> open && c_seen < count && passes_seen == c_seen);

  a_q_in_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_valid |-> open && !last_seen && passes_seen < c_seen && !c_valid);

  a_last_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) q_last |-> q_valid);

  a_result_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> open && last_seen);

  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |=> !result_valid);

  a_flush_drops :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !result_valid);

  a_one_launch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {launch_square, launch_cm, launch_e, launch_dc, launch_g}
  ));

  // Latency from q_last; a short pass may wait for 1/c^2
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      open && last_seen && pass_length >= TIMER_W'(PASS_MIN) |-> since_last <= latency_limit);

  a_latency_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      open && last_seen |-> since_last <= latency_limit + TIMER_W'(PASS_MIN + CLUSTER_EXTRA));

  // Results
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !$isunknown(
      {result_d, result_g, result_gamma, result_rejected, result_saturated}
  ));

  a_rejected_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_rejected |-> result_d == '0 && result_g_all == '0
          && result_gamma == gamma_expected);

  a_no_move_no_g :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_d == '0 |-> result_g_all == '0);

  a_g_first_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result_g == result_g_all[0]);

  for (genvar pos = 1; pos < NBANKS_MAX; pos++) begin : g_position
    a_g_past_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        result_valid && APS_W'(pos) >= count |-> result_g_all[pos] == '0);

    a_g_opposes_d :
    assert property (@(posedge clk) disable iff (!rst_n) result_valid |->
        (result_d > 0 -> result_g_all[pos] <= 0) && (result_d < 0 -> result_g_all[pos] >= 0));
  end

  // γ̂_new = γ̂_old + d keeps the estimate inside [0, 2^39 - 1]
  a_gamma_moves_by_d :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && !result_rejected |-> $signed(
      (E_W + 1)'(result_gamma)
  ) == $signed(
      (E_W + 1)'(gamma_expected)
  ) + (E_W + 1)'(result_d));

  a_g_opposes_d :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> (result_d > 0 -> result_g <= 0) && (result_d < 0 -> result_g >= 0));

endmodule
