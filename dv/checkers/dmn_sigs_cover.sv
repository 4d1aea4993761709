// Cover points of several signatures per user, bound to every dmn_result_writer

module dmn_sigs_cover
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input logic                       clk,
  input logic                       rst_n,
  input job_params_t [CONTEXTS-1:0] job_params,
  input job_params_t                scan_params,
  input ctx_t                       scan_ctx,
  input logic                       results_busy,
  input logic                       results_done,
  input logic                       scan_busy,
  input logic                       scan_flush,
  input logic        [CONTEXTS-1:0] list_raised,
  input logic        [CONTEXTS-1:0] engine_gamma_rd_valid,
  input logic        [CONTEXTS-1:0] engine_gamma_wr_valid,
  input logic                       list_push,
  input list_entry_t                list_push_entry,
  input logic        [CONTEXTS-1:0] results_overflow
);

  logic several;

  assign several = scan_params.log2_sigs != '0;

  // A list written whole, one point for each S and context
`define DMN_SIGS_LIST(name, log2_s, context) \
  cover_sigs_``name : cover property (@(posedge clk) disable iff (!rst_n) \
    results_done && (scan_ctx == ctx_t'(context)) \
    && (scan_params.log2_sigs == LOG2_SIGS_W'(log2_s)));

  `DMN_SIGS_LIST(s1_context0, 0, 0)
  `DMN_SIGS_LIST(s2_context0, 1, 0)
  `DMN_SIGS_LIST(s4_context0, 2, 0)
  `DMN_SIGS_LIST(s8_context0, 3, 0)
`ifndef DMN_ONE_CONTEXT
  `DMN_SIGS_LIST(s1_context1, 0, 1)
  `DMN_SIGS_LIST(s2_context1, 1, 1)
  `DMN_SIGS_LIST(s4_context1, 2, 1)
  `DMN_SIGS_LIST(s8_context1, 3, 1)

  // One context scans while the other holds a job of another S: it sweeps
  // (γ̂ store access) or waits with its list raised
  ctx_t other;

  assign other = ~scan_ctx;

  cover_sigs_contexts_differ : cover property (@(posedge clk) disable iff (!rst_n)
    results_busy && scan_busy
    && (engine_gamma_rd_valid[other] || engine_gamma_wr_valid[other] || list_raised[other])
    && (job_params[other].log2_sigs != scan_params.log2_sigs));
`endif

  // Entries
  cover_sigs_count_two : cover property (@(posedge clk) disable iff (!rst_n)
    list_push && (list_push_entry.sig_count >= 8'd2));

  cover_sigs_tie : cover property (@(posedge clk) disable iff (!rst_n)
    list_push && several && (list_push_entry.gamma != '0)
    && (list_push_entry.second_gamma == list_push_entry.gamma));

  // A list cut at its capacity, and a scan ended by an abort or bus error
  cover_sigs_truncated : cover property (@(posedge clk) disable iff (!rst_n)
    results_done && several && results_overflow[scan_ctx]);

  cover_sigs_scan_flush : cover property (@(posedge clk) disable iff (!rst_n)
    scan_flush && scan_busy && several);

`undef DMN_SIGS_LIST

endmodule

bind dmn_result_writer dmn_sigs_cover #(
  .CONTEXTS(CONTEXTS)
) u_sigs_cover (
  .clk                  (clk),
  .rst_n                (rst_n),
  .job_params           (job_params),
  .scan_params          (scan_params),
  .scan_ctx             (scan_ctx_q),
  .results_busy         (results_busy_q),
  .results_done         (results_done_q),
  .scan_busy            (scan_busy),
  .scan_flush           (scan_flush),
  .list_raised          (list_raised_q),
  .engine_gamma_rd_valid(engine_gamma_rd_valid),
  .engine_gamma_wr_valid(engine_gamma_wr_valid),
  .list_push            (list_push),
  .list_push_entry      (list_push_entry),
  .results_overflow     (results_overflow)
);
