// Properties of the list scan's proof, bound to every dmn_list_scan

module dmn_list_scan_proof_checker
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
  input logic                                         scan_hold,
  input logic                      [LIST_COUNT_W-1:0] list_fifo_count,
  input logic                                         scan_busy,
  input logic                                         scan_gamma_rd_valid,
  input logic                      [      USER_W-1:0] scan_gamma_rd_sig,
  input gamma_t                                       gamma_scan_rd_data,
  input logic                                         scan_list_push,
  input list_entry_t                                  scan_list_entry,
  input logic        [CONTEXTS-1:0][     COUNT_W-1:0] results_active_count,
  input logic        [CONTEXTS-1:0][     COUNT_W-1:0] results_list_count,
  input logic        [CONTEXTS-1:0]                   results_overflow
);

  logic                             expect_open;
  logic        [K_W-1:0]            expect_reads;
  logic                             expect_pending;
  logic                             expect_end;
  logic                             expect_push;
  list_entry_t                      expect_entry;
  logic                             expect_pushed;
  logic        [COUNT_W-1:0]        expect_scan_active;
  logic        [COUNT_W-1:0]        expect_scan_listed;
  logic                             expect_scan_overflow;
  logic        [15:0]               expect_last_user;
  logic        [CONTEXTS-1:0]       expect_final;
  logic        [CONTEXTS-1:0][COUNT_W-1:0] expect_active;
  logic        [CONTEXTS-1:0][COUNT_W-1:0] expect_listed;
  logic        [CONTEXTS-1:0]       expect_overflow;

  dmn_list_scan_expect #(
      .CONTEXTS(CONTEXTS)
  ) u_expect (
    .clk                (clk),
    .rst_n              (rst_n),
    .scan_params        (scan_params),
    .scan_ctx           (scan_ctx),
    .results_start      (results_start),
    .scan_start         (scan_start),
    .scan_flush         (scan_flush),
    .scan_busy          (scan_busy),
    .scan_gamma_rd_valid(scan_gamma_rd_valid),
    .scan_gamma_rd_sig  (scan_gamma_rd_sig),
    .gamma_scan_rd_data (gamma_scan_rd_data),
    .scan_list_push     (scan_list_push),
    .scan_list_entry    (scan_list_entry),
    .expect_open        (expect_open),
    .expect_reads       (expect_reads),
    .expect_pending     (expect_pending),
    .expect_end         (expect_end),
    .expect_push        (expect_push),
    .expect_entry       (expect_entry),
    .expect_pushed      (expect_pushed),
    .expect_scan_active (expect_scan_active),
    .expect_scan_listed (expect_scan_listed),
    .expect_scan_overflow(expect_scan_overflow),
    .expect_last_user   (expect_last_user),
    .expect_final       (expect_final),
    .expect_active      (expect_active),
    .expect_listed      (expect_listed),
    .expect_overflow    (expect_overflow)
  );

  // Reads. The messages print sampled values, because the scan's outputs
  // have moved on by the time an action block runs.
  proof_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_gamma_rd_valid |-> expect_open && (K_W'(scan_gamma_rd_sig) == expect_reads)
                            && (expect_reads < scan_params.num_users))
  else $error("dmn_list_scan_proof_checker: read of signature %0d, %0d read so far",
              $sampled(scan_gamma_rd_sig), $sampled(expect_reads));

  proof_busy_with_work :
  assert property (@(posedge clk) disable iff (!rst_n)
    expect_open && ((expect_reads < scan_params.num_users) || expect_pending) |-> scan_busy)
  else $error("dmn_list_scan_proof_checker: scan idle after %0d of %0d reads",
              $sampled(expect_reads), $sampled(scan_params.num_users));

  // Pushes
  proof_push_exact :
  assert property (@(posedge clk) disable iff (!rst_n) scan_list_push == expect_push)
  else $error("dmn_list_scan_proof_checker: push %0d where %0d was due (user %0d)",
              $sampled(scan_list_push), $sampled(expect_push), $sampled(expect_entry.user));

  proof_entry_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_list_push |-> scan_list_entry == expect_entry)
  else $error("dmn_list_scan_proof_checker: entry %h, expected %h", $sampled(scan_list_entry),
              $sampled(expect_entry));

  proof_push_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_list_push && expect_pushed |-> scan_list_entry.user > expect_last_user)
  else $error("dmn_list_scan_proof_checker: entry of user %0d after user %0d",
              $sampled(scan_list_entry.user), $sampled(expect_last_user));

  proof_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_list_push |-> (int'(list_fifo_count) < LIST_DEPTH) && !scan_hold)
  else $error("dmn_list_scan_proof_checker: push with %0d queued, hold %0d",
              $sampled(list_fifo_count), $sampled(scan_hold));

  // Counts of users: those of the scanned context follow the users decided so
  // far, and hold from the end of a whole scan until the context's next list
  proof_counts_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
    expect_open |-> (results_active_count[scan_ctx] == expect_scan_active)
                    && (results_list_count[scan_ctx] == expect_scan_listed)
                    && (results_overflow[scan_ctx] == expect_scan_overflow))
  else $error("dmn_list_scan_proof_checker: %0d active, %0d listed, overflow %0d, expected %0d, %0d, %0d",
              $sampled(results_active_count[scan_ctx]), $sampled(results_list_count[scan_ctx]),
              $sampled(results_overflow[scan_ctx]), $sampled(expect_scan_active),
              $sampled(expect_scan_listed), $sampled(expect_scan_overflow));

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    proof_counts_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      expect_final[ctx] |-> (results_active_count[ctx] == expect_active[ctx])
                            && (results_list_count[ctx] == expect_listed[ctx])
                            && (results_overflow[ctx] == expect_overflow[ctx]))
    else
      $error(
          "dmn_list_scan_proof_checker: context %0d with %0d active, %0d listed, overflow %0d, expected %0d, %0d, %0d",
          ctx,
          $sampled(results_active_count[ctx]),
          $sampled(results_list_count[ctx]),
          $sampled(results_overflow[ctx]),
          $sampled(expect_active[ctx]),
          $sampled(expect_listed[ctx]),
          $sampled(expect_overflow[ctx])
      );
  end : g_ctx

endmodule

bind dmn_list_scan dmn_list_scan_proof_checker #(
  .CONTEXTS  (CONTEXTS),
  .LIST_DEPTH(LIST_DEPTH)
) u_list_scan_proof_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .scan_params         (scan_params),
  .scan_ctx            (scan_ctx),
  .results_start       (results_start),
  .scan_start          (scan_start),
  .scan_flush          (scan_flush),
  .scan_hold           (scan_hold),
  .list_fifo_count     (list_fifo_count),
  .scan_busy           (scan_busy),
  .scan_gamma_rd_valid (scan_gamma_rd_valid),
  .scan_gamma_rd_sig   (scan_gamma_rd_sig),
  .gamma_scan_rd_data  (gamma_scan_rd_data),
  .scan_list_push      (scan_list_push),
  .scan_list_entry     (scan_list_entry),
  .results_active_count(results_active_count),
  .results_list_count  (results_list_count),
  .results_overflow    (results_overflow)
);
