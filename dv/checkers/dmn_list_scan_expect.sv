// Expected list entries and user counts of the list scan, for its proof and its checker
module dmn_list_scan_expect
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  job_params_t                               scan_params,
  input  ctx_t                                      scan_ctx,
  input  logic        [CONTEXTS-1:0]                results_start,
  input  logic                                      scan_start,
  input  logic                                      scan_flush,
  input  logic                                      scan_busy,
  input  logic                                      scan_gamma_rd_valid,
  input  logic        [  USER_W-1:0]                scan_gamma_rd_sig,
  input  gamma_t                                    gamma_scan_rd_data,
  input  logic                                      scan_list_push,
  input  list_entry_t                               scan_list_entry,
  output logic                                      expect_open,
  output logic        [     K_W-1:0]                expect_reads,
  output logic                                      expect_pending,
  output logic                                      expect_end,
  output logic                                      expect_push,
  output list_entry_t                               expect_entry,
  output logic                                      expect_pushed,
  output logic        [ COUNT_W-1:0]                expect_scan_active,
  output logic        [ COUNT_W-1:0]                expect_scan_listed,
  output logic                                      expect_scan_overflow,
  output logic        [        15:0]                expect_last_user,
  output logic        [CONTEXTS-1:0]                expect_final,
  output logic        [CONTEXTS-1:0][COUNT_W-1:0]   expect_active,
  output logic        [CONTEXTS-1:0][COUNT_W-1:0]   expect_listed,
  output logic        [CONTEXTS-1:0]                expect_overflow
);

  // Scan in progress
  logic                     open_q;
  logic [K_W-1:0]           reads_q;
  logic                     scan_end;

  // Word in the compare stage
  logic                     word_q;
  logic [USER_W-1:0]        word_sig_q;
  logic                     word_valid;
  logic [LOG2_SIGS_MAX-1:0] sig_mask;
  logic [LOG2_SIGS_MAX-1:0] position;
  logic                     first;
  logic                     last;
  logic                     above;

  // User in hand
  gamma_t                   largest_q;
  logic [LOG2_SIGS_MAX-1:0] index_q;
  gamma_t                   second_q;
  logic [SIG_COUNT_W-1:0]   count_q;
  logic                     any_q;
  gamma_t                   largest;
  logic [LOG2_SIGS_MAX-1:0] index;
  gamma_t                   second;
  logic [SIG_COUNT_W-1:0]   count;
  list_entry_t              entry;

  // Entry stage
  logic                     decided_q;
  logic                     decided_listed_q;
  list_entry_t              decided_entry_q;
  logic                     listed;
  logic [COUNT_W-1:0]       active_q;
  logic [COUNT_W-1:0]       active_total;
  logic                     pushed_q;
  logic [15:0]              last_user_q;

  // Counts of the last whole scan of each context
  logic [CONTEXTS-1:0]              final_q;
  logic [CONTEXTS-1:0][COUNT_W-1:0] final_active_q;
  logic [CONTEXTS-1:0][COUNT_W-1:0] final_capacity_q;

  assign scan_end   = open_q && !scan_busy && !scan_flush;
  assign word_valid = word_q && !scan_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      reads_q <= '0;
    end else if (scan_start) begin
      open_q  <= 1'b1;
      reads_q <= '0;
    end else begin
      if (scan_flush || scan_end) begin
        open_q <= 1'b0;
      end
      if (scan_gamma_rd_valid) begin
        reads_q <= reads_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q     <= 1'b0;
      word_sig_q <= '0;
    end else begin
      word_q     <= scan_gamma_rd_valid && open_q && !scan_flush && !scan_start;
      word_sig_q <= scan_gamma_rd_sig;
    end
  end

  // Fold of the word, which comes back one cycle after its read, into the
  // user in hand
  assign sig_mask = LOG2_SIGS_MAX'((1 << scan_params.log2_sigs) - 1);
  assign position = word_sig_q[LOG2_SIGS_MAX-1:0] & sig_mask;
  assign first    = (position == '0);
  assign last     = (position == sig_mask);
  assign above    = gamma_scan_rd_data > scan_params.decision_threshold;

  always_comb begin
    if (first) begin
      largest = gamma_scan_rd_data;
      index   = '0;
      second  = '0;
      count   = SIG_COUNT_W'(above);
    end else if (gamma_scan_rd_data > largest_q) begin
      largest = gamma_scan_rd_data;
      index   = position;
      second  = largest_q;
      count   = count_q + SIG_COUNT_W'(above);
    end else begin
      largest = largest_q;
      index   = index_q;
      second  = (gamma_scan_rd_data > second_q) ? gamma_scan_rd_data : second_q;
      count   = count_q + SIG_COUNT_W'(above);
    end
  end

  always_comb begin
    entry              = '0;
    entry.user         = 16'(word_sig_q >> scan_params.log2_sigs);
    entry.gamma        = largest;
    entry.second_gamma = second;
    if (scan_params.log2_sigs != '0) begin
      entry.data      = 8'(index);
      entry.sig_count = 8'(count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      largest_q <= '0;
      index_q   <= '0;
      second_q  <= '0;
      count_q   <= '0;
      any_q     <= 1'b0;
    end else if (word_valid) begin
      largest_q <= largest;
      index_q   <= index;
      second_q  <= second;
      count_q   <= count;
      any_q     <= above || (any_q && !first);
    end
  end

  // Entry stage, in the cycle after the user's last word. The user is listed
  // when any of its words is above the threshold, the same as its largest
  // being above it. We keep that as a flag of its own, so that the proof of
  // the pushes and counts carries none of the γ̂ words.
  assign listed       = decided_listed_q;
  assign active_total = active_q + COUNT_W'(decided_q && listed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q        <= 1'b0;
      decided_listed_q <= 1'b0;
      decided_entry_q  <= '0;
    end else begin
      decided_q <= word_valid && last && !scan_start;
      if (word_valid && last) begin
        decided_listed_q <= above || (any_q && !first);
        decided_entry_q  <= entry;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= '0;
      pushed_q    <= 1'b0;
      last_user_q <= '0;
    end else if (scan_start) begin
      active_q <= '0;
      pushed_q <= 1'b0;
    end else begin
      active_q <= active_total;
      if (scan_list_push) begin
        pushed_q    <= 1'b1;
        last_user_q <= scan_list_entry.user;
      end
    end
  end

  // Counts of a scan that ended whole, kept until the context's next list
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_final
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        final_q[ctx]          <= 1'b0;
        final_active_q[ctx]   <= '0;
        final_capacity_q[ctx] <= '0;
      end else if (scan_end && (scan_ctx == ctx_t'(ctx))) begin
        final_q[ctx]          <= 1'b1;
        final_active_q[ctx]   <= active_total;
        final_capacity_q[ctx] <= COUNT_W'(scan_params.list_capacity);
      end else if (results_start[ctx] || (open_q && (scan_ctx == ctx_t'(ctx)))) begin
        final_q[ctx] <= 1'b0;
      end
    end

    assign expect_active[ctx]   = final_active_q[ctx];
    assign expect_listed[ctx]   = (final_active_q[ctx] > final_capacity_q[ctx]) ?
                                  final_capacity_q[ctx] : final_active_q[ctx];
    assign expect_overflow[ctx] = final_active_q[ctx] > final_capacity_q[ctx];
  end : g_final

  assign expect_open          = open_q;
  assign expect_reads         = reads_q;
  assign expect_pending       = word_q || decided_q;
  assign expect_end           = scan_end;
  assign expect_push          = decided_q && listed
                              && (active_q < COUNT_W'(scan_params.list_capacity)) && !scan_flush;
  assign expect_entry         = decided_entry_q;
  assign expect_pushed        = pushed_q;
  assign expect_last_user     = last_user_q;
  assign expect_scan_active   = active_q;
  assign expect_scan_listed   = (active_q > COUNT_W'(scan_params.list_capacity)) ?
                                COUNT_W'(scan_params.list_capacity) : active_q;
  assign expect_scan_overflow = active_q > COUNT_W'(scan_params.list_capacity);
  assign expect_final         = final_q;

endmodule
