// AXI4-Stream front end of the sample top
//
// We take one complex sample a beat, antenna by antenna, from the port
// register in front of us, scale each part to S9.0 and hand the sample to
// the covariance builder with its context, row and the antenna's end. A short
// queue of frame owners, pushed in job order, holds one entry a job with the
// count of its frames (one per access point, in AP order), and the frames
// dropped ahead of it through their tlasts. A job that ends early turns the
// frames it has not finished into drops. While STREAM_ENABLE is clear every
// beat is dropped without any clocked state. The queue and the frame
// position run on clk, the job shapes and the beat data on fill_clk, which
// is the builder's clock.
module dmn_stream_rx
  import dmn_pkg::*;
#(
  // The parameter takes the package's value under the package's name
  /* verilator lint_off VARHIDDEN */
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
  /* verilator lint_on VARHIDDEN */
) (
  input  logic                               clk,
  input  logic                               fill_clk,
  input  logic                               rst_n,
  input  logic                               stream_enable,
  input  job_params_t         [CONTEXTS-1:0] job_params,
  input  logic                [CONTEXTS-1:0] fill_start,
  input  logic                [CONTEXTS-1:0] job_flush,
  input  logic                [CONTEXTS-1:0] job_end,
  input  logic                               frame_push,
  input  logic                               frame_push_drop,
  input  ctx_t                               frame_push_ctx,
  input  logic             [AP_WORD_B_W-1:0] frame_push_count,
  input  logic                [CONTEXTS-1:0] banks_held,
  input  logic                               frame_room,
  input  logic                               frame_room_next,
  output logic                               frame_open,
  output ctx_t                               frame_ctx,
  output ap_bank_t                           frame_ap,
  output logic                [   ROW_W-1:0] frame_row,
  input  logic                               port_valid,
  input  logic                [STREAM_W-1:0] port_data,
  input  logic                               port_last,
  output logic                               port_ready,
  output logic                               port_wanted,
  output logic                               sample_valid,
  output ctx_t                               sample_ctx,
  output logic                [   ROW_W-1:0] sample_row,
  output logic                               sample_antenna_end,
  output y_word_t                            sample_word,
  output logic                               sample_saturated,
  output logic                [CONTEXTS-1:0] fill_error,
  output logic                               busy,
  output logic                               fill_busy
);

  localparam int unsigned DROPS_W = RING_IDX_W;
  localparam int unsigned ROUND_W = STREAM_PART_W + 1;

  localparam logic signed [ROUND_W-1:0] SAMPLE_MAX = ROUND_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [ROUND_W-1:0] SAMPLE_MIN = -ROUND_W'(2 ** (SAMPLE_W - 1));

  typedef logic signed [STREAM_PART_W-1:0] stream_part_t;
  typedef logic signed [ROUND_W-1:0] rounded_t;
  typedef logic [DROPS_W-1:0] drops_t;
  typedef logic [AP_WORD_B_W-1:0] frames_t;

  // A job that takes its frames, after the frames dropped ahead of it
  typedef struct packed {
    logic   valid;
    ctx_t   ctx;
    drops_t drops;
  } owner_t;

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

  // Held at the maximum rather than wrap
  function automatic drops_t drops_add(input drops_t drops, input drops_t count);
    logic [DROPS_W:0] sum;
    sum = {1'b0, drops} + {1'b0, count};
    return sum[DROPS_W] ? '1 : sum[DROPS_W-1:0];
  endfunction

  // Job shapes, taken at the start of each context's fill
  logic   [CONTEXTS-1:0][         ROW_W-1:0] last_row_q;
  logic   [CONTEXTS-1:0][NBANKS_MAX-1:0][           M_W-1:0] last_antenna_q;
  logic   [CONTEXTS-1:0][NBANKS_MAX-1:0][SAMPLE_SHIFT_W-1:0] shift_q;

  // Owner queue, frame position and the fills waiting for their frames
  owner_t [CONTEXTS-1:0]                     owner_q;
  owner_t [CONTEXTS-1:0]                     owner_next;
  frames_t [CONTEXTS-1:0]                    frames_q;
  frames_t [CONTEXTS-1:0]                    frames_next;
  ap_bank_t                                  head_ap_q;
  logic                                      head_next_frame;
  drops_t                                    tail_drops_q;
  drops_t                                    tail_drops_next;
  logic                                      head_removed;
  logic   [CONTEXTS-1:0]                     fill_q;
  logic   [         ROW_W-1:0]               row_q;
  logic   [           M_W-1:0]               antenna_q;
  ctx_t                                      head_ctx;
  logic                                      head_drop;
  logic                                      head_deliver;
  logic                                      head_final;
  logic   [           M_W-1:0]               head_last_antenna;
  logic                                      drops_any;
  logic                                      beat_accept;
  logic                                      beat_take;
  logic                                      beat_drop_last;
  logic                                      row_end;
  logic                                      frame_end;
  logic                                      frame_early;
  logic                                      frame_missing;
  logic                                      drop_change;
  logic   [CONTEXTS-1:0]                     job_leave;

  // Beat stage
  logic                                      beat_valid_q;
  ctx_t                                      beat_ctx_q;
  logic   [         ROW_W-1:0]               beat_row_q;
  logic                                      beat_antenna_end_q;
  logic   [      STREAM_W-1:0]               beat_data_q;
  logic   [SAMPLE_SHIFT_W-1:0]               beat_shift_q;
  logic   [CONTEXTS-1:0]                     fill_error_q;
  rounded_t                                  beat_re;
  rounded_t                                  beat_im;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_shape
    always_ff @(posedge fill_clk or negedge rst_n) begin
      if (!rst_n) begin
        last_row_q[c]     <= '0;
        last_antenna_q[c] <= '0;
        shift_q[c]        <= '0;
      end else if (fill_start[c]) begin
        last_row_q[c] <= ROW_W'(job_params[c].sig_len - L_W'(1));
        // An ordinary job has the descriptor's values as its one AP
        for (int unsigned ap = 0; ap < NBANKS_MAX; ap++) begin
          if (job_params[c].num_aps == '0) begin
            last_antenna_q[c][ap] <= job_params[c].num_antennas - M_W'(1);
            shift_q[c][ap]        <= job_params[c].sample_shift[SAMPLE_SHIFT_W-1:0];
          end else begin
            last_antenna_q[c][ap] <= job_params[c].aps[ap].num_antennas - M_W'(1);
            shift_q[c][ap]        <= job_params[c].aps[ap].sample_shift[SAMPLE_SHIFT_W-1:0];
          end
        end
      end
    end
  end

  // Head of the queue: a run of drops, or the next frame of the first
  // owner. A frame goes only to a job that holds its banks.
  assign head_ctx     = owner_q[0].ctx;
  assign head_drop    = owner_q[0].valid ? (owner_q[0].drops != '0) : (tail_drops_q != '0);
  assign head_deliver = owner_q[0].valid && (owner_q[0].drops == '0);
  assign head_final   = (frames_q[0] == frames_t'(1));
  assign head_last_antenna = last_antenna_q[head_ctx][head_ap_q];
  assign frame_open   = head_deliver && fill_q[head_ctx] && banks_held[head_ctx];
  assign frame_ctx    = head_ctx;
  assign frame_ap     = head_ap_q;
  assign frame_row    = row_q;

  always_comb begin
    drops_any = (tail_drops_q != '0);
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      drops_any |= (owner_q[index].drops != '0);
    end
  end

  // Ready rules for the beat held in the port register. With the stream
  // disabled the ready is the register bit alone, so beats are dropped even
  // while our clock is stopped. The port's tready is registered from
  // port_wanted, which sees the builder's room as it will be after a window
  // release ends, so that tready can rise in the cycle the release ends.
  assign port_ready  = !stream_enable || head_drop || (frame_open && frame_room);
  assign port_wanted = head_drop || (frame_open && frame_room_next);

  assign beat_accept    = port_valid && port_ready;
  assign beat_take      = beat_accept && stream_enable && frame_open && frame_room;
  assign beat_drop_last = beat_accept && stream_enable && head_drop && port_last;

  assign row_end        = (row_q == last_row_q[head_ctx]);
  assign frame_end      = row_end && (antenna_q == head_last_antenna);
  assign frame_early    = port_last && !frame_end;
  assign frame_missing  = frame_end && !port_last;

  // With two contexts a job gives up its frames at its flush, so that the
  // rest of the frame is dropped while the job drains and the other
  // context's frame is not held up. One context keeps release 1.0's owed
  // count, which grows only at the completion.
  if (CONTEXTS > 1) begin : g_leave
    assign job_leave = job_end | job_flush;
  end else begin : g_leave_one
    assign job_leave = job_end;
  end

  // Queue update, in this order: the head's tlast, the ends of jobs, the
  // push. A job that ends hands its place to its unfinished frames as drops,
  // merged with the drops ahead of it into the next owner or the tail.
  always_comb begin
    owner_t  owners[CONTEXTS+1];
    frames_t frames[CONTEXTS+1];
    drops_t  tail;
    logic    removed;
    logic    placed;

    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      owners[index] = owner_q[index];
      frames[index] = frames_q[index];
    end
    owners[CONTEXTS] = '0;
    frames[CONTEXTS] = '0;
    tail = tail_drops_q;
    removed = 1'b0;
    placed = 1'b0;
    head_removed = 1'b0;
    head_next_frame = 1'b0;

    // Head
    if (beat_drop_last) begin
      if (owners[0].valid) begin
        owners[0].drops = owners[0].drops - DROPS_W'(1);
      end else begin
        tail = tail - DROPS_W'(1);
      end
    end
    if (beat_take && port_last) begin
      if (head_final) begin
        for (int unsigned index = 0; index < CONTEXTS; index++) begin
          owners[index] = owners[index+1];
          frames[index] = frames[index+1];
        end
        head_removed = 1'b1;
      end else begin
        frames[0] = frames[0] - frames_t'(1);
        head_next_frame = 1'b1;
      end
    end

    // Ends of jobs
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      removed = 1'b0;
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        if (!removed && job_leave[c] && owners[index].valid
            && (owners[index].ctx == ctx_t'(c))) begin
          removed = 1'b1;
          head_removed |= (index == 0);
          if (owners[index+1].valid) begin
            owners[index+1].drops = drops_add(owners[index+1].drops,
                                              drops_add(owners[index].drops,
                                                        DROPS_W'(frames[index])));
          end else begin
            tail = drops_add(tail, drops_add(owners[index].drops, DROPS_W'(frames[index])));
          end
        end
        if (removed) begin
          owners[index] = owners[index+1];
          frames[index] = frames[index+1];
        end
      end
    end

    // Push
    if (frame_push && stream_enable) begin
      if (frame_push_drop) begin
        tail = drops_add(tail, DROPS_W'(frame_push_count));
      end else begin
        placed = 1'b0;
        for (int unsigned index = 0; index < CONTEXTS; index++) begin
          if (!placed && !owners[index].valid) begin
            placed = 1'b1;
            owners[index].valid = 1'b1;
            owners[index].ctx = frame_push_ctx;
            owners[index].drops = tail;
            frames[index] = frame_push_count;
            tail = '0;
          end
        end
      end
    end

    // The drop counts are held at zero while the stream is disabled
    if (!stream_enable) begin
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        owners[index].drops = '0;
      end
      tail = '0;
    end

    // A removed entry keeps no count
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      owner_next[index]  = owners[index];
      frames_next[index] = owners[index].valid ? frames[index] : '0;
    end
    tail_drops_next = tail;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q      <= '0;
      frames_q     <= '0;
      tail_drops_q <= '0;
    end else begin
      owner_q      <= owner_next;
      frames_q     <= frames_next;
      tail_drops_q <= tail_drops_next;
    end
  end

  // Frame position of the head owner: its AP, antenna and row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ap_q <= '0;
      row_q     <= '0;
      antenna_q <= '0;
    end else if (head_removed) begin
      head_ap_q <= '0;
      row_q     <= '0;
      antenna_q <= '0;
    end else if (head_next_frame) begin
      head_ap_q <= head_ap_q + ap_bank_t'(1);
      row_q     <= '0;
      antenna_q <= '0;
    end else if (beat_take) begin
      if (row_end) begin
        row_q     <= '0;
        antenna_q <= antenna_q + M_W'(1);
      end else begin
        row_q <= row_q + ROW_W'(1);
      end
    end
  end

  // A context takes beats from its fill start to its last frame's last
  // beat, or to the beat that breaks a frame's framing. A fill that starts
  // or is still running while the stream is disabled ends at once with a
  // stream error, because no beat will reach it.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_fill
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_q[c] <= 1'b0;
      end else if (job_flush[c]) begin
        fill_q[c] <= 1'b0;
      end else if (fill_start[c]) begin
        fill_q[c] <= stream_enable;
      end else if (!stream_enable) begin
        fill_q[c] <= 1'b0;
      end else if (beat_take && (head_ctx == ctx_t'(c))
                   && (frame_early || frame_missing || (frame_end && head_final))) begin
        fill_q[c] <= 1'b0;
      end
    end
  end

  // Beat stage. The beat that breaks the framing is not passed on, so the
  // builder never sees the end of a bad frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      fill_error_q <= '0;
    end else begin
      beat_valid_q <= beat_take && !job_flush[head_ctx] && !frame_early && !frame_missing;
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        fill_error_q[c] <= (beat_take && (head_ctx == ctx_t'(c))
                                  && !job_flush[c] && (frame_early || frame_missing))
                              || (!stream_enable && (fill_start[c] || (fill_q[c] && !job_flush[c])));
      end
    end
  end

  always_ff @(posedge fill_clk) begin
    if (beat_take) begin
      beat_ctx_q         <= head_ctx;
      beat_row_q         <= row_q;
      beat_antenna_end_q <= row_end;
      beat_data_q        <= port_data;
      beat_shift_q       <= shift_q[head_ctx][head_ap_q];
    end
  end

  // Scaling
  assign beat_re = round_part(beat_data_q[STREAM_PART_W-1:0], beat_shift_q);
  assign beat_im = round_part(beat_data_q[STREAM_W-1:STREAM_PART_W], beat_shift_q);

  assign sample_valid = beat_valid_q;
  assign sample_ctx = beat_ctx_q;
  assign sample_row = beat_row_q;
  assign sample_antenna_end = beat_antenna_end_q;
  assign sample_word.re = saturate_part(beat_re);
  assign sample_word.im = saturate_part(beat_im);
  assign sample_saturated = beat_valid_q && (part_clips(beat_re) || part_clips(beat_im));
  assign fill_error = fill_error_q;

  // Clock requests. While a frame is dropped, only its tlast or a disabled
  // stream changes the queue, and the other beats are dropped on the held
  // count. Pushes and job ends come with their own requests.
  assign drop_change = (drops_any && !stream_enable) || (head_drop && port_valid && port_last);
  assign busy        = (fill_q != '0) || beat_valid_q || (fill_error_q != '0) || drop_change;
  assign fill_busy   = (fill_q != '0) || beat_valid_q;

  logic job_params_unused;
  assign job_params_unused = ^job_params;

endmodule
