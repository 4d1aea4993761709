// List scan: one context's γ̂ store read into active-user list entries
//
// We read the store of the list's context in ascending signature order, one
// word a cycle, and group the words by user, S = 2^log2_sigs signatures each.
// In the compare stage each word is checked against the decision threshold
// and, in parallel, against the largest and second largest γ̂ of the user in
// hand, and a mux then forms the user's new group. In the cycle after the
// user's last signature leaves that stage, its entry goes to the list FIFO if
// any of its signatures was above the threshold, so grouping adds no cycle.
module dmn_list_scan
  import dmn_pkg::*;
#(
  parameter  int unsigned CONTEXTS     = dmn_pkg::CONTEXTS,
  parameter  int unsigned LIST_DEPTH   = 32,
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1)
) (
  input  logic                                           clk,
  input  logic                                           rst_n,
  input  job_params_t                                    scan_params,
  input  ctx_t                                           scan_ctx,
  input  logic        [CONTEXTS-1:0]                     results_start,
  input  logic                                           scan_start,
  input  logic                                           scan_flush,
  input  logic                                           scan_hold,
  input  logic                      [LIST_COUNT_W-1:0]   list_fifo_count,
  output logic                                           scan_busy,
  output logic                                           scan_gamma_rd_valid,
  output logic                      [      USER_W-1:0]   scan_gamma_rd_sig,
  input  gamma_t                                         gamma_scan_rd_data,
  output logic                                           scan_list_push,
  output list_entry_t                                    scan_list_entry,
  output logic        [CONTEXTS-1:0][     COUNT_W-1:0]   results_active_count,
  output logic        [CONTEXTS-1:0][     COUNT_W-1:0]   results_list_count,
  output logic        [CONTEXTS-1:0]                     results_overflow
);

  typedef logic [LOG2_SIGS_MAX-1:0] position_t;
  typedef logic [SIG_COUNT_W-1:0] sig_count_t;

  // Group of the user in hand
  typedef struct packed {
    gamma_t     largest;
    gamma_t     second;
    position_t  data;
    sig_count_t count;
  } group_t;

  // Scan issue
  logic                              scan_active_q;
  logic         [      USER_W-1:0]   scan_sig_q;
  position_t                         scan_mask;
  position_t                         scan_position;
  logic                              scan_room;
  logic                              scan_read;
  logic                              scan_params_unused;

  // Read stage
  logic                              s1_valid_q;
  logic         [      USER_W-1:0]   s1_sig_q;
  position_t                         s1_position_q;
  logic                              s1_first_q;
  logic                              s1_last_q;

  // Compare stage and group update
  logic                              s1_above;
  logic                              s1_over_largest;
  logic                              s1_over_second;
  sig_count_t                        s1_count_kept;
  sig_count_t                        s1_count_raised;
  group_t                            s1_group;

  // Entry stage
  logic                              s2_valid_q;
  logic                              s2_last_q;
  logic         [      USER_W-1:0]   s2_sig_q;
  group_t                            s2_group_q;
  logic                              s2_listed;
  logic         [      USER_W-1:0]   s2_user;
  logic                              list_room;
  logic         [CONTEXTS-1:0][COUNT_W-1:0] active_count_q;
  logic         [CONTEXTS-1:0][COUNT_W-1:0] list_count_q;
  logic         [CONTEXTS-1:0]       overflow_q;

  assign scan_params_unused = ^scan_params;

  // Scan issue. A read is issued only while the FIFO has room for it and
  // for the two reads ahead of it, counting every one as a list entry.
  assign scan_room = (LIST_COUNT_W + 1)'(list_fifo_count)
                   + (LIST_COUNT_W + 1)'(s1_valid_q) + (LIST_COUNT_W + 1)'(s2_valid_q)
                   < (LIST_COUNT_W + 1)'(LIST_DEPTH);
  assign scan_read = scan_active_q && scan_room && !scan_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_sig_q    <= '0;
    end else if (scan_flush) begin
      scan_active_q <= 1'b0;
    end else if (scan_start) begin
      scan_active_q <= 1'b1;
      scan_sig_q    <= '0;
    end else if (scan_read) begin
      scan_sig_q <= scan_sig_q + USER_W'(1);
      if (K_W'(scan_sig_q) == scan_params.num_users - K_W'(1)) begin
        scan_active_q <= 1'b0;
      end
    end
  end

  assign scan_gamma_rd_valid = scan_read;
  assign scan_gamma_rd_sig   = scan_sig_q;

  // Place of the signature in its user, found at issue to keep the compare
  // stage short
  assign scan_mask     = position_t'((1 << scan_params.log2_sigs) - 1);
  assign scan_position = position_t'(scan_sig_q) & scan_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= scan_read && !scan_flush;
      s2_valid_q <= s1_valid_q && !scan_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_read) begin
      s1_sig_q      <= scan_sig_q;
      s1_position_q <= scan_position;
      s1_first_q    <= (scan_position == '0);
      s1_last_q     <= (scan_position == scan_mask);
    end
  end

  // Compare stage. The three compares of the read word run side by side,
  // and a mux after them picks the group. The first signature of a user
  // starts a new group, so nothing of an earlier or flushed scan is kept.
  assign s1_above        = gamma_scan_rd_data > scan_params.decision_threshold;
  assign s1_over_largest = gamma_scan_rd_data > s2_group_q.largest;
  assign s1_over_second  = gamma_scan_rd_data > s2_group_q.second;

  assign s1_count_kept   = s1_first_q ? '0 : s2_group_q.count;
  assign s1_count_raised = s1_first_q ? sig_count_t'(1) : s2_group_q.count + sig_count_t'(1);

  always_comb begin
    s1_group       = s2_group_q;
    s1_group.count = s1_above ? s1_count_raised : s1_count_kept;
    if (s1_first_q) begin
      s1_group.largest = gamma_scan_rd_data;
      s1_group.second  = '0;
      s1_group.data    = '0;
    end else if (s1_over_largest) begin
      s1_group.largest = gamma_scan_rd_data;
      s1_group.second  = s2_group_q.largest;
      s1_group.data    = s1_position_q;
    end else if (s1_over_second) begin
      s1_group.second = gamma_scan_rd_data;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_last_q  <= s1_last_q;
      s2_sig_q   <= s1_sig_q;
      s2_group_q <= s1_group;
    end
  end

  // Entry of the user whose last signature was compared. The user is listed
  // when its largest γ̂ is above the threshold, that is when any of its
  // signatures is.
  assign s2_listed = s2_valid_q && s2_last_q && (s2_group_q.count != '0);
  assign s2_user   = s2_sig_q >> scan_params.log2_sigs;
  assign list_room = (USER_W + 1)'(list_count_q[scan_ctx]) < scan_params.list_capacity;
  assign scan_list_push = s2_listed && list_room && !scan_flush;

  // Data value and count are zero at S = 1
  always_comb begin
    scan_list_entry              = '0;
    scan_list_entry.user         = 16'(s2_user);
    scan_list_entry.gamma        = s2_group_q.largest;
    scan_list_entry.second_gamma = s2_group_q.second;
    if (scan_params.log2_sigs != '0) begin
      scan_list_entry.data      = 8'(s2_group_q.data);
      scan_list_entry.sig_count = 8'(s2_group_q.count);
    end
  end

  // Counts of users, per context
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_count_q[ctx] <= '0;
        list_count_q[ctx]   <= '0;
        overflow_q[ctx]     <= 1'b0;
      end else if (results_start[ctx]) begin
        active_count_q[ctx] <= '0;
        list_count_q[ctx]   <= '0;
        overflow_q[ctx]     <= 1'b0;
      end else if (s2_listed && (scan_ctx == ctx_t'(ctx))) begin
        active_count_q[ctx] <= active_count_q[ctx] + COUNT_W'(1);
        if (list_room) begin
          list_count_q[ctx] <= list_count_q[ctx] + COUNT_W'(1);
        end else begin
          overflow_q[ctx] <= 1'b1;
        end
      end
    end
  end : g_count

  assign results_active_count = active_count_q;
  assign results_list_count   = list_count_q;
  assign results_overflow     = overflow_q;

  assign scan_busy = scan_active_q || s1_valid_q || s2_valid_q;

endmodule
