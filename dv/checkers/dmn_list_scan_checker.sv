// Checker of the list scan, bound to every dmn_list_scan

module dmn_list_scan_checker
  import dmn_pkg::*;
#(
  parameter  int unsigned CONTEXTS     = dmn_pkg::CONTEXTS,
  parameter  int unsigned LIST_DEPTH   = 32,
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1)
) (
  input logic                                         clk,
  input logic                                         rst_n,
  input job_params_t                                  scan_params,
  input ctx_t                                         scan_ctx,
  input logic        [CONTEXTS-1:0]                   results_start,
  input logic                                         scan_start,
  input logic                                         scan_flush,
  input logic                      [LIST_COUNT_W-1:0] list_fifo_count,
  input logic                                         scan_busy,
  input logic                                         scan_gamma_rd_valid,
  input logic                      [      USER_W-1:0] scan_gamma_rd_sig,
  input logic                                         scan_list_push,
  input list_entry_t                                  scan_list_entry,
  input logic        [CONTEXTS-1:0][     COUNT_W-1:0] results_active_count,
  input logic        [CONTEXTS-1:0][     COUNT_W-1:0] results_list_count,
  input logic        [CONTEXTS-1:0]                   results_overflow
);

  logic                   pushed_q;
  logic [15:0]            last_user_q;
  logic                   flushed_q;
  logic [USER_W:0]        next_sig_q;
  int unsigned            sigs;
  int unsigned            users;
  list_entry_t            entry;

  assign sigs  = 1 << scan_params.log2_sigs;
  assign users = int'(scan_params.num_users) >> scan_params.log2_sigs;
  assign entry = scan_list_entry;

  // Last signature of a user
  function automatic int unsigned last_sig(input logic [15:0] user, input int unsigned per_user);
    return (int'(user) + 1) * per_user - 1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q    <= 1'b0;
      last_user_q <= '0;
      flushed_q   <= 1'b0;
      next_sig_q  <= '0;
    end else if (scan_start) begin
      pushed_q   <= 1'b0;
      flushed_q  <= 1'b0;
      next_sig_q <= '0;
    end else begin
      if (scan_flush) begin
        flushed_q <= 1'b1;
      end
      if (scan_list_push) begin
        pushed_q    <= 1'b1;
        last_user_q <= entry.user;
      end
      if (scan_gamma_rd_valid) begin
        next_sig_q <= next_sig_q + 1'b1;
      end
    end
  end

  // Reads
  reads_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_gamma_rd_valid |-> scan_busy && !flushed_q
                            && ((USER_W + 1)'(scan_gamma_rd_sig) == next_sig_q)
                            && (K_W'(scan_gamma_rd_sig) < scan_params.num_users))
  else $error("dmn_list_scan_checker: read of signature %0d, expected %0d", scan_gamma_rd_sig,
              next_sig_q);

  // Pushes
  push_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_list_push && pushed_q |-> entry.user > last_user_q)
  else $error("dmn_list_scan_checker: entry of user %0d after user %0d", entry.user, last_user_q);

  push_not_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_list_push |-> !flushed_q && !scan_flush)
  else $error("dmn_list_scan_checker: entry of user %0d pushed after a flush", entry.user);

  push_after_last_signature :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_list_push |-> $past(
      scan_gamma_rd_valid, 2
  ) && (int'($past(
      scan_gamma_rd_sig, 2
  )) == last_sig(
      entry.user, sigs
  )))
  else $error("dmn_list_scan_checker: entry of user %0d not two cycles after its last read",
              entry.user);

  push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_list_push |-> (int'(list_fifo_count) < LIST_DEPTH)
                       && (int'(results_list_count[scan_ctx]) < int'(scan_params.list_capacity)))
  else $error("dmn_list_scan_checker: push with %0d queued and %0d of %0d listed",
              list_fifo_count, results_list_count[scan_ctx], scan_params.list_capacity);

  // Entry fields
  entry_listed_user :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_list_push |-> (entry.gamma > scan_params.decision_threshold)
                       && (int'(entry.user) < users)
                       && (entry.second_gamma <= entry.gamma)
                       && (entry.reserved_08 == '0) && (entry.reserved_hi == '0))
  else $error("dmn_list_scan_checker: entry of user %0d, γ̂ %h and %h", entry.user, entry.gamma,
              entry.second_gamma);

  entry_one_signature :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_list_push && (sigs == 1)
    |-> (entry.data == '0) && (entry.sig_count == '0) && (entry.second_gamma == '0))
  else $error("dmn_list_scan_checker: S = 1 entry of user %0d with data %0d, count %0d",
              entry.user, entry.data, entry.sig_count);

  entry_several_signatures :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_list_push && (sigs > 1)
    |-> (int'(entry.data) < sigs) && (entry.sig_count != '0) && (int'(entry.sig_count) <= sigs))
  else $error("dmn_list_scan_checker: S = %0d entry of user %0d with data %0d, count %0d", sigs,
              entry.user, entry.data, entry.sig_count);

  // Counts of users
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    counts_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
      (results_active_count[ctx] >= results_list_count[ctx])
      && (results_overflow[ctx] == (results_active_count[ctx] > results_list_count[ctx])))
    else
      $error(
          "dmn_list_scan_checker: context %0d with %0d active, %0d listed, overflow %0d",
          ctx,
          results_active_count[ctx],
          results_list_count[ctx],
          results_overflow[ctx]
      );
  end : g_ctx

  list_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_busy && !flushed_q && !results_start[scan_ctx]
    |-> int'(results_list_count[scan_ctx]) <= int'(scan_params.list_capacity))
  else $error("dmn_list_scan_checker: %0d listed, capacity %0d", results_list_count[scan_ctx],
              scan_params.list_capacity);

endmodule

bind dmn_list_scan dmn_list_scan_checker #(
  .CONTEXTS  (CONTEXTS),
  .LIST_DEPTH(LIST_DEPTH)
) u_list_scan_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .scan_params         (scan_params),
  .scan_ctx            (scan_ctx),
  .results_start       (results_start),
  .scan_start          (scan_start),
  .scan_flush          (scan_flush),
  .list_fifo_count     (list_fifo_count),
  .scan_busy           (scan_busy),
  .scan_gamma_rd_valid (scan_gamma_rd_valid),
  .scan_gamma_rd_sig   (scan_gamma_rd_sig),
  .scan_list_push      (scan_list_push),
  .scan_list_entry     (scan_list_entry),
  .results_active_count(results_active_count),
  .results_list_count  (results_list_count),
  .results_overflow    (results_overflow)
);
