// Formal harness of dmn_list_scan: K = 16 signatures at every S, free γ̂
// words, threshold and capacity, two contexts and a list FIFO that pops freely
module dmn_list_scan_formal
  import dmn_pkg::*;
#(
  parameter  int unsigned LIST_DEPTH   = 4,
  parameter  int unsigned SIGNATURES   = 16,
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1)
) (
  input logic                        clk,
  input logic                        rst_n,
  input job_params_t [CONTEXTS-1:0]  job_params,
  input logic        [CONTEXTS-1:0]  job_flush,
  input logic        [CONTEXTS-1:0]  results_start,
  input logic                        list_take,
  input ctx_t                        list_take_ctx,
  input logic                        writer_done,
  input logic                        list_pop,
  input gamma_t                      gamma_scan_rd_data
);

  dmn_formal_start u_start (
    .clk  (clk),
    .rst_n(rst_n)
  );

  // Result writer as the scan sees it
  logic                                scan_start;
  logic                                scan_flush;
  logic                                scan_hold;
  ctx_t                                scan_ctx;
  job_params_t                         scan_params;
  logic        [LIST_COUNT_W-1:0]      list_fifo_count;
  logic        [    CONTEXTS-1:0]      raised_q;
  logic                                busy_q;
  logic                                done_q;
  ctx_t                                ctx_q;
  logic        [CONTEXTS-1:0][LOG2_SIGS_W-1:0] sigs_q;
  logic        [CONTEXTS-1:0][USER_W:0]        capacity_q;
  gamma_t      [CONTEXTS-1:0]                  threshold_q;
  logic                                hold_q;
  logic        [LIST_COUNT_W-1:0]      count_q;
  logic                                fifo_pop;

  // Scan outputs
  logic                                scan_busy;
  logic                                scan_gamma_rd_valid;
  logic        [      USER_W-1:0]      scan_gamma_rd_sig;
  logic                                scan_list_push;
  list_entry_t                         scan_list_entry;
  logic        [CONTEXTS-1:0][COUNT_W-1:0] results_active_count;
  logic        [CONTEXTS-1:0][COUNT_W-1:0] results_list_count;
  logic        [    CONTEXTS-1:0]      results_overflow;

  assign scan_start  = list_take && !busy_q && !job_flush[list_take_ctx]
                     && (raised_q[list_take_ctx] || results_start[list_take_ctx]);
  assign scan_flush  = busy_q && job_flush[ctx_q];
  assign scan_ctx    = ctx_q;
  assign scan_params = job_params[ctx_q];
  assign scan_hold   = hold_q;
  assign list_fifo_count = count_q;

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_list
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        raised_q[ctx] <= 1'b0;
      end else if (job_flush[ctx] || (scan_start && (list_take_ctx == ctx_t'(ctx)))) begin
        raised_q[ctx] <= 1'b0;
      end else if (results_start[ctx]) begin
        raised_q[ctx] <= 1'b1;
      end
    end
  end : g_list

  // A list runs from its scan start to the writer's done, which comes at
  // the earliest in the cycle after the scan shows idle, or to a flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      ctx_q  <= '0;
    end else begin
      done_q <= busy_q && !scan_busy && !scan_flush && writer_done && !done_q;
      if (scan_flush) begin
        busy_q <= 1'b0;
      end else if (scan_start) begin
        busy_q <= 1'b1;
        ctx_q  <= list_take_ctx;
      end else if (done_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_params
    always_ff @(posedge clk) begin
      sigs_q[ctx]      <= job_params[ctx].log2_sigs;
      capacity_q[ctx]  <= job_params[ctx].list_capacity;
      threshold_q[ctx] <= job_params[ctx].decision_threshold;
    end
  end : g_params

  // List FIFO: pops at will, and drains unseen after a flush
  assign fifo_pop = (count_q != '0) && (list_pop || hold_q);

`ifdef LIST_SCAN_POP_WAIT
  // The induction tasks bound the wait for a pop, so that a stalled scan
  // cannot hold an unreachable state for longer than the induction depth
  logic [3:0] unpopped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpopped_q <= '0;
    end else if (fifo_pop || (count_q == '0)) begin
      unpopped_q <= '0;
    end else begin
      unpopped_q <= unpopped_q + 1'b1;
    end
  end

  always_comb begin
    assume (unpopped_q < 4'(`LIST_SCAN_POP_WAIT));
  end
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      hold_q  <= 1'b0;
    end else begin
      count_q <= count_q + LIST_COUNT_W'(scan_list_push) - LIST_COUNT_W'(fifo_pop);
      if (scan_flush) begin
        hold_q <= 1'b1;
      end else if (count_q == '0) begin
        hold_q <= 1'b0;
      end
    end
  end

  dmn_list_scan #(
      .CONTEXTS  (CONTEXTS),
      .LIST_DEPTH(LIST_DEPTH)
  ) u_scan (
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

  // Expected entries and counts
  logic                                expect_open;
  logic        [         K_W-1:0]      expect_reads;
  logic                                expect_pending;
  logic                                expect_end;
  logic                                expect_push;
  list_entry_t                         expect_entry;
  logic                                expect_pushed;
  logic        [     COUNT_W-1:0]      expect_scan_active;
  logic        [     COUNT_W-1:0]      expect_scan_listed;
  logic                                expect_scan_overflow;
  logic        [              15:0]    expect_last_user;
  logic        [    CONTEXTS-1:0]      expect_final;
  logic        [CONTEXTS-1:0][COUNT_W-1:0] expect_active;
  logic        [CONTEXTS-1:0][COUNT_W-1:0] expect_listed;
  logic        [    CONTEXTS-1:0]      expect_overflow;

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

  // Jobs: K = 16 at any S, a legal capacity in users, and parameters that
  // hold while the context's list is raised or scanned
  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      assume (job_params[ctx].num_users == K_W'(SIGNATURES));
      assume (job_params[ctx].log2_users == LOGK_W'($clog2(SIGNATURES)));
      assume (job_params[ctx].list_capacity <= ((USER_W + 1)'(SIGNATURES)
                                                >> job_params[ctx].log2_sigs));
`ifdef LIST_SCAN_SIGS
      assume (job_params[ctx].log2_sigs == LOG2_SIGS_W'(`LIST_SCAN_SIGS));
`endif
      if (rst_n && (raised_q[ctx] || (busy_q && (ctx_q == ctx_t'(ctx))))) begin
        assume (job_params[ctx].log2_sigs == sigs_q[ctx]);
        assume (job_params[ctx].list_capacity == capacity_q[ctx]);
        assume (job_params[ctx].decision_threshold == threshold_q[ctx]);
      end
      // A context raises one list at a time, never while its own is scanned
      if (results_start[ctx]) begin
        assume (!raised_q[ctx] && !(busy_q && (ctx_q == ctx_t'(ctx))));
      end
    end
  end

`ifdef LIST_SCAN_COVER
  // Reach of the proofs: every S ends a scan cut at its capacity, a scan
  // flushed after a push is followed by a whole scan of the other context,
  // the FIFO fills during a scan, and both contexts hold the counts of
  // whole scans at different S
  logic                                flushed_q;
  ctx_t                                flushed_ctx_q;
  logic        [CONTEXTS-1:0][LOG2_SIGS_W-1:0] final_sigs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q     <= 1'b0;
      flushed_ctx_q <= '0;
      final_sigs_q  <= '0;
    end else begin
      if (scan_flush && expect_pushed) begin
        flushed_q     <= 1'b1;
        flushed_ctx_q <= ctx_q;
      end
      if (expect_end) begin
        final_sigs_q[ctx_q] <= scan_params.log2_sigs;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int log2_sigs = 0; log2_sigs <= LOG2_SIGS_MAX; log2_sigs++) begin
        cover (expect_end && (scan_params.log2_sigs == LOG2_SIGS_W'(log2_sigs))
               && expect_scan_overflow && expect_pushed);
      end
      cover (expect_end && flushed_q && (ctx_q != flushed_ctx_q) && expect_pushed);
      cover (expect_open && (int'(count_q) == LIST_DEPTH) && (expect_reads != '0));
      cover (scan_list_push && (scan_list_entry.sig_count >= 8'd2)
             && (scan_list_entry.second_gamma == scan_list_entry.gamma));
      cover ((expect_final == '1) && (final_sigs_q[0] != final_sigs_q[1]));
    end
  end
`endif

  // Properties, as in dmn_list_scan_proof_checker. The entry tasks take the
  // others as proved by the control task and check the entry's fields.
  logic control_holds;

  always_comb begin
    control_holds = int'(count_q) <= LIST_DEPTH;
    if (scan_gamma_rd_valid) begin
      control_holds &= expect_open && (K_W'(scan_gamma_rd_sig) == expect_reads)
                       && (expect_reads < scan_params.num_users);
    end
    if (expect_open && ((expect_reads < scan_params.num_users) || expect_pending)) begin
      control_holds &= scan_busy;
    end
    control_holds &= (scan_list_push == expect_push);
    if (scan_list_push) begin
      control_holds &= (int'(list_fifo_count) < LIST_DEPTH) && !scan_hold;
      if (expect_pushed) begin
        control_holds &= scan_list_entry.user > expect_last_user;
      end
    end
    if (expect_open) begin
      control_holds &= (results_active_count[scan_ctx] == expect_scan_active)
                       && (results_list_count[scan_ctx] == expect_scan_listed)
                       && (results_overflow[scan_ctx] == expect_scan_overflow);
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (expect_final[ctx]) begin
        control_holds &= (results_active_count[ctx] == expect_active[ctx])
                         && (results_list_count[ctx] == expect_listed[ctx])
                         && (results_overflow[ctx] == expect_overflow[ctx]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
`ifdef LIST_SCAN_ENTRY
      assume (control_holds);
      if (scan_list_push) begin
        assert (scan_list_entry.user == expect_entry.user);
        assert (scan_list_entry.gamma == expect_entry.gamma);
        assert (scan_list_entry.sig_count == expect_entry.sig_count);
        assert (scan_list_entry.data == expect_entry.data);
        assert (scan_list_entry.second_gamma == expect_entry.second_gamma);
        assert (scan_list_entry.reserved_08 == '0);
        assert (scan_list_entry.reserved_hi == '0);
      end
`elsif LIST_SCAN_COVER
      assume (control_holds);
`else
      assert (int'(count_q) <= LIST_DEPTH);
      if (scan_gamma_rd_valid) begin
        assert (expect_open && (K_W'(scan_gamma_rd_sig) == expect_reads)
                && (expect_reads < scan_params.num_users));
      end
      if (expect_open && ((expect_reads < scan_params.num_users) || expect_pending)) begin
        assert (scan_busy);
      end
      assert (scan_list_push == expect_push);
      if (scan_list_push) begin
        assert (int'(list_fifo_count) < LIST_DEPTH);
        assert (!scan_hold);
        if (expect_pushed) begin
          assert (scan_list_entry.user > expect_last_user);
        end
      end
      if (expect_open) begin
        assert (results_active_count[scan_ctx] == expect_scan_active);
        assert (results_list_count[scan_ctx] == expect_scan_listed);
        assert (results_overflow[scan_ctx] == expect_scan_overflow);
      end
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (expect_final[ctx]) begin
          assert (results_active_count[ctx] == expect_active[ctx]);
          assert (results_list_count[ctx] == expect_listed[ctx]);
          assert (results_overflow[ctx] == expect_overflow[ctx]);
        end
      end
`endif
    end
  end

endmodule
