// Shared-resource, arbiter, per-context and per-bank invariants of the engine, bound to dmn_engine
module dmn_engine_context_checker
  import dmn_pkg::*;
#(
    parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
    parameter int unsigned ST_SY_READ = 2,
    parameter int unsigned ST_OPERAND = 4,
    parameter int unsigned ST_SI_READ = 6,
    parameter int unsigned ST_COMBINE = 8,
    parameter int unsigned ST_TERM = 9,
    parameter int unsigned ST_ACC = 10,
    parameter int unsigned ST_CHIPS = 10,
    parameter int unsigned ST_SUM = 13,
    localparam int unsigned MIRROR_W = SI_W + 1
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input job_params_t   [ CONTEXTS-1:0]                         job_params,
    input logic          [ CONTEXTS-1:0]                         engine_start,
    input logic          [ CONTEXTS-1:0]                         job_flush,
    input logic          [ CONTEXTS-1:0]                         engine_busy,
    input logic          [ CONTEXTS-1:0]                         engine_done,
    input token_t        [   ST_SUM:0]                           tok,
    input token_t        [ CONTEXTS-1:0]                         seq_token,
    input logic          [ CONTEXTS-1:0]                         pass_req,
    input logic          [ CONTEXTS-1:0]                         pass_grant,
    input token_t                                                src_token,
    input logic                                                  src_flags_clear,
    input ap_bank_t                                              src_flags_bank,
    input logic                                                  src_write_last,
    input logic                                                  src_window_valid,
    input logic          [FRAME_WINDOW_W-1:0]                    src_window,
    input logic                                                  scale_wr_valid,
    input token_t                                                bcast_token,
    input token_t                                                q_token,
    input token_t                                                si_rd_token,
    input token_t        [   NBANKS-1:0]                         sy_rd_token,
    input logic                                                  si_wr_valid,
    input logic          [    LANES-1:0][1:0][    SI_W-1:0]      si_wr_line,
    input logic          [    LANES-1:0][1:0][MIRROR_W-1:0]      mirror_line,
    input logic          [    LANES-1:0]                         lane_native,
    input logic          [    LANES-1:0]                         lane_reflected,
    input logic          [    LANES-1:0]                         lane_present,
    input logic          [    LANES-1:0]                         lane_diagonal,
    input logic          [    LANES-1:0]                         lane_present_im,
    input logic          [   NBANKS-1:0]                         rank1_active,
    input logic                                                  sy_wr_valid,
    input ap_bank_t                                              sy_wr_bank,
    input logic          [ CONTEXTS-1:0]                         c_valid,
    input logic          [ CONTEXTS-1:0]                         q_valid,
    input gamma_t        [ CONTEXTS-1:0]                         gamma_old,
    input logic          [ CONTEXTS-1:0]                         result_valid,
    input e_value_t      [ CONTEXTS-1:0]                         result_d,
    input g_value_t      [ CONTEXTS-1:0]                         result_g,
    input g_value_t      [ CONTEXTS-1:0][NBANKS_MAX-1:0]         result_g_all,
    input gamma_t        [ CONTEXTS-1:0]                         result_gamma,
    input logic          [ CONTEXTS-1:0]                         result_rejected,
    input logic          [ CONTEXTS-1:0]                         gamma_wr_valid,
    input logic          [ CONTEXTS-1:0][USER_W-1:0]             gamma_wr_user,
    input gamma_t        [ CONTEXTS-1:0]                         gamma_wr_data,
    input logic          [ CONTEXTS-1:0]                         rec_valid,
    input logic          [ CONTEXTS-1:0]                         rec_ready,
    input conv_record_t  [ CONTEXTS-1:0]                         rec,
    input logic                                                  chips_load,
    input sig_word_t                                             sig_rd_data,
    input logic          [ CONTEXTS-1:0][LANES-1:0][1:0]         col_code,
    input logic          [ CONTEXTS-1:0]                         datapath_saturated,
    input logic          [ CONTEXTS-1:0]                         result_saturated,
    input engine_stats_t [ CONTEXTS-1:0]                         engine_stats,
    input c_value_t                                              c_value,
    input logic                                                  q_saturated_first,
    input logic                                                  q_saturated_last,
    input logic                                                  src_saturated,
    input token_t                                                sum_token,
    input ap_bank_t                                              si_wr_bank,
    input logic          [   NBANKS-1:0]                         sy_mem_wr_valid,
    input logic          [   NBANKS-1:0][HALF-1:0]               si_written,
    input logic          [   NBANKS-1:0]                         si_flags_clear,
    input token_t                                                si_out_token,
    input logic          [   NBANKS-1:0][LANES-1:0][1:0][SY_W-1:0] sy_bank_word,
    input logic          [   NBANKS-1:0][LANES-1:0]              sy_bank_present,
    input logic          [    LANES-1:0][1:0][    SY_W-1:0]      sy_lane_word,
    input logic                                                  sig_rd_valid,
    input logic          [   USER_W-1:0]                         sig_rd_user,
    input logic          [ CONTEXTS-1:0][USER_W-1:0]             gamma_rd_user,
    input logic          [ CONTEXTS-1:0][USER_W-1:0]             next_user,
    input b_word_t       [   NBANKS-1:0][LANES-1:0]              col_b,
    input logic          [   NBANKS-1:0]                         bank_held,
    input ctx_t          [   NBANKS-1:0]                         bank_owner,
    input b_word_t                                               bcast_b_native,
    input b_word_t                                               bcast_b_reflected,
    input logic          [          1:0]                         bcast_code_native,
    input logic          [          1:0]                         bcast_code_reflected,
    input b_word_t                                               q_b_native,
    input b_word_t                                               q_b_reflected,
    input token_t                                                tree_token,
    input logic          [    LANES-1:0][1:0]                    tree_code
);

  // Failures seen here and in the per-context checkers, for testbenches that
  // count them
  int unsigned failures;
  int unsigned own_failures = 0;
  int unsigned context_failures[CONTEXTS];

  always_comb begin
    failures = own_failures;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      failures += context_failures[ctx];
    end
  end

  // Stage at which each mode uses each shared resource; NONE where it does not
  localparam int NONE = -1;

  typedef enum int {
    RES_MULTIPLIER,
    RES_TREE,
    RES_SCALAR,
    RES_SI_READ,
    RES_SI_WRITE,
    RES_SELECT,
    RES_Q_SELECT,
    RES_ROW_Y,
    RES_SIG_READ,
    RES_CHIPS,
    RES_COUNT
  } resource_e;

  function automatic int use_stage(resource_e resource, pass_mode_e mode, logic first,
                                   logic last);
    logic c_token;
    c_token = mode == PASS_FINAL && !first;
    unique case (resource)
      RES_MULTIPLIER: return (mode inside {PASS_FUSED, PASS_SY, PASS_BUILD, PASS_SCALE}) ?
          int'(ST_OPERAND) : NONE;
      RES_TREE: return (mode inside {PASS_FUSED, PASS_SY, PASS_FINAL}) ? int'(ST_TERM) : NONE;
      RES_SCALAR: return (mode == PASS_SY || c_token) ? int'(ST_SUM) : NONE;
      RES_SI_READ: begin
        if (mode == PASS_SCALE) return int'(ST_SY_READ);
        return (mode inside {PASS_FUSED, PASS_BUILD}) ? int'(ST_SI_READ) : NONE;
      end
      RES_SI_WRITE: return (mode inside {PASS_FUSED, PASS_BUILD}) ? int'(ST_TERM) : NONE;
      RES_SELECT: return (mode == PASS_FUSED) ? 0 : NONE;
      RES_Q_SELECT: return (mode == PASS_SY) ? int'(ST_SUM) - 1 : NONE;
      RES_ROW_Y: return (mode == PASS_BUILD) ? int'(ST_OPERAND) - 1 : NONE;
      RES_SIG_READ: return (mode == PASS_FINAL && last) ? int'(ST_TERM) : NONE;
      RES_CHIPS: return (mode == PASS_FINAL && last) ? int'(ST_CHIPS) : NONE;
      default: return NONE;
    endcase
  endfunction

  // One token on every shared resource a cycle, whatever the modes and
  // contexts of the tokens in flight
  always @(posedge clk) begin
    if (rst_n) begin
      for (int resource = 0; resource < int'(RES_COUNT); resource++) begin
        int users;
        users = 0;
        for (int stage = 0; stage <= int'(ST_SUM); stage++) begin
          if (tok[stage].valid && use_stage(resource_e'(resource), tok[stage].mode,
                                            tok[stage].first, tok[stage].last) == stage) begin
            users++;
          end
        end
        if (users > 1) begin
          own_failures++;
          $error("dmn_engine_context_checker: %0d tokens on resource %0d in one cycle", users,
                 resource);
        end
      end
    end
  end

  // The engine's own selects agree with the table
  si_read_one_token :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(tok[ST_SY_READ].valid && tok[ST_SY_READ].mode == PASS_SCALE && tok[ST_SI_READ].valid &&
      tok[ST_SI_READ].mode inside {PASS_FUSED, PASS_BUILD}))
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: scale and fused or build tokens meet at the Σ⁻¹ read");
  end

  scalar_input_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(c_valid | q_valid))
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: two scalar elements take inputs in one cycle");
  end

  // Passes: a source token never meets a sequencer token, one sequencer issues
  // at a time, and a grant goes to one requesting context
  logic [CONTEXTS-1:0] seq_valid;

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      seq_valid[ctx] = seq_token[ctx].valid;
    end
  end

  source_never_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) src_token.valid |-> seq_valid == '0)
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: source and sequencer tokens in one cycle");
  end

  passes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_valid))
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: two sequencers issue in one cycle");
  end

  grant_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(pass_grant) && ((pass_grant & ~pass_req) == '0))
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: grant %b for requests %b", pass_grant, pass_req);
  end

  // Turns: while two contexts wait, a context waiting behind a pass of the
  // other is granted before the other is granted again
  logic [CONTEXTS-1:0] passed_over_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (pass_grant[ctx] || !pass_req[ctx] || job_flush[ctx]) begin
          passed_over_q[ctx] <= 1'b0;
        end else if (pass_grant != '0) begin
          if (passed_over_q[ctx] && !src_window_valid) begin
            own_failures++;
            $error("dmn_engine_context_checker: context %0d passed over twice", ctx);
          end
          passed_over_q[ctx] <= 1'b1;
        end
      end
    end
  end

  // Wait bound: while no window is held, a context that keeps asking is
  // granted within one pass of the other, W + 1 <= HALF + 1 cycles
  int unsigned waited_q[CONTEXTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (waited_q[ctx]) begin
        waited_q[ctx] <= 0;
      end
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (pass_req[ctx] && !pass_grant[ctx] && !job_flush[ctx] && !src_window_valid) begin
          waited_q[ctx] <= waited_q[ctx] + 1;
        end else begin
          waited_q[ctx] <= 0;
        end
      end
    end
  end

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_wait
    grant_within_pass :
    assert property (@(posedge clk) disable iff (!rst_n) waited_q[ctx] <= HALF + 1)
    else begin
      own_failures++;
      $error("dmn_engine_context_checker: context %0d asked %0d cycles without a window or grant",
             ctx, waited_q[ctx]);
    end
  end

  // Context isolation. A shadow of the delay line follows each token from
  // its issue, where a sequencer's token belongs to that sequencer's context
  // and a source token to the context it names. Every write to a context's
  // Σ⁻¹ half, Σ_y set, written flags or scalar input must come from a token
  // of that context at the writing stage. The column registers are checked
  // against the tokens of their own stages in dmn_mac_column_checker, and
  // those tokens against this shadow here.
  logic                  entry_valid;
  ctx_t                  entry_ctx;
  ap_bank_t              entry_bank;
  pass_mode_e            entry_mode;
  logic       [ST_SUM:1] shadow_valid;
  ctx_t       [ST_SUM:1] shadow_ctx;
  ap_bank_t   [ST_SUM:1] shadow_bank;
  pass_mode_e [ST_SUM:1] shadow_mode;

  always_comb begin
    entry_valid = src_token.valid;
    entry_ctx   = src_token.ctx;
    entry_bank  = src_token.ap_bank;
    entry_mode  = src_token.mode;
    if (!src_token.valid) begin
      entry_mode = PASS_NONE;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (seq_token[ctx].valid) begin
          entry_valid = 1'b1;
          entry_ctx   = ctx_t'(ctx);
          entry_bank  = seq_token[ctx].ap_bank;
          entry_mode  = seq_token[ctx].mode;
        end
      end
    end
  end

  function automatic int unsigned ctx_index(ctx_t ctx);
    return (CONTEXTS > 1) ? int'(ctx) : 0;
  endfunction

  function automatic int unsigned bank_index(ap_bank_t bank);
    return (NBANKS > 1) ? int'(bank) : 0;
  endfunction

  function automatic logic flushed(ctx_t ctx);
    return (CONTEXTS > 1) ? job_flush[ctx] : job_flush[0];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      shadow_valid[1] <= entry_valid && !flushed(entry_ctx);
      for (int stage = 2; stage <= int'(ST_SUM); stage++) begin
        shadow_valid[stage] <= shadow_valid[stage-1] && !flushed(shadow_ctx[stage-1]);
      end
    end
  end

  always @(posedge clk) begin
    shadow_ctx[1]  <= entry_ctx;
    shadow_bank[1] <= entry_bank;
    shadow_mode[1] <= entry_mode;
    for (int stage = 2; stage <= int'(ST_SUM); stage++) begin
      shadow_ctx[stage]  <= shadow_ctx[stage-1];
      shadow_bank[stage] <= shadow_bank[stage-1];
      shadow_mode[stage] <= shadow_mode[stage-1];
    end
  end

  // Kept out of functions, because a function in an assertion reads the
  // module's variables unsampled, after the clock edge has moved them
  logic [  NBANKS-1:0] scale_at_term;
  logic [CONTEXTS-1:0] final_at_sum;
  logic [CONTEXTS-1:0] sy_at_sum;

  always_comb begin
    for (int bank = 0; bank < NBANKS; bank++) begin
      scale_at_term[bank] = shadow_valid[ST_TERM] && shadow_mode[ST_TERM] == PASS_SCALE &&
          bank_index(shadow_bank[ST_TERM]) == bank;
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      final_at_sum[ctx] = shadow_valid[ST_SUM] && shadow_mode[ST_SUM] == PASS_FINAL &&
          (CONTEXTS == 1 || shadow_ctx[ST_SUM] == ctx_t'(ctx));
      sy_at_sum[ctx] = shadow_valid[ST_SUM] && shadow_mode[ST_SUM] == PASS_SY &&
          (CONTEXTS == 1 || shadow_ctx[ST_SUM] == ctx_t'(ctx));
    end
  end

  logic line_follows;
  logic tree_follows;

  always_comb begin
    line_follows = 1'b1;
    for (int stage = 1; stage <= int'(ST_SUM); stage++) begin
      if (tok[stage].valid != shadow_valid[stage] ||
          (tok[stage].valid && (tok[stage].ctx != shadow_ctx[stage] ||
                                tok[stage].ap_bank != shadow_bank[stage] ||
                                tok[stage].mode != shadow_mode[stage]))) begin
        line_follows = 1'b0;
      end
    end
    tree_follows = sum_token.valid == (shadow_valid[ST_SUM] &&
                                       !(shadow_mode[ST_SUM] inside {PASS_BUILD, PASS_SCALE})) &&
        (!sum_token.valid || (sum_token.ctx == shadow_ctx[ST_SUM] &&
                              sum_token.ap_bank == shadow_bank[ST_SUM] &&
                              sum_token.mode == shadow_mode[ST_SUM]));
  end

  line_follows_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) line_follows)
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: a token of the delay line left its context, bank or mode");
  end

  tree_follows_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) tree_follows)
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: the row-sum token left its context, bank or mode");
  end

  si_write_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    si_wr_valid |-> shadow_valid[ST_TERM] && shadow_mode[ST_TERM] inside {PASS_FUSED, PASS_BUILD}
        && (NBANKS == 1 || si_wr_bank == shadow_bank[ST_TERM]))
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: Σ⁻¹ written for bank %0d by another token", si_wr_bank);
  end

  for (genvar bank = 0; bank < NBANKS; bank++) begin : g_bank_isolation
    sy_write_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      sy_mem_wr_valid[bank] |-> (sy_wr_valid && bank_index(sy_wr_bank) == bank) ||
          scale_at_term[bank])
    else begin
      own_failures++;
      $error("dmn_engine_context_checker: Σ_y of bank %0d written for another", bank);
    end

    flag_set_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((si_written[bank] & ~$past(si_written[bank])) != '0) |->
          $past(si_wr_valid && shadow_valid[ST_TERM] &&
                bank_index(shadow_bank[ST_TERM]) == bank && !si_flags_clear[bank]))
    else begin
      own_failures++;
      $error("dmn_engine_context_checker: Σ⁻¹ written flag of bank %0d set by another", bank);
    end

    // A Σ_y instance reads only for the Σ_y tokens of its own bank
    own_sy_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      sy_rd_token[bank].valid |-> tok[ST_SY_READ].valid &&
          bank_index(tok[ST_SY_READ].ap_bank) == bank)
    else begin
      own_failures++;
      $error("dmn_engine_context_checker: Σ_y of bank %0d read for another bank", bank);
    end
  end

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_isolation

    scalar_c_own_context :
    assert property (@(posedge clk) disable iff (!rst_n)
      c_valid[ctx] |-> final_at_sum[ctx])
    else begin
      own_failures++;
      $error("dmn_engine_context_checker: scalar element %0d took c of another context", ctx);
    end

    scalar_q_own_context :
    assert property (@(posedge clk) disable iff (!rst_n)
      q_valid[ctx] |-> sy_at_sum[ctx])
    else begin
      own_failures++;
      $error("dmn_engine_context_checker: scalar element %0d took q of another context", ctx);
    end

    // An empty-cluster user of a cell-free job is written γ̂ = 0 in sweep 1
    // with no scalar result. The per-context checker holds such a write to
    // sweep 1 and to a visit without passes.
    gamma_write_own_result :
    assert property (@(posedge clk) disable iff (!rst_n)
      gamma_wr_valid[ctx] |-> $past(result_valid[ctx]) ||
          (gamma_wr_data[ctx] == '0 && job_params[ctx].num_aps != '0))
    else begin
      own_failures++;
      $error("dmn_engine_context_checker: γ̂ of context %0d written with no result of its own",
             ctx);
    end
  end

  // Reads of each context's storage by the tokens in the shadow. A Σ⁻¹ read
  // belongs to a scale token at ST_SY_READ or to a fused or build token at
  // ST_SI_READ, and the output stage holds that token one cycle later.
  logic     si_read_scale;
  logic     si_read_line;
  ctx_t     si_read_ctx;
  ap_bank_t si_read_bank;
  logic     si_out_scale;
  logic     si_out_line;
  ctx_t     si_out_ctx;
  ap_bank_t si_out_bank;

  always_comb begin
    si_read_scale = shadow_valid[ST_SY_READ] && shadow_mode[ST_SY_READ] == PASS_SCALE;
    si_read_line = shadow_valid[ST_SI_READ] &&
        shadow_mode[ST_SI_READ] inside {PASS_FUSED, PASS_BUILD};
    si_read_ctx = si_read_scale ? shadow_ctx[ST_SY_READ] : shadow_ctx[ST_SI_READ];
    si_read_bank = si_read_scale ? shadow_bank[ST_SY_READ] : shadow_bank[ST_SI_READ];
    si_out_scale = shadow_valid[ST_SY_READ+1] && shadow_mode[ST_SY_READ+1] == PASS_SCALE;
    si_out_line = shadow_valid[ST_SI_READ+1] &&
        shadow_mode[ST_SI_READ+1] inside {PASS_FUSED, PASS_BUILD};
    si_out_ctx = si_out_scale ? shadow_ctx[ST_SY_READ+1] : shadow_ctx[ST_SI_READ+1];
    si_out_bank = si_out_scale ? shadow_bank[ST_SY_READ+1] : shadow_bank[ST_SI_READ+1];
  end

  si_read_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    si_rd_token.valid |-> (si_read_scale || si_read_line) &&
        (CONTEXTS == 1 || si_rd_token.ctx == si_read_ctx) &&
        (NBANKS == 1 || si_rd_token.ap_bank == si_read_bank))
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: Σ⁻¹ read for context %0d bank %0d by another token",
           si_rd_token.ctx, si_rd_token.ap_bank);
  end

  si_output_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    si_out_token.valid |-> (si_out_scale || si_out_line) &&
        (CONTEXTS == 1 || si_out_token.ctx == si_out_ctx) &&
        (NBANKS == 1 || si_out_token.ap_bank == si_out_bank))
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: Σ⁻¹ output stage holds a token of another context or bank");
  end

  // A lane present in a Σ_y token takes its word from its own bank's triangle
  logic sy_lanes_own;

  always_comb begin
    sy_lanes_own = 1'b1;
    if (shadow_valid[ST_OPERAND] && shadow_mode[ST_OPERAND] == PASS_SY) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (sy_bank_present[bank_index(shadow_bank[ST_OPERAND])][lane] &&
            sy_lane_word[lane] != sy_bank_word[bank_index(shadow_bank[ST_OPERAND])][lane]) begin
          sy_lanes_own = 1'b0;
        end
      end
    end
  end

  sy_lane_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n) sy_lanes_own)
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: a lane took a Σ_y word of another bank");
  end

  // The signature row of a final pass is that of the token's own user
  logic [USER_W-1:0] sig_user_expected;

  assign sig_user_expected = tok[ST_TERM].first ?
      gamma_rd_user[ctx_index(shadow_ctx[ST_TERM])] : next_user[ctx_index(shadow_ctx[ST_TERM])];

  sig_user_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_rd_valid |-> shadow_valid[ST_TERM] && sig_rd_user == sig_user_expected)
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: signature row %0d read for another context's user",
           sig_rd_user);
  end

  // Column registers selected for a token: b of its bank and chips of its
  // context at the row broadcast, b of its bank at the q stage, and the
  // tree's chips at the term stage
  b_word_t    row_b_native;
  b_word_t    row_b_reflected;
  logic [1:0] row_code_native;
  logic [1:0] row_code_reflected;
  b_word_t    q_row_b_native;
  b_word_t    q_row_b_reflected;

  always_comb begin
    int unsigned row;
    int unsigned q_row;
    row                = int'(bcast_token.wordline);
    q_row              = int'(q_token.wordline);
    row_b_native       = col_b[bank_index(entry_bank)][row];
    row_b_reflected    = col_b[bank_index(entry_bank)][LANES-1-row];
    row_code_native    = col_code[ctx_index(entry_ctx)][row];
    row_code_reflected = col_code[ctx_index(entry_ctx)][LANES-1-row];
    q_row_b_native     = col_b[bank_index(shadow_bank[ST_SUM-1])][q_row];
    q_row_b_reflected  = col_b[bank_index(shadow_bank[ST_SUM-1])][LANES-1-q_row];
  end

  row_select_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    bcast_token.valid |=>
        bcast_b_native == $past(row_b_native) && bcast_b_reflected == $past(row_b_reflected) &&
        bcast_code_native == $past(row_code_native) &&
        bcast_code_reflected == $past(row_code_reflected))
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: row broadcast took b of another bank or chips of another context");
  end

  q_select_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    (shadow_valid[ST_SUM-1] && shadow_mode[ST_SUM-1] == PASS_SY) |=>
        q_b_native == $past(q_row_b_native) && q_b_reflected == $past(q_row_b_reflected))
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: q select took b of another bank");
  end

  tree_code_own_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_token.valid |-> tree_code == col_code[ctx_index(shadow_ctx[ST_TERM])])
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: tree took chips of another context");
  end

  // Per-context views: the tokens, writes and results of one context only
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_context
    function automatic token_t own(token_t token);
      token_t view;
      view = token;
      view.valid = token.valid && token.ctx == ctx_t'(ctx);
      return view;
    endfunction

    token_t [ST_SUM:0] view_tok;
    logic              term_own;
    logic [NBANKS-1:0] banks_own;
    token_t            own_sy_rd_token;

    // Each context runs its job on the banks it holds
    always_comb begin
      for (int bank = 0; bank < NBANKS; bank++) begin
        banks_own[bank] = bank_held[bank] &&
            (CONTEXTS == 1 || bank_owner[bank] == ctx_t'(ctx));
      end
    end

    always_comb begin
      own_sy_rd_token = '0;
      for (int bank = 0; bank < NBANKS; bank++) begin
        if (sy_rd_token[bank].valid && banks_own[bank]) begin
          own_sy_rd_token = sy_rd_token[bank];
        end
      end
    end

    always_comb begin
      for (int stage = 0; stage <= int'(ST_SUM); stage++) begin
        view_tok[stage] = own(tok[stage]);
      end
    end

    assign term_own = tok[ST_TERM].valid && tok[ST_TERM].ctx == ctx_t'(ctx);
    assign context_failures[ctx] = u_checker.failures;

    dmn_engine_checker #(
        .ST_SUM    (ST_SUM),
        .ST_SI_READ(ST_SI_READ),
        .ST_TERM   (ST_TERM)
    ) u_checker (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_params        (job_params[ctx]),
      .engine_start      (engine_start[ctx]),
      .job_flush         (job_flush[ctx]),
      .engine_busy       (engine_busy[ctx]),
      .engine_done       (engine_done[ctx]),
      .tok               (view_tok),
      .seq_token         (seq_token[ctx]),
      .src_token         (own(src_token)),
      .src_flags_clear   (src_flags_clear && banks_own[bank_index(src_flags_bank)]),
      .src_write_last    (src_write_last && term_own),
      .scale_wr_valid    (scale_wr_valid && term_own),
      .bcast_token       (own(bcast_token)),
      .si_rd_token       (own(si_rd_token)),
      .sy_rd_token       (own_sy_rd_token),
      .si_wr_valid       (si_wr_valid && term_own),
      .si_wr_line        (si_wr_line),
      .mirror_line       (mirror_line),
      .lane_native       (lane_native),
      .lane_reflected    (lane_reflected),
      .lane_present      (lane_present),
      .lane_diagonal     (lane_diagonal),
      .lane_present_im   (lane_present_im),
      .rank1_active      (rank1_active & banks_own),
      .sy_wr_valid       (sy_wr_valid && banks_own[bank_index(sy_wr_bank)]),
      .c_valid           (c_valid[ctx]),
      .gamma_old         (gamma_old[ctx]),
      .result_valid      (result_valid[ctx]),
      .result_d          (result_d[ctx]),
      .result_g          (result_g[ctx]),
      .result_gamma      (result_gamma[ctx]),
      .result_rejected   (result_rejected[ctx]),
      .gamma_wr_valid    (gamma_wr_valid[ctx]),
      .gamma_wr_user     (gamma_wr_user[ctx]),
      .gamma_wr_data     (gamma_wr_data[ctx]),
      .rec_valid         (rec_valid[ctx]),
      .rec_ready         (rec_ready[ctx]),
      .rec               (rec[ctx]),
      .chips_load        (chips_load && tok[ST_CHIPS].ctx == ctx_t'(ctx)),
      .sig_rd_data       (sig_rd_data),
      .col_code          (col_code[ctx]),
      .datapath_saturated(datapath_saturated[ctx]),
      .result_saturated  (result_saturated[ctx]),
      .engine_stats      (engine_stats[ctx]),
      .c_value           (c_value),
      .scalar_q_saturated(ctx == 0 ? q_saturated_first : q_saturated_last),
      .src_saturated     (src_saturated)
    );
  end

  // Banks. A token enters only for a bank that its context holds, and a bank
  // that no context holds keeps its b registers and has no pending update.
  token_to_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_valid |-> bank_held[bank_index(entry_bank)] &&
        (CONTEXTS == 1 || bank_owner[bank_index(entry_bank)] == entry_ctx))
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: a token of context %0d entered for bank %0d, not held",
           entry_ctx, entry_bank);
  end

  for (genvar bank = 0; bank < NBANKS; bank++) begin : g_bank_quiet
    idle_bank_no_update :
    assert property (@(posedge clk) disable iff (!rst_n)
      rank1_active[bank] |-> bank_held[bank])
    else begin
      own_failures++;
      $error("dmn_engine_context_checker: bank %0d has a pending update but no job", bank);
    end

    idle_bank_b_still :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!bank_held[bank] && !$past(bank_held[bank])) |-> $stable(col_b[bank]))
    else begin
      own_failures++;
      $error("dmn_engine_context_checker: b of bank %0d moved while no job held it", bank);
    end
  end

  // Pending updates. Each fused pass of an update applies its bank's pending
  // update, and the result then gives every bank of the cluster its new one,
  // g of cluster position j for the bank of the j-th fused pass. The cluster
  // is taken from the fused passes seen here, not from the sequencer. A bank
  // outside the cluster keeps its update across users and sweeps until its
  // next fused pass. Every update must be applied exactly once before the
  // next result replaces it, a fused pass must find one unapplied update
  // exactly when its bank's rank-1 term is active, and a write-back goes to
  // the token's own bank.
  logic     [  NBANKS-1:0]             unapplied_q;
  ap_bank_t [CONTEXTS-1:0][NBANKS-1:0] cluster_bank_q;
  int unsigned                         cluster_count_q[CONTEXTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unapplied_q <= '0;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        cluster_count_q[ctx] <= 0;
      end
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (job_flush[ctx] || engine_start[ctx] || result_valid[ctx]) begin
          cluster_count_q[ctx] <= 0;
        end
      end
      if (shadow_valid[ST_TERM] && shadow_mode[ST_TERM] == PASS_FUSED && tok[ST_TERM].first) begin
        int unsigned ctx;
        ctx = ctx_index(shadow_ctx[ST_TERM]);
        if (cluster_count_q[ctx] < NBANKS) begin
          cluster_bank_q[ctx][cluster_count_q[ctx]] <= shadow_bank[ST_TERM];
        end
        cluster_count_q[ctx] <= cluster_count_q[ctx] + 1;
      end

      for (int bank = 0; bank < NBANKS; bank++) begin
        int unsigned owner;
        owner = ctx_index(bank_owner[bank]);
        if (job_flush[owner] || engine_start[owner]) begin
          unapplied_q[bank] <= 1'b0;
        end else begin
          if (shadow_valid[ST_TERM] && shadow_mode[ST_TERM] == PASS_FUSED &&
              tok[ST_TERM].first && bank_index(shadow_bank[ST_TERM]) == bank) begin
            if (rank1_active[bank] != unapplied_q[bank]) begin
              own_failures++;
              $error("dmn_engine_context_checker: fused pass on bank %0d with rank-1 %0d and %0d updates unapplied",
                     bank, rank1_active[bank], unapplied_q[bank]);
            end
            unapplied_q[bank] <= 1'b0;
          end
          if (result_valid[owner]) begin
            for (int position = 0; position < cluster_count_q[owner] && position < NBANKS;
                 position++) begin
              if (bank_index(cluster_bank_q[owner][position]) == bank) begin
                if (unapplied_q[bank]) begin
                  own_failures++;
                  $error("dmn_engine_context_checker: pending update of bank %0d replaced unapplied",
                         bank);
                end
                unapplied_q[bank] <= result_g_all[owner][position] != '0;
              end
            end
          end
        end
      end
    end
  end

  fused_write_own_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    (si_wr_valid && shadow_mode[ST_TERM] == PASS_FUSED) |->
        rank1_active[bank_index(si_wr_bank)] && si_wr_bank == tok[ST_TERM].ap_bank)
  else begin
    own_failures++;
    $error("dmn_engine_context_checker: fused write-back to bank %0d without its update",
           si_wr_bank);
  end

endmodule
