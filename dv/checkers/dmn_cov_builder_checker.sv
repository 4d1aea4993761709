// Covariance builder rules: y bank reuse, pass timing and token order
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dmn_cov_builder_checker
  import dmn_pkg::*;
(
  input logic             clk,
  input logic             rst_n,
  input job_params_t      job_params,
  input logic             fill_start,
  input logic             job_flush,
  input logic             sample_valid,
  input logic [ROW_W-1:0] sample_row,
  input logic             sample_antenna_end,
  input logic             bank_fill,
  input token_t           src_token,
  input logic             src_flags_clear,
  input logic             src_write_last,
  input logic             fill_done
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  longint      cycle = 0;
  longint      pass_start_q[2];
  logic [1:0]  pass_seen_q;
  logic [1:0]  pending_q;
  logic        filling_q;
  logic        in_pass_q;
  int unsigned wordline_q;
  int unsigned build_writes_q;
  logic        scale_issued_q;
  logic        scale_written_q;
  logic        antenna_landed_q;
  logic        antenna_bank_q;

  int unsigned rows;
  int unsigned wordlines;
  int unsigned position;
  token_t      expected;

  assign rows = int'(job_params.sig_len);
  assign wordlines = (rows < HALF) ? rows : HALF;
  assign position = in_pass_q ? wordline_q : 0;

  always_comb begin
    expected                   = src_token;
    expected.wordline          = WL_W'(position);
    expected.row_native        = ROW_W'(position);
    expected.row_reflected     = ROW_W'(LANES - 1 - position);
    expected.native_present    = position < rows;
    expected.reflected_present = (LANES - 1 - position) < rows;
    expected.first             = (position == 0);
    expected.last              = (position == wordlines - 1);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_start_q     <= '{-1, -1};
      pass_seen_q      <= '0;
      pending_q        <= '0;
      filling_q        <= 1'b0;
      in_pass_q        <= 1'b0;
      wordline_q       <= 0;
      build_writes_q   <= 0;
      scale_issued_q   <= 1'b0;
      scale_written_q  <= 1'b0;
      antenna_landed_q <= 1'b0;
      antenna_bank_q   <= 1'b0;
    end else if (job_flush) begin
      filling_q        <= 1'b0;
      in_pass_q        <= 1'b0;
      antenna_landed_q <= 1'b0;
    end else if (fill_start) begin
      pass_seen_q      <= '0;
      pending_q        <= '0;
      filling_q        <= 1'b1;
      in_pass_q        <= 1'b0;
      build_writes_q   <= 0;
      scale_issued_q   <= 1'b0;
      scale_written_q  <= 1'b0;
      antenna_landed_q <= 1'b0;
    end else begin
      antenna_landed_q <= sample_valid && sample_antenna_end;
      antenna_bank_q   <= bank_fill;
      if (sample_valid && sample_antenna_end) begin
        pending_q[bank_fill] <= 1'b1;
      end
      if (src_token.valid) begin
        in_pass_q  <= !src_token.last;
        wordline_q <= wordline_q + 1;
        if (src_token.first) begin
          wordline_q <= 1;
          if (src_token.mode == PASS_BUILD) begin
            pass_start_q[src_token.bank] <= cycle;
            pass_seen_q[src_token.bank]  <= 1'b1;
            pending_q[src_token.bank]    <= 1'b0;
          end else begin
            scale_issued_q <= 1'b1;
          end
        end
      end
      if (src_write_last) begin
        if (scale_issued_q) begin
          scale_written_q <= 1'b1;
        end else begin
          build_writes_q <= build_writes_q + 1;
        end
      end
      if (fill_done) begin
        filling_q <= 1'b0;
      end
    end
  end

  // Proved on the builder in dv/formal, with token_order and done_after_scale
  flags_clear_in_fill: assert property (@(posedge clk) disable iff (!rst_n)
    src_flags_clear |-> filling_q && !src_token.valid)
    else begin
      failures++;
      $error("dmn_cov_builder_checker: Σ⁻¹ flags cleared outside the fill or during a pass");
    end

  // Sample r of a bank stays until L + r cycles after the first token of
  // the pass that reads it, and no antenna lands on a bank whose pass has
  // not started
  bank_write_after_read: assert property (@(posedge clk) disable iff (!rst_n)
    sample_valid && pass_seen_q[bank_fill]
    |-> cycle >= pass_start_q[bank_fill] + longint'(rows) + longint'(sample_row))
    else begin
      failures++;
      $error("dmn_cov_builder_checker: bank %0d row %0d written %0d cycles after its pass",
             bank_fill, sample_row, cycle - pass_start_q[bank_fill]);
    end

  bank_write_before_pass: assert property (@(posedge clk) disable iff (!rst_n)
    sample_valid |-> !pending_q[bank_fill])
    else begin
      failures++;
      $error("dmn_cov_builder_checker: bank %0d written before its pass started", bank_fill);
    end

  // The build pass follows the antenna's last sample by one cycle
  pass_after_antenna: assert property (@(posedge clk) disable iff (!rst_n)
    antenna_landed_q && !job_flush |-> src_token.valid && src_token.first
                                       && (src_token.mode == PASS_BUILD)
                                       && (src_token.bank == antenna_bank_q))
    else begin
      failures++;
      $error("dmn_cov_builder_checker: no build pass the cycle after the antenna landed");
    end

  // Tokens: W on consecutive cycles, fields as the sequencer's own
  token_order: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid |-> (src_token == expected) && filling_q)
    else begin
      failures++;
      $error("dmn_cov_builder_checker: token %p, expected %p in pass %0d", src_token, expected,
             in_pass_q);
    end

  token_run: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid && !src_token.last && !job_flush |=> src_token.valid || job_flush)
    else begin
      failures++;
      $error("dmn_cov_builder_checker: pass interrupted");
    end

  token_modes: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid |-> (src_token.mode == PASS_BUILD) || (src_token.mode == PASS_SCALE))
    else begin
      failures++;
      $error("dmn_cov_builder_checker: token mode %0d", src_token.mode);
    end

  // One scale pass after M build writes, and the fill is done after its write
  scale_after_builds: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid && src_token.first && (src_token.mode == PASS_SCALE)
    |-> !scale_issued_q && (build_writes_q == int'(job_params.num_antennas)))
    else begin
      failures++;
      $error("dmn_cov_builder_checker: scale pass after %0d build writes", build_writes_q);
    end

  build_after_scale: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid && (src_token.mode == PASS_BUILD) |-> !scale_issued_q)
    else begin
      failures++;
      $error("dmn_cov_builder_checker: build pass after the scale pass");
    end

  done_after_scale: assert property (@(posedge clk) disable iff (!rst_n)
    fill_done |-> scale_written_q && filling_q)
    else begin
      failures++;
      $error("dmn_cov_builder_checker: fill done before the scale pass's last write");
    end

endmodule
