// Stream front end rules: ready, owed frames and no beat lost while a job fills
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dmn_stream_rx_checker
  import dmn_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        stream_enable,
  input job_params_t job_params,
  input logic        fill_start,
  input logic        job_flush,
  input logic        job_end,
  input logic        smp_tvalid,
  input logic        smp_tready,
  input logic        smp_tlast,
  input logic        sample_valid,
  input logic        sample_antenna_end,
  input logic        fill_error,
  input logic [RING_IDX_W-1:0] owed
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // Our own account of the owed frames and of the fill, by beat count
  int unsigned owed_q;
  logic        fill_q;
  int unsigned beat_q;
  int unsigned frame_beats_q;
  int unsigned rows_q;
  logic        tlast_taken_q;
  logic        take_q;
  logic        take_bad_q;
  logic        take_row_end_q;

  logic        accept;
  logic        take;
  logic        drop_last;
  logic        ready_expected;
  logic        frame_last;

  assign accept         = smp_tvalid && smp_tready;
  assign ready_expected = !stream_enable || (owed_q != 0) || fill_q;
  assign take           = accept && stream_enable && (owed_q == 0) && fill_q;
  assign drop_last      = accept && stream_enable && (owed_q != 0) && smp_tlast;
  assign frame_last     = (beat_q + 1 == frame_beats_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q         <= 0;
      fill_q         <= 1'b0;
      beat_q         <= 0;
      frame_beats_q  <= 0;
      rows_q         <= 0;
      tlast_taken_q  <= 1'b0;
      take_q         <= 1'b0;
      take_bad_q     <= 1'b0;
      take_row_end_q <= 1'b0;
    end else begin
      if (!stream_enable) begin
        owed_q <= 0;
      end else begin
        owed_q <= owed_q + ((job_end && !tlast_taken_q) ? 1 : 0) - (drop_last ? 1 : 0);
      end

      if (job_flush) begin
        fill_q <= 1'b0;
      end else if (fill_start) begin
        fill_q        <= stream_enable;
        beat_q        <= 0;
        rows_q        <= int'(job_params.sig_len);
        frame_beats_q <= int'(job_params.sig_len) * int'(job_params.num_antennas);
      end else if (take) begin
        beat_q <= beat_q + 1;
        if (smp_tlast || frame_last) begin
          fill_q <= 1'b0;
        end
      end

      if (job_end || fill_start) begin
        tlast_taken_q <= fill_start && !stream_enable;
      end else if (take && smp_tlast) begin
        tlast_taken_q <= 1'b1;
      end

      take_q         <= take && !job_flush;
      take_bad_q     <= smp_tlast != frame_last;
      take_row_end_q <= ((beat_q + 1) % rows_q) == 0;
    end
  end

  logic start_disabled_q;

  // smp_tready is low in reset and otherwise follows the ready rules
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_in_reset : assert (!smp_tready)
      else begin
        failures++;
        $error("dmn_stream_rx_checker: smp_tready high in reset");
      end
    end
  end

  // The reset is sampled here rather than disabling the check, so the
  // cycle in which the block leaves reset is checked too
  ready_rules: assert property (@(posedge clk)
    rst_n |-> smp_tready == ready_expected)
    else begin
      failures++;
      $error("dmn_stream_rx_checker: smp_tready %0d, expected %0d (enable %0d, owed %0d, fill %0d)",
             smp_tready, ready_expected, stream_enable, owed_q, fill_q);
    end

  // Every beat taken for a fill goes on to the builder, or ends the job
  taken_beat_used: assert property (@(posedge clk) disable iff (!rst_n)
    take_q |-> (take_bad_q ? (fill_error && !sample_valid)
                           : (sample_valid && !fill_error
                              && (sample_antenna_end == take_row_end_q))))
    else begin
      failures++;
      $error("dmn_stream_rx_checker: taken beat gave sample %0d, error %0d", sample_valid,
             fill_error);
    end

  // A fill that starts with the stream disabled ends at once with an error
  always @(posedge clk) begin
    if (!rst_n) begin
      start_disabled_q <= 1'b0;
    end else begin
      start_disabled_q <= fill_start && !stream_enable && !job_flush;
    end
  end

  disabled_start_error: assert property (@(posedge clk) disable iff (!rst_n)
    start_disabled_q |-> fill_error && !sample_valid)
    else begin
      failures++;
      $error("dmn_stream_rx_checker: fill started with the stream disabled, no stream error");
    end

  sample_from_take: assert property (@(posedge clk) disable iff (!rst_n)
    sample_valid || fill_error |-> take_q || start_disabled_q)
    else begin
      failures++;
      $error("dmn_stream_rx_checker: sample or stream error without a taken beat");
    end

  // A job's completion never meets its own fill
  end_outside_fill: assert property (@(posedge clk) disable iff (!rst_n)
    job_end |-> !fill_q)
    else begin
      failures++;
      $error("dmn_stream_rx_checker: completion while the job is still filling");
    end

  // Proved properties: the owed count follows our account and neither wraps
  // nor goes below zero, also when a job adds a frame in the cycle an owed
  // tlast is dropped, and a job takes at most M·L beats
  owed_count: assert property (@(posedge clk) disable iff (!rst_n)
    (owed_q < 2 ** RING_IDX_W) && (int'(owed) == owed_q))
    else begin
      failures++;
      $error("dmn_stream_rx_checker: %0d frames owed, expected %0d", owed, owed_q);
    end

  beats_bounded: assert property (@(posedge clk) disable iff (!rst_n)
    take |-> (beat_q < frame_beats_q))
    else begin
      failures++;
      $error("dmn_stream_rx_checker: beat %0d taken of a %0d-beat frame", beat_q + 1,
             frame_beats_q);
    end

  // Cover points
  cover_owed_two : cover property (@(posedge clk) disable iff (!rst_n) owed_q >= 2);

  cover_early_tlast : cover property (@(posedge clk) disable iff (!rst_n)
    take && smp_tlast && !frame_last);

  cover_missing_tlast : cover property (@(posedge clk) disable iff (!rst_n)
    take && frame_last && !smp_tlast);

  cover_fill_disabled : cover property (@(posedge clk) disable iff (!rst_n)
    fill_start && !stream_enable);

endmodule
