// Formal harness of context and bank isolation in the detection datapath
module dmn_engine_isolation_formal
  import dmn_pkg::*;
#(
  parameter  int unsigned ST_SY_READ = 2,
  parameter  int unsigned ST_OPERAND = 4,
  parameter  int unsigned ST_SI_READ = 6,
  parameter  int unsigned ST_COMBINE = 8,
  parameter  int unsigned ST_TERM    = 9,
  parameter  int unsigned ST_ACC     = 10,
  parameter  int unsigned ST_CHIPS   = 10,
  parameter  int unsigned ST_SUM     = 12,
  localparam int unsigned CONTEXTS   = 2,
  localparam int unsigned SI_ADDR_W  = $clog2(HALF * NBANKS),
  localparam int unsigned BANK_SEL_W = $clog2(NBANKS)
) (
  input logic                                        clk,
  input logic                                        rst_n,
  input job_params_t [CONTEXTS-1:0]                  job_params,
  input logic        [CONTEXTS-1:0]                  engine_start,
  input logic        [CONTEXTS-1:0]                  job_flush,
  input logic        [CONTEXTS-1:0]                  banks_held,
  input logic                                        si_ram_quiet,
  input logic        [NBANKS-1:0]                    sy_ram_quiet,
  input logic                                        sy_wr_valid,
  input ap_bank_t                                    sy_wr_bank,
  input logic        [WL_W-1:0]                      sy_wr_wordline,
  input sy_line_t                                    sy_wr_line,
  input token_t                                      src_token,
  input y_line_t     [1:0]                           src_y_bank,
  input logic                                        src_flags_clear,
  input ap_bank_t                                    src_flags_bank,
  input logic                                        src_window_valid,
  input logic        [FRAME_WINDOW_W-1:0]            src_window,
  input sig_word_t                                   sig_rd_data,
  input gamma_t      [CONTEXTS-1:0]                  gamma_rd_data,
  input logic        [CONTEXTS-1:0]                  rec_ready
);

  dmn_formal_start u_start (
    .clk  (clk),
    .rst_n(rst_n)
  );

  logic          [CONTEXTS-1:0]              engine_done;
  engine_stats_t [CONTEXTS-1:0]              engine_stats;
  logic          [CONTEXTS-1:0]              engine_busy;
  logic                                      engine_inflight;
  logic                                      src_write_last;
  logic                                      src_saturated;
  logic                                      sig_rd_valid;
  logic          [USER_W-1:0]                sig_rd_user;
  logic          [CONTEXTS-1:0]              gamma_rd_valid;
  logic          [CONTEXTS-1:0][USER_W-1:0]  gamma_rd_user;
  logic          [CONTEXTS-1:0]              gamma_wr_valid;
  logic          [CONTEXTS-1:0][USER_W-1:0]  gamma_wr_user;
  gamma_t        [CONTEXTS-1:0]              gamma_wr_data;
  logic          [CONTEXTS-1:0]              rec_valid;
  conv_record_t  [CONTEXTS-1:0]              rec;

  dmn_engine #(
      .CONTEXTS(CONTEXTS)
  ) u_engine (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_params      (job_params),
    .engine_start    (engine_start),
    .job_flush       (job_flush),
    .banks_held      (banks_held),
    .si_ram_quiet    (si_ram_quiet),
    .sy_ram_quiet    (sy_ram_quiet),
    .engine_done     (engine_done),
    .engine_stats    (engine_stats),
    .engine_busy     (engine_busy),
    .engine_inflight (engine_inflight),
    .sy_wr_valid     (sy_wr_valid),
    .sy_wr_bank      (sy_wr_bank),
    .sy_wr_wordline  (sy_wr_wordline),
    .sy_wr_line      (sy_wr_line),
    .src_token       (src_token),
    .src_y_bank      (src_y_bank),
    .src_flags_clear (src_flags_clear),
    .src_flags_bank  (src_flags_bank),
    .src_write_last  (src_write_last),
    .src_saturated   (src_saturated),
    .src_window_valid(src_window_valid),
    .src_window      (src_window),
    .beta_rd_valid   (),
    .beta_rd_user    (),
    .beta_rd_data    ('0),
    .sig_rd_valid    (sig_rd_valid),
    .sig_rd_user     (sig_rd_user),
    .sig_rd_data     (sig_rd_data),
    .gamma_rd_valid  (gamma_rd_valid),
    .gamma_rd_user   (gamma_rd_user),
    .gamma_rd_data   (gamma_rd_data),
    .gamma_wr_valid  (gamma_wr_valid),
    .gamma_wr_user   (gamma_wr_user),
    .gamma_wr_data   (gamma_wr_data),
    .rec_valid       (rec_valid),
    .rec_ready       (rec_ready),
    .rec             (rec)
  );

  // Environment
  //
  // One Σ_y source per variant, chosen once: the loader's writes in the
  // covariance variant, build and scale passes in the sample variant. The
  // source keeps its passes clear of the sequencers' tokens, as its window
  // to the arbiter promises.
  (* anyconst *) logic sample_variant;

  logic [CONTEXTS-1:0] seq_valid;

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      seq_valid[ctx] = u_engine.seq_token[ctx].valid;
    end
  end

  // Ordinary jobs only: the shadow below gives every sequencer token its
  // context's first bank. Cell-free clusters are checked in simulation by
  // the engine's bound checkers.
  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      assume (job_params[ctx].num_aps == '0);
      assume (job_params[ctx].first_bank == job_bank(ctx_t'(ctx), '0));
    end
  end

  always_comb begin
    if (sample_variant) begin
      assume (!sy_wr_valid);
    end else begin
      assume (!src_token.valid);
    end
    if (src_token.valid) begin
      assume (src_token.mode == PASS_BUILD || src_token.mode == PASS_SCALE);
      assume (seq_valid == '0);
    end
  end

  // Shadow of the delay line
  //
  // A sequencer's token belongs to that sequencer's context whatever its
  // context field says, and to the first bank of that context's job. A
  // source token belongs to the context and bank it names.
  logic       entry_valid;
  ctx_t       entry_ctx;
  ap_bank_t   entry_bank;
  pass_mode_e entry_mode;

  always_comb begin
    entry_valid = 1'b0;
    entry_ctx   = '0;
    entry_bank  = '0;
    entry_mode  = PASS_NONE;
    if (src_token.valid) begin
      entry_valid = 1'b1;
      entry_ctx   = src_token.ctx;
      entry_bank  = src_token.ap_bank;
      entry_mode  = src_token.mode;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (seq_valid[ctx]) begin
          entry_valid = 1'b1;
          entry_ctx   = ctx_t'(ctx);
          entry_bank  = job_params[ctx].first_bank;
          entry_mode  = u_engine.seq_token[ctx].mode;
        end
      end
    end
  end

  logic       [ST_SUM:0] shadow_valid;
  ctx_t       [ST_SUM:0] shadow_ctx;
  ap_bank_t   [ST_SUM:0] shadow_bank;
  pass_mode_e [ST_SUM:0] shadow_mode;

  assign shadow_valid[0] = entry_valid;
  assign shadow_ctx[0]   = entry_ctx;
  assign shadow_bank[0]  = entry_bank;
  assign shadow_mode[0]  = entry_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid[ST_SUM:1] <= '0;
    end else begin
      for (int stage = 1; stage <= ST_SUM; stage++) begin
        shadow_valid[stage] <= shadow_valid[stage-1] && !job_flush[shadow_ctx[stage-1]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = 1; stage <= ST_SUM; stage++) begin
      shadow_ctx[stage]  <= shadow_ctx[stage-1];
      shadow_bank[stage] <= shadow_bank[stage-1];
      shadow_mode[stage] <= shadow_mode[stage-1];
    end
  end

  function automatic logic shadow_at(int unsigned stage, int unsigned ctx, pass_mode_e mode);
    return shadow_valid[stage] && shadow_ctx[stage] == ctx_t'(ctx) && shadow_mode[stage] == mode;
  endfunction

  function automatic logic shadow_bank_at(int unsigned stage, int unsigned bank,
                                          pass_mode_e mode);
    return shadow_valid[stage] && shadow_bank[stage] == ap_bank_t'(bank) &&
        shadow_mode[stage] == mode;
  endfunction

  // Checks start one cycle after reset, so that every past value is known
  logic checking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Delay lines against the shadow: the engine's, and the adder tree's own,
  // which carries the tree's tokens from the term stage to the row sums
  localparam int unsigned TREE_STAGES = ST_SUM - ST_TERM;

  for (genvar stage = 1; stage <= ST_SUM; stage++) begin : g_stage
    token_t line_token;

    assign line_token = u_engine.tok[stage];

    always_comb begin
      if (rst_n) begin
        line_matches_shadow : assert (line_token.valid == shadow_valid[stage] &&
            (!line_token.valid || (line_token.ctx == shadow_ctx[stage] &&
                                   line_token.ap_bank == shadow_bank[stage] &&
                                   line_token.mode == shadow_mode[stage])));
      end
    end
  end

  for (genvar stage = 1; stage <= TREE_STAGES; stage++) begin : g_tree_stage
    token_t tree_token;
    logic   tree_mode;

    assign tree_token = u_engine.u_tree.token_q[stage-1];
    assign tree_mode = shadow_mode[ST_TERM+stage] != PASS_BUILD &&
        shadow_mode[ST_TERM+stage] != PASS_SCALE;

    always_comb begin
      if (rst_n) begin
        tree_matches_shadow : assert (
            tree_token.valid == (shadow_valid[ST_TERM+stage] && tree_mode) &&
            (!tree_token.valid || (tree_token.ctx == shadow_ctx[ST_TERM+stage] &&
                                   tree_token.ap_bank == shadow_bank[ST_TERM+stage] &&
                                   tree_token.mode == shadow_mode[ST_TERM+stage])));
      end
    end
  end

  // Writes of each bank's and each context's storage
  logic si_written_ok;
  logic [NBANKS-1:0] sy_written_by_scale;

  assign si_written_ok = (shadow_mode[ST_TERM] == PASS_FUSED ||
                          shadow_mode[ST_TERM] == PASS_BUILD) && shadow_valid[ST_TERM] &&
      u_engine.u_si_mem.wr_address[SI_ADDR_W-1-:BANK_SEL_W] == shadow_bank[ST_TERM];

  for (genvar bank = 0; bank < NBANKS; bank++) begin : g_bank
    logic sy_port_write;
    logic loader_write;

    assign sy_port_write = u_engine.g_sy_mem[bank].u_sy_mem.wr_valid;
    assign loader_write = sy_wr_valid && sy_wr_bank == ap_bank_t'(bank);
    assign sy_written_by_scale[bank] = shadow_bank_at(ST_TERM, bank, PASS_SCALE);

    // Σ⁻¹ written flags
    logic [HALF-1:0] flags_past_q;
    logic            flags_write_q;
    logic            flags_clear_q;

    always_ff @(posedge clk) begin
      flags_past_q  <= u_engine.u_si_mem.written_q[bank];
      flags_write_q <= u_engine.u_si_mem.wr_valid && shadow_valid[ST_TERM] &&
          shadow_bank[ST_TERM] == ap_bank_t'(bank);
      flags_clear_q <= u_engine.si_flags_clear[bank];
    end

    always_comb begin
      if (rst_n) begin
        if (sy_port_write) begin
          sy_write_own_bank : assert (loader_write || sy_written_by_scale[bank]);
        end
      end
      if (rst_n && checking_q) begin
        if ((u_engine.u_si_mem.written_q[bank] & ~flags_past_q) != '0) begin
          flag_set_own_bank : assert (flags_write_q && !flags_clear_q);
        end
      end
    end
  end

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    // γ̂ store: the context's own sequencer writes the result of its own
    // scalar element, which takes only the sum-stage tokens of the context
    logic result_q;

    always_ff @(posedge clk) begin
      result_q <= u_engine.result_valid[ctx];
    end

    always_comb begin
      if (rst_n) begin
        if (u_engine.c_valid[ctx]) begin
          scalar_c_own_context : assert (shadow_at(ST_SUM, ctx, PASS_FINAL));
        end
        if (u_engine.q_valid[ctx]) begin
          scalar_q_own_context : assert (shadow_at(ST_SUM, ctx, PASS_SY));
        end
      end
      if (rst_n && checking_q) begin
        if (gamma_wr_valid[ctx]) begin
          gamma_write_own_result : assert (result_q);
        end
      end
    end
  end

  always_comb begin
    if (rst_n && u_engine.u_si_mem.wr_valid) begin
      si_write_own_bank : assert (si_written_ok);
    end
  end

  // Column registers: chips of each context, and b, mirror accumulator and
  // row sum of each bank. Only the low bit of each part is watched. The data
  // path is free, so any write can change that bit, and the other bits then
  // drop out of the model.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
      logic [1:0] code_now;
      logic [1:0] code_past_q;
      logic       code_ok_q;

      assign code_now = u_engine.u_array.g_lane[lane].u_column.a_code_q[ctx];

      always_ff @(posedge clk) begin
        code_past_q <= code_now;
        code_ok_q   <= shadow_at(ST_CHIPS, ctx, PASS_FINAL);
      end

      always_comb begin
        if (rst_n && checking_q && code_now != code_past_q) begin
          code_own_context : assert (code_ok_q);
        end
      end
    end

    for (genvar bank = 0; bank < NBANKS; bank++) begin : g_bank
      logic [1:0] b_now;
      logic [1:0] acc_now;
      logic [1:0] rowsum_now;
      logic [1:0] b_past_q;
      logic [1:0] acc_past_q;
      logic [1:0] rowsum_past_q;
      logic       b_ok_q;
      logic       acc_ok_q;
      logic       rowsum_ok_q;

      assign b_now = {u_engine.u_array.g_lane[lane].u_column.b_q[bank].im[0],
                      u_engine.u_array.g_lane[lane].u_column.b_q[bank].re[0]};
      assign acc_now = {u_engine.u_array.g_lane[lane].u_column.acc_q[bank][1][0],
                        u_engine.u_array.g_lane[lane].u_column.acc_q[bank][0][0]};
      assign rowsum_now = {u_engine.u_array.g_lane[lane].u_column.rowsum_q[bank][1][0],
                           u_engine.u_array.g_lane[lane].u_column.rowsum_q[bank][0][0]};

      always_ff @(posedge clk) begin
        b_past_q      <= b_now;
        acc_past_q    <= acc_now;
        rowsum_past_q <= rowsum_now;
        b_ok_q        <= shadow_bank_at(ST_SUM, bank, PASS_FINAL);
        acc_ok_q      <= shadow_bank_at(ST_ACC, bank, PASS_FUSED);
        rowsum_ok_q   <= shadow_bank_at(ST_SUM, bank, PASS_FUSED);
      end

      always_comb begin
        if (rst_n && checking_q) begin
          if (b_now != b_past_q) begin
            b_own_bank : assert (b_ok_q);
          end
          if (acc_now != acc_past_q) begin
            acc_own_bank : assert (acc_ok_q);
          end
          if (rowsum_now != rowsum_past_q) begin
            rowsum_own_bank : assert (rowsum_ok_q);
          end
        end
      end
    end
  end

  // Reads of each bank's and each context's storage
  //
  // Σ⁻¹: the RAM address and the written flag follow the token at its read
  // stage, ST_SY_READ for a scale pass and ST_SI_READ otherwise, and the
  // output stage holds that token one cycle later.
  logic     si_read_scale;
  logic     si_read_line;
  ap_bank_t si_read_bank;
  logic     si_out_scale;
  logic     si_out_line;
  ctx_t     si_out_ctx;
  ap_bank_t si_out_bank;

  assign si_read_scale = shadow_valid[ST_SY_READ] && shadow_mode[ST_SY_READ] == PASS_SCALE;
  assign si_read_line = shadow_valid[ST_SI_READ] &&
      (shadow_mode[ST_SI_READ] == PASS_FUSED || shadow_mode[ST_SI_READ] == PASS_BUILD);
  assign si_read_bank = si_read_scale ? shadow_bank[ST_SY_READ] : shadow_bank[ST_SI_READ];
  assign si_out_scale = shadow_valid[ST_SY_READ+1] && shadow_mode[ST_SY_READ+1] == PASS_SCALE;
  assign si_out_line = shadow_valid[ST_SI_READ+1] &&
      (shadow_mode[ST_SI_READ+1] == PASS_FUSED || shadow_mode[ST_SI_READ+1] == PASS_BUILD);
  assign si_out_ctx = si_out_scale ? shadow_ctx[ST_SY_READ+1] : shadow_ctx[ST_SI_READ+1];
  assign si_out_bank = si_out_scale ? shadow_bank[ST_SY_READ+1] : shadow_bank[ST_SI_READ+1];

  always_comb begin
    if (rst_n && u_engine.u_si_mem.rd_token.valid) begin
      si_read_own_bank : assert ((si_read_scale || si_read_line) &&
          u_engine.u_si_mem.rd_address[SI_ADDR_W-1-:BANK_SEL_W] == si_read_bank &&
          u_engine.u_si_mem.rd_from_ram ==
              u_engine.u_si_mem.written_q[si_read_bank][u_engine.u_si_mem.rd_token.wordline]);
    end
    if (rst_n && u_engine.u_si_mem.token_q.valid) begin
      si_output_own_bank : assert ((si_out_scale || si_out_line) &&
          u_engine.u_si_mem.token_q.ctx == si_out_ctx &&
          u_engine.u_si_mem.token_q.ap_bank == si_out_bank);
    end
  end

  // Σ_y: each triangle reads only for the Σ_y tokens of its own bank, and a
  // lane present in the token takes its word from that bank's triangle
  logic sy_operand;

  assign sy_operand = shadow_valid[ST_OPERAND] && shadow_mode[ST_OPERAND] == PASS_SY;

  for (genvar bank = 0; bank < NBANKS; bank++) begin : g_sy_read
    always_comb begin
      if (rst_n && u_engine.g_sy_mem[bank].sy_rd_valid) begin
        sy_read_own_bank : assert (shadow_bank_at(ST_SY_READ, bank, PASS_SY));
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sy_lane
    always_comb begin
      if (rst_n && sy_operand && u_engine.sy_bank_present[shadow_bank[ST_OPERAND]][lane]) begin
        sy_lane_own_bank : assert (
            u_engine.g_sy_select.g_lane[lane].sy_select == shadow_bank[ST_OPERAND]);
      end
    end
  end

  // Signature row: the user number comes from the token's own sequencer
  always_comb begin
    if (rst_n && sig_rd_valid) begin
      sig_user_own_context : assert (shadow_valid[ST_TERM] && sig_rd_user ==
          (u_engine.tok[ST_TERM].first ? gamma_rd_user[shadow_ctx[ST_TERM]] :
                                         u_engine.next_user[shadow_ctx[ST_TERM]]));
    end
  end

  // Column registers read by a token: the b and chip selects of the row
  // broadcast at issue and at the q stage, the lanes' b at the operand and
  // combine stages, the tree's chips at the term stage, and the columns'
  // own sums. As for the writes, the low bit stands for the word.
  logic [  NBANKS-1:0][LANES-1:0][1:0] b_low;
  logic [CONTEXTS-1:0][LANES-1:0][1:0] code;

  always_comb begin
    for (int bank = 0; bank < NBANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        b_low[bank][lane] = {u_engine.col_b[bank][lane].im[0], u_engine.col_b[bank][lane].re[0]};
      end
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        code[ctx][lane] = u_engine.col_code[ctx][lane];
      end
    end
  end

  logic            fused_select;
  logic            q_select;
  logic [WL_W-1:0] fused_wordline;
  logic [WL_W-1:0] q_wordline;
  logic            fused_select_q;
  logic            q_select_q;
  logic [1:0]      b_native_q;
  logic [1:0]      b_reflected_q;
  logic [1:0]      code_native_q;
  logic [1:0]      code_reflected_q;
  logic [1:0]      q_b_native_q;
  logic [1:0]      q_b_reflected_q;

  assign fused_select = entry_valid && entry_mode == PASS_FUSED;
  assign q_select = shadow_valid[ST_SUM-1] && shadow_mode[ST_SUM-1] == PASS_SY;
  assign fused_wordline = u_engine.bcast_token.wordline;
  assign q_wordline = u_engine.q_token.wordline;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fused_select_q <= 1'b0;
      q_select_q     <= 1'b0;
    end else begin
      fused_select_q <= fused_select;
      q_select_q     <= q_select;
    end
  end

  always_ff @(posedge clk) begin
    b_native_q       <= b_low[entry_bank][fused_wordline];
    b_reflected_q    <= b_low[entry_bank][LANES - 1 - fused_wordline];
    code_native_q    <= code[entry_ctx][fused_wordline];
    code_reflected_q <= code[entry_ctx][LANES - 1 - fused_wordline];
    q_b_native_q     <= b_low[shadow_bank[ST_SUM-1]][q_wordline];
    q_b_reflected_q  <= b_low[shadow_bank[ST_SUM-1]][LANES - 1 - q_wordline];
  end

  always_comb begin
    if (rst_n && checking_q && fused_select_q) begin
      row_select_own_context : assert (
          {u_engine.u_row_bcast.b_native_q.im[0], u_engine.u_row_bcast.b_native_q.re[0]} ==
              b_native_q &&
          {u_engine.u_row_bcast.b_reflected_q.im[0], u_engine.u_row_bcast.b_reflected_q.re[0]} ==
              b_reflected_q &&
          u_engine.u_row_bcast.code_native_q[0] == code_native_q &&
          u_engine.u_row_bcast.code_reflected_q[0] == code_reflected_q);
    end
    if (rst_n && checking_q && q_select_q) begin
      q_select_own_bank : assert (
          {u_engine.u_row_bcast.q_b_native_q.im[0], u_engine.u_row_bcast.q_b_native_q.re[0]} ==
              q_b_native_q &&
          {u_engine.u_row_bcast.q_b_reflected_q.im[0],
           u_engine.u_row_bcast.q_b_reflected_q.re[0]} == q_b_reflected_q);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_read
    localparam int unsigned PARTNER = LANES - 1 - lane;

    logic [1:0] op_own_b;
    logic [1:0] op_partner_b;
    logic [1:0] comb_own_b;
    logic [1:0] acc_held;
    logic [1:0] final_acc;
    logic [1:0] final_rowsum;

    assign op_own_b = {u_engine.u_array.g_lane[lane].u_lane.op_own_b.im[0],
                       u_engine.u_array.g_lane[lane].u_lane.op_own_b.re[0]};
    assign op_partner_b = {u_engine.u_array.g_lane[lane].u_lane.op_partner_b.im[0],
                           u_engine.u_array.g_lane[lane].u_lane.op_partner_b.re[0]};
    assign comb_own_b = {u_engine.u_array.g_lane[lane].u_lane.comb_own_b.im[0],
                         u_engine.u_array.g_lane[lane].u_lane.comb_own_b.re[0]};
    assign acc_held = {u_engine.u_array.g_lane[lane].u_column.acc_held[1][0],
                       u_engine.u_array.g_lane[lane].u_column.acc_held[0][0]};
    assign final_acc = {u_engine.u_array.g_lane[lane].u_column.final_acc[1][0],
                        u_engine.u_array.g_lane[lane].u_column.final_acc[0][0]};
    assign final_rowsum = {u_engine.u_array.g_lane[lane].u_column.final_rowsum[1][0],
                           u_engine.u_array.g_lane[lane].u_column.final_rowsum[0][0]};

    always_comb begin
      if (rst_n && shadow_valid[ST_OPERAND]) begin
        operand_b_own_bank : assert (op_own_b == b_low[shadow_bank[ST_OPERAND]][lane] &&
                                     op_partner_b == b_low[shadow_bank[ST_OPERAND]][PARTNER]);
      end
      if (rst_n && shadow_valid[ST_COMBINE]) begin
        combine_b_own_bank : assert (comb_own_b == b_low[shadow_bank[ST_COMBINE]][lane]);
      end
      if (rst_n && u_engine.tree_token.valid) begin
        tree_code_own_context : assert (u_engine.u_tree.token_code[lane] ==
                                        code[shadow_ctx[ST_TERM]][lane]);
      end
      if (rst_n && shadow_valid[ST_ACC]) begin
        acc_read_own_bank : assert (acc_held ==
            {u_engine.u_array.g_lane[lane].u_column.acc_q[shadow_bank[ST_ACC]][1][0],
             u_engine.u_array.g_lane[lane].u_column.acc_q[shadow_bank[ST_ACC]][0][0]});
      end
      if (rst_n && shadow_valid[ST_SUM] && shadow_mode[ST_SUM] != PASS_BUILD &&
          shadow_mode[ST_SUM] != PASS_SCALE) begin
        sum_read_own_bank : assert (final_acc ==
            {u_engine.u_array.g_lane[lane].u_column.acc_q[shadow_bank[ST_SUM]][1][0],
             u_engine.u_array.g_lane[lane].u_column.acc_q[shadow_bank[ST_SUM]][0][0]} &&
            final_rowsum ==
            {u_engine.u_array.g_lane[lane].u_column.rowsum_q[shadow_bank[ST_SUM]][1][0],
             u_engine.u_array.g_lane[lane].u_column.rowsum_q[shadow_bank[ST_SUM]][0][0]});
      end
    end
  end

  // Reachability of every checked write and read, for each bank and context
  for (genvar bank = 0; bank < NBANKS; bank++) begin : g_cover_bank
    logic si_written;
    logic si_read;
    logic b_written;
    logic acc_written;
    logic rowsum_written;

    assign si_written = u_engine.u_si_mem.wr_valid &&
        u_engine.u_si_mem.wr_address[SI_ADDR_W-1-:BANK_SEL_W] == BANK_SEL_W'(bank);
    assign si_read = u_engine.u_si_mem.rd_from_ram &&
        u_engine.u_si_mem.rd_address[SI_ADDR_W-1-:BANK_SEL_W] == BANK_SEL_W'(bank);
    assign b_written = g_lane[0].g_bank[bank].b_now != g_lane[0].g_bank[bank].b_past_q;
    assign acc_written = g_lane[0].g_bank[bank].acc_now != g_lane[0].g_bank[bank].acc_past_q;
    assign rowsum_written =
        g_lane[0].g_bank[bank].rowsum_now != g_lane[0].g_bank[bank].rowsum_past_q;

    always_comb begin
      if (rst_n && checking_q) begin
        cover_si_write : cover (si_written);
        cover_sy_load : cover (g_bank[bank].sy_port_write && g_bank[bank].loader_write);
        cover_sy_scale : cover (g_bank[bank].sy_port_write && sy_written_by_scale[bank]);
        // only the first banks of the two contexts take sequencer passes here
        if (bank == 0 || bank == NBANKS - 1) begin
          cover_b_write : cover (b_written);
          cover_acc_write : cover (acc_written);
          cover_rowsum_write : cover (rowsum_written);
          cover_sy_read : cover (u_engine.g_sy_mem[bank].sy_rd_valid);
          cover_row_select : cover (fused_select_q && shadow_bank[1] == ap_bank_t'(bank));
          cover_q_select : cover (q_select_q && shadow_bank[ST_SUM] == ap_bank_t'(bank));
        end
        cover_si_read : cover (si_read);
      end
    end
  end

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_cover
    logic code_written;

    assign code_written = g_lane[0].g_ctx[ctx].code_now != g_lane[0].g_ctx[ctx].code_past_q;

    always_comb begin
      if (rst_n && checking_q) begin
        cover_gamma_write : cover (gamma_wr_valid[ctx]);
        cover_code_write : cover (code_written);
        cover_signature_read : cover (sig_rd_valid && shadow_ctx[ST_TERM] == ctx_t'(ctx));
      end
    end
  end

endmodule
