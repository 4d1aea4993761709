// Formal harness of dmn_stream_rx: ready in reset, the owed-frame count and
// the beats a job takes
module dmn_stream_rx_formal
  import dmn_pkg::*;
#(
  localparam int unsigned OWED_W = RING_IDX_W,
  localparam int unsigned FRAME_W = L_W + M_W
) (
  input logic                clk,
  input logic                rst_n,
  input logic                stream_enable,
  input job_params_t         job_params,
  input logic                fill_start,
  input logic                job_flush,
  input logic                job_end,
  input logic                smp_tvalid,
  input logic [STREAM_W-1:0] smp_tdata,
  input logic                smp_tlast
);

  logic            smp_tready;
  logic            sample_valid;
  logic [ROW_W-1:0] sample_row;
  logic            sample_antenna_end;
  y_word_t         sample_word;
  logic            sample_saturated;
  logic            fill_error;
  logic            busy;

  dmn_stream_rx u_rx (
    .clk                (clk),
    .rst_n              (rst_n),
    .stream_enable      (stream_enable),
    .job_params         (job_params),
    .fill_start         (fill_start),
    .job_flush          (job_flush),
    .job_end            (job_end),
    .smp_tvalid         (smp_tvalid),
    .smp_tready         (smp_tready),
    .smp_tdata          (smp_tdata),
    .smp_tlast          (smp_tlast),
    .sample_valid       (sample_valid),
    .sample_row         (sample_row),
    .sample_antenna_end (sample_antenna_end),
    .sample_word        (sample_word),
    .sample_saturated   (sample_saturated),
    .fill_error         (fill_error),
    .busy               (busy)
  );

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // Job control starts a fill only with checked parameters, and never ends
  // a job in the cycle its fill starts
  always_comb begin
    if (fill_start) begin
      assume ((job_params.sig_len >= L_W'(1)) && (job_params.sig_len <= L_W'(L_MAX)));
      assume ((job_params.num_antennas >= M_W'(1))
              && (job_params.num_antennas <= M_W'(M_MAX)));
    end
  end

  // Our account of the fill and of the owed frames, from the ports
  logic               tlast_taken_q;
  logic               owed_add;
  logic               owed_drop;
  logic [OWED_W-1:0]  owed_q;

  logic               accept;
  logic               take;
  logic               fill_q;
  logic [L_W-1:0]     length_q;
  logic [M_W-1:0]     antennas_q;
  logic [FRAME_W-1:0] taken_q;

  logic [FRAME_W-1:0] frame_beats;

  assign frame_beats = FRAME_W'(length_q) * FRAME_W'(antennas_q);
  assign accept = smp_tvalid && smp_tready;
  assign take   = accept && stream_enable && (owed_q == '0) && fill_q;

  // The shape resets to one row of one antenna, as the front end's does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q     <= 1'b0;
      length_q   <= L_W'(1);
      antennas_q <= M_W'(1);
      taken_q    <= '0;
    end else begin
      if (fill_start) begin
        length_q   <= job_params.sig_len;
        antennas_q <= job_params.num_antennas;
        taken_q    <= '0;
      end else if (take) begin
        taken_q <= taken_q + 1'b1;
      end

      if (job_flush) begin
        fill_q <= 1'b0;
      end else if (fill_start) begin
        fill_q <= stream_enable;
      end else if (take && (smp_tlast || (taken_q + 1'b1 == frame_beats))) begin
        fill_q <= 1'b0;
      end
    end
  end

  // One owed frame for every job that ends before its tlast, one less for
  // every tlast dropped while any is owed, held at the maximum
  assign owed_add  = job_end && !tlast_taken_q;
  assign owed_drop = accept && stream_enable && (owed_q != '0) && smp_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlast_taken_q <= 1'b0;
      owed_q        <= '0;
    end else begin
      if (job_end || fill_start) begin
        tlast_taken_q <= fill_start && !stream_enable;
      end else if (take && smp_tlast) begin
        tlast_taken_q <= 1'b1;
      end

      if (!stream_enable) begin
        owed_q <= '0;
      end else if (owed_add && !owed_drop && (owed_q != '1)) begin
        owed_q <= owed_q + 1'b1;
      end else if (owed_drop && !owed_add) begin
        owed_q <= owed_q - 1'b1;
      end
    end
  end

  // Properties
  always_comb begin
    if (!rst_n) begin
      ready_in_reset : assert (!smp_tready);
    end else begin
      ready_rules : assert (smp_tready == (!stream_enable || (owed_q != '0) || fill_q));
      owed_count : assert (u_rx.owed_q == owed_q);
      tlast_follows : assert (u_rx.tlast_taken_q == tlast_taken_q);
      fill_follows : assert (u_rx.fill_q == fill_q);
      beats_bounded : assert (taken_q <= frame_beats);
      shape_legal : assert ((length_q >= L_W'(1)) && (length_q <= L_W'(L_MAX))
                            && (antennas_q >= M_W'(1)) && (antennas_q <= M_W'(M_MAX)));
      shape_kept : assert ((L_W'(u_rx.last_row_q) + 1'b1 == length_q)
                           && (u_rx.last_antenna_q + 1'b1 == antennas_q));
      if (fill_q) begin
        beats_at_position : assert (taken_q == FRAME_W'(u_rx.antenna_q) * FRAME_W'(length_q)
                                               + FRAME_W'(u_rx.row_q));
        row_inside : assert (L_W'(u_rx.row_q) < length_q);
        antenna_inside : assert (u_rx.antenna_q < antennas_q);
      end
    end
  end

endmodule
