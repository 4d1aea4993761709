// Covariance builder control of the sample top
//
// Samples land in one of two y banks, one antenna a bank, so the build pass
// of antenna m reads its bank while antenna m+1 fills the other. The cycle
// after an antenna's last sample lands we issue its BUILD pass, W tokens on
// consecutive cycles, and after the engine has written the last wordline of
// the M-th build pass we issue one SCALE pass. The fill is done when the
// scale pass's last Σ_y write is reported.
module dmn_cov_builder
  import dmn_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  job_params_t           job_params,
  input  logic                  fill_start,
  input  logic                  job_flush,
  input  logic                  sample_valid,
  input  logic      [ROW_W-1:0] sample_row,
  input  logic                  sample_antenna_end,
  input  y_word_t               sample_word,
  input  logic                  sample_saturated,
  output token_t                src_token,
  output y_line_t   [      1:0] src_y_bank,
  output logic                  src_flags_clear,
  input  logic                  src_write_last,
  input  logic                  src_saturated,
  output logic                  fill_done,
  output logic                  fill_saturated,
  output logic                  busy
);

  typedef enum logic [1:0] {
    BUILD_IDLE,
    BUILD_ANTENNAS,
    BUILD_SCALE
  } build_state_e;

  build_state_e            state_q;
  logic         [WL_W-1:0] last_wordline_q;
  logic         [ M_W-1:0] last_antenna_q;
  logic         [ M_W-1:0] builds_done_q;
  logic                    bank_fill_q;
  logic                    flags_clear_q;
  logic                    fill_done_q;
  logic                    saturated_q;
  y_line_t      [     1:0] y_bank_q;

  // Pass generator
  logic                    pass_active_q;
  pass_mode_e              pass_mode_q;
  logic         [WL_W-1:0] pass_wordline_q;
  logic                    pass_bank_q;
  token_t                  token_q;
  logic                    build_start;
  logic                    scale_start;
  logic                    pass_start;
  pass_mode_e              start_mode;
  logic                    start_bank;
  logic         [WL_W-1:0] next_wordline;
  logic                    last_build_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wordline_q <= '0;
      last_antenna_q  <= '0;
    end else if (fill_start) begin
      last_wordline_q <= (job_params.sig_len > L_W'(HALF)) ? WL_W'(HALF - 1)
                                                         : WL_W'(job_params.sig_len - L_W'(1));
      last_antenna_q <= job_params.num_antennas - M_W'(1);
    end
  end

  // y banks
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic write;

      assign write = sample_valid && (bank_fill_q == 1'(bank)) && (sample_row == ROW_W'(lane));

      always_ff @(posedge clk) begin
        if (write) begin
          y_bank_q[bank][lane] <= sample_word;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_fill_q <= 1'b0;
    end else if (fill_start) begin
      bank_fill_q <= 1'b0;
    end else if (sample_valid && sample_antenna_end) begin
      bank_fill_q <= !bank_fill_q;
    end
  end

  // Build and scale sequence
  assign last_build_write = (state_q == BUILD_ANTENNAS) && src_write_last
                         && (builds_done_q == last_antenna_q);
  assign build_start = (state_q == BUILD_ANTENNAS) && sample_valid && sample_antenna_end;
  assign scale_start = last_build_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= BUILD_IDLE;
      builds_done_q <= '0;
      fill_done_q   <= 1'b0;
    end else begin
      fill_done_q <= 1'b0;
      if (job_flush) begin
        state_q <= BUILD_IDLE;
      end else if (fill_start) begin
        state_q       <= BUILD_ANTENNAS;
        builds_done_q <= '0;
      end else begin
        unique case (state_q)
          BUILD_ANTENNAS: begin
            if (last_build_write) begin
              state_q <= BUILD_SCALE;
            end else if (src_write_last) begin
              builds_done_q <= builds_done_q + M_W'(1);
            end
          end
          BUILD_SCALE: begin
            if (src_write_last) begin
              state_q     <= BUILD_IDLE;
              fill_done_q <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Pass generator: a pass never starts while another is issuing, because
  // an antenna takes at least L beats and a pass W <= L tokens
  assign pass_start = (build_start || scale_start) && !job_flush;
  assign start_mode = scale_start ? PASS_SCALE : PASS_BUILD;
  assign start_bank = scale_start ? 1'b0 : bank_fill_q;
  assign next_wordline = pass_wordline_q + WL_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q   <= 1'b0;
      pass_mode_q     <= PASS_NONE;
      pass_wordline_q <= '0;
      pass_bank_q     <= 1'b0;
      token_q         <= '0;
    end else if (job_flush) begin
      pass_active_q <= 1'b0;
      token_q.valid <= 1'b0;
    end else if (pass_start) begin
      pass_active_q   <= (last_wordline_q != '0);
      pass_mode_q     <= start_mode;
      pass_wordline_q <= '0;
      pass_bank_q     <= start_bank;
      token_q <= wordline_token(start_mode, '0, last_wordline_q, job_params.sig_len, start_bank);
    end else if (pass_active_q) begin
      pass_active_q   <= (next_wordline != last_wordline_q);
      pass_wordline_q <= next_wordline;
      token_q <= wordline_token(pass_mode_q, next_wordline, last_wordline_q, job_params.sig_len,
                            pass_bank_q);
    end else begin
      token_q.valid <= 1'b0;
    end
  end

  // Written flags are cleared behind the fill start, long before the first
  // build token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_clear_q <= 1'b0;
    end else begin
      flags_clear_q <= fill_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q <= 1'b0;
    end else if (fill_start) begin
      saturated_q <= 1'b0;
    end else if (sample_saturated || src_saturated) begin
      saturated_q <= 1'b1;
    end
  end

  assign src_token       = token_q;
  assign src_y_bank      = y_bank_q;
  assign src_flags_clear = flags_clear_q;
  assign fill_done       = fill_done_q;
  assign fill_saturated  = saturated_q;
  assign busy            = (state_q != BUILD_IDLE) || token_q.valid || flags_clear_q || fill_done_q;

  logic job_params_unused;
  assign job_params_unused = ^job_params;

endmodule
