// Covariance builder proof harness: the source owns Σ_y only inside its fill
module dmn_cov_builder_formal
  import dmn_pkg::*;
#(
  parameter int unsigned ANTENNAS_MAX = 4
) (
  input logic        clk,
  input job_params_t job_params,
  input logic        fill_start,
  input logic        job_flush,
  input logic        sample_valid,
  input y_word_t     sample_word,
  input logic        sample_saturated,
  input logic        src_write_last,
  input logic        src_saturated
);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic [ROW_W-1:0]   row_q;
  logic               sample_antenna_end;
  token_t             src_token;
  y_line_t [1:0]      src_y_bank;
  logic               src_flags_clear;
  logic               fill_done;
  logic               fill_saturated;
  logic               busy;

  assign sample_antenna_end = L_W'(row_q) == job_params.sig_len - L_W'(1);

  dmn_cov_builder u_cov_builder (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_params        (job_params),
    .fill_start        (fill_start),
    .job_flush         (job_flush),
    .sample_valid      (sample_valid),
    .sample_row        (row_q),
    .sample_antenna_end(sample_antenna_end),
    .sample_word       (sample_word),
    .sample_saturated  (sample_saturated),
    .src_token         (src_token),
    .src_y_bank        (src_y_bank),
    .src_flags_clear   (src_flags_clear),
    .src_write_last    (src_write_last),
    .src_saturated     (src_saturated),
    .fill_done         (fill_done),
    .fill_saturated    (fill_saturated),
    .busy              (busy)
  );

  // Fill, samples and the engine's writes as the builder sees them
  logic           filling_q;
  logic [M_W-1:0] antennas_q;
  logic [1:0]     passes_owed_q;
  logic [M_W-1:0] build_writes_q;
  logic           scale_issued_q;
  logic           scale_written_q;
  logic           pass_last;
  job_params_t    params_q;

  assign pass_last = src_token.valid && src_token.last;

  always_ff @(posedge clk) begin
    params_q <= job_params;
    if (!rst_n || job_flush) begin
      filling_q <= 1'b0;
      row_q <= '0;
      passes_owed_q <= '0;
    end else if (fill_start) begin
      filling_q <= 1'b1;
      row_q <= '0;
      antennas_q <= '0;
      passes_owed_q <= '0;
      build_writes_q <= '0;
      scale_issued_q <= 1'b0;
      scale_written_q <= 1'b0;
    end else begin
      if (sample_valid) begin
        row_q <= sample_antenna_end ? '0 : row_q + 1'b1;
        if (sample_antenna_end) begin
          antennas_q <= antennas_q + 1'b1;
        end
      end
      passes_owed_q <= passes_owed_q + 2'(pass_last) - 2'(src_write_last);
      if (src_token.valid && src_token.first && (src_token.mode == PASS_SCALE)) begin
        scale_issued_q <= 1'b1;
      end
      if (src_write_last) begin
        if (scale_issued_q) begin
          scale_written_q <= 1'b1;
        end else begin
          build_writes_q <= build_writes_q + 1'b1;
        end
      end
      if (fill_done) begin
        filling_q <= 1'b0;
      end
    end
  end

  always_comb begin
    assume (job_params.sig_len != '0);
    assume (job_params.sig_len <= L_W'(LANES));
    assume (job_params.num_antennas != '0);
    assume (job_params.num_antennas <= M_W'(ANTENNAS_MAX));
    if (rst_n && filling_q) begin
      assume (job_params == params_q);
    end
    if (fill_start) begin
      assume (!filling_q && !busy && !job_flush);
    end
    if (sample_valid) begin
      assume (filling_q && (antennas_q < job_params.num_antennas) && !fill_start);
    end
    if (src_write_last) begin
      assume (passes_owed_q != '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      // Σ_y passes only inside the fill, one scale pass after the M builds
      if (src_token.valid) begin
        assert (filling_q);
      end
      if (src_token.valid && (src_token.mode == PASS_BUILD)) begin
        assert (!scale_issued_q);
      end
      if (src_token.valid && src_token.first && (src_token.mode == PASS_SCALE)) begin
        assert (!scale_issued_q);
        assert (build_writes_q == job_params.num_antennas);
      end
      if (src_flags_clear) begin
        assert (filling_q && !src_token.valid);
      end

      // The fill is done after the scale pass's last write, and then the
      // builder leaves Σ_y to the engine
      if (fill_done) begin
        assert (filling_q && scale_written_q);
      end
    end
  end

`ifdef COV_BUILDER_COVER
  // A fill of two antennas ends in this environment
  always_comb begin
    if (rst_n) begin
      cover (fill_done && (job_params.num_antennas == M_W'(2)));
    end
  end
`endif

endmodule
