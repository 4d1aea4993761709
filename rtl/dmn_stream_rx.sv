// AXI4-Stream front end of the sample top
//
// We take one complex sample a beat, antenna by antenna, while a job fills,
// scale each part to S9.0 and hand the sample to the covariance builder with
// its row and the antenna's end. Frames that no job will take are counted as
// owed and dropped through their tlast, and while STREAM_ENABLE is clear every
// beat is dropped without any clocked state. The frame position and the owed
// count run on clk, the job shape and the beat data on fill_clk, which is
// the builder's clock.
module dmn_stream_rx
  import dmn_pkg::*;
(
  input  logic                clk,
  input  logic                fill_clk,
  input  logic                rst_n,
  input  logic                stream_enable,
  input  job_params_t         job_params,
  input  logic                fill_start,
  input  logic                job_flush,
  input  logic                job_end,
  input  logic                smp_tvalid,
  output logic                smp_tready,
  input  logic [STREAM_W-1:0] smp_tdata,
  input  logic                smp_tlast,
  output logic                sample_valid,
  output logic [   ROW_W-1:0] sample_row,
  output logic                sample_antenna_end,
  output y_word_t             sample_word,
  output logic                sample_saturated,
  output logic                fill_error,
  output logic                busy,
  output logic                fill_busy
);

  localparam int unsigned OWED_W = RING_IDX_W;
  localparam int unsigned ROUND_W = STREAM_PART_W + 1;

  localparam logic signed [ROUND_W-1:0] SAMPLE_MAX = ROUND_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [ROUND_W-1:0] SAMPLE_MIN = -ROUND_W'(2 ** (SAMPLE_W - 1));

  typedef logic signed [STREAM_PART_W-1:0] stream_part_t;
  typedef logic signed [ROUND_W-1:0] rounded_t;
  typedef logic [OWED_W-1:0] owed_t;

  // rnd(x, shift), round half up
  function automatic rounded_t round_part(input stream_part_t part,
                                          input logic [SAMPLE_SHIFT_W-1:0] shift);
    rounded_t half;
    half = rounded_t'((ROUND_W'(1) << shift) >> 1);
    return (rounded_t'(part) + half) >>> shift;
  endfunction

  // sat_9
  function automatic y_part_t saturate_part(input rounded_t value);
    if (value > SAMPLE_MAX) begin
      return y_part_t'(SAMPLE_MAX);
    end else if (value < SAMPLE_MIN) begin
      return y_part_t'(SAMPLE_MIN);
    end
    return value[SAMPLE_W-1:0];
  endfunction

  function automatic logic part_clips(input rounded_t value);
    return (value > SAMPLE_MAX) || (value < SAMPLE_MIN);
  endfunction

  // Job shape, taken at the start of the fill
  logic     [         ROW_W-1:0] last_row_q;
  logic     [           M_W-1:0] last_antenna_q;
  logic     [SAMPLE_SHIFT_W-1:0] shift_q;

  // Frame position and owed frames
  logic                          fill_q;
  logic                          tlast_taken_q;
  logic     [         ROW_W-1:0] row_q;
  logic     [           M_W-1:0] antenna_q;
  owed_t                         owed_q;
  logic                          owed_any;
  logic                          beat_accept;
  logic                          beat_take;
  logic                          beat_drop_last;
  logic                          row_end;
  logic                          frame_end;
  logic                          frame_early;
  logic                          frame_missing;
  logic                          owed_add;
  logic                          owed_change;

  // Beat stage
  logic                          beat_valid_q;
  logic     [         ROW_W-1:0] beat_row_q;
  logic                          beat_antenna_end_q;
  logic     [      STREAM_W-1:0] beat_data_q;
  logic                          fill_error_q;
  rounded_t                      beat_re;
  rounded_t                      beat_im;

  always_ff @(posedge fill_clk or negedge rst_n) begin
    if (!rst_n) begin
      last_row_q     <= '0;
      last_antenna_q <= '0;
      shift_q        <= '0;
    end else if (fill_start) begin
      last_row_q     <= ROW_W'(job_params.sig_len - L_W'(1));
      last_antenna_q <= job_params.num_antennas - M_W'(1);
      shift_q        <= job_params.sample_shift[SAMPLE_SHIFT_W-1:0];
    end
  end

  // Ready rules. With the stream disabled the ready is the register bit
  // alone, so beats are dropped even while our clock is stopped.
  assign owed_any   = (owed_q != '0);
  assign smp_tready = rst_n && (!stream_enable || owed_any || fill_q);

  assign beat_accept    = smp_tvalid && smp_tready;
  assign beat_take      = beat_accept && stream_enable && !owed_any && fill_q;
  assign beat_drop_last = beat_accept && stream_enable && owed_any && smp_tlast;

  assign row_end        = (row_q == last_row_q);
  assign frame_end      = row_end && (antenna_q == last_antenna_q);
  assign frame_early    = smp_tlast && !frame_end;
  assign frame_missing  = frame_end && !smp_tlast;

  // A job that ends without its tlast owes the rest of its frame
  assign owed_add       = job_end && !tlast_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q    <= 1'b0;
      row_q     <= '0;
      antenna_q <= '0;
    end else if (job_flush) begin
      fill_q <= 1'b0;
    end else if (fill_start) begin
      fill_q    <= stream_enable;
      row_q     <= '0;
      antenna_q <= '0;
    end else if (beat_take) begin
      if (frame_end || smp_tlast) begin
        fill_q <= 1'b0;
      end
      if (row_end) begin
        row_q     <= '0;
        antenna_q <= antenna_q + M_W'(1);
      end else begin
        row_q <= row_q + ROW_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlast_taken_q <= 1'b0;
    end else if (job_end || fill_start) begin
      // A job that starts to fill with the stream disabled owes nothing
      tlast_taken_q <= fill_start && !stream_enable;
    end else if (beat_take && smp_tlast) begin
      tlast_taken_q <= 1'b1;
    end
  end

  // The count is held at zero while the stream is disabled, and holds at
  // its maximum rather than wrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (!stream_enable) begin
      owed_q <= '0;
    end else if (owed_add && !beat_drop_last) begin
      if (owed_q != '1) begin
        owed_q <= owed_q + OWED_W'(1);
      end
    end else if (beat_drop_last && !owed_add) begin
      owed_q <= owed_q - OWED_W'(1);
    end
  end

  // Beat stage. The beat that breaks the framing is not passed on, so the
  // builder never sees the end of a bad frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      fill_error_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_take && !job_flush && !frame_early && !frame_missing;
      fill_error_q <= (beat_take && !job_flush && (frame_early || frame_missing))
                   || (fill_start && !stream_enable);
    end
  end

  always_ff @(posedge fill_clk) begin
    if (beat_take) begin
      beat_row_q         <= row_q;
      beat_antenna_end_q <= row_end;
      beat_data_q        <= smp_tdata;
    end
  end

  // Scaling
  assign beat_re = round_part(beat_data_q[STREAM_PART_W-1:0], shift_q);
  assign beat_im = round_part(beat_data_q[STREAM_W-1:STREAM_PART_W], shift_q);

  assign sample_valid = beat_valid_q;
  assign sample_row = beat_row_q;
  assign sample_antenna_end = beat_antenna_end_q;
  assign sample_word.re = saturate_part(beat_re);
  assign sample_word.im = saturate_part(beat_im);
  assign sample_saturated = beat_valid_q && (part_clips(beat_re) || part_clips(beat_im));
  assign fill_error = fill_error_q;

  // Clock requests. While a frame is owed, only its tlast or a disabled
  // stream changes the count, and the other beats are dropped on the held
  // count.
  assign owed_change = owed_any && (!stream_enable || (smp_tvalid && smp_tlast));
  assign busy        = fill_q || beat_valid_q || fill_error_q || owed_change;
  assign fill_busy   = fill_q || beat_valid_q;

  logic job_params_unused;
  assign job_params_unused = ^job_params;

endmodule
