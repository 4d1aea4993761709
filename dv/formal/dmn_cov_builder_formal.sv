// Covariance builder proof harness: each context's source passes only inside
// its own fill, one frame built at a time, a job's frames in AP order, each
// into its own bank, and no token inside the window given to the engine's
// pass arbiter. With COV_BUILDER_ARBITER the real pass
// arbiter serves two free sequencers, and no source token meets a pass it
// granted, whatever the source offers.
module dmn_cov_builder_formal
  import dmn_pkg::*;
#(
  parameter int unsigned ANTENNAS_MAX = 4,
  parameter int unsigned LENGTH_MAX = LANES,
  parameter int unsigned RELEASE_IDLE = 16,
  // The engine reports a pass's last write this many cycles after its last token
  parameter int unsigned WRITE_LATENCY = 3
) (
  input logic                       clk,
  input job_params_t [CONTEXTS-1:0] job_params,
  input logic        [CONTEXTS-1:0] fill_start,
  input logic        [CONTEXTS-1:0] job_flush,
  input logic                       open_valid,
  input ctx_t                       open_ctx,
  input logic                       take,
  input logic                       source_valid,
  input logic                       any_blocked,
  input logic                       any_room,
  input logic        [CONTEXTS-1:0] pass_req,
  input logic        [CONTEXTS-1:0][PASS_LEN_W-1:0] pass_len,
  input y_word_t                    sample_word,
  input logic                       sample_saturated,
  input logic                       src_saturated
);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic                          frame_room;
  logic                          sample_valid_q;
  ctx_t                          sample_ctx_q;
  logic [ROW_W-1:0]              sample_row_q;
  logic                          sample_end_q;
  logic                          src_write_last;
  token_t                        src_token;
  y_line_t [1:0]                 src_y_bank;
  logic                          src_flags_clear;
  ctx_t                          src_flags_ctx;
  ap_bank_t                      src_flags_bank;
  logic                          src_window_valid;
  logic [FRAME_WINDOW_W-1:0]     src_window;
  logic                          src_blocked;
  logic                          src_room;
  logic [CONTEXTS-1:0]           fill_done;
  logic [CONTEXTS-1:0]           fill_saturated;
  logic                          busy;

  // Frame position as the front end keeps it
  logic [ROW_W-1:0] row_q;
  logic [M_W-1:0]   antenna_q;
  ap_bank_t         open_ap_q [CONTEXTS];

  dmn_cov_builder #(
      .RELEASE_IDLE(RELEASE_IDLE)
  ) u_cov_builder (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_params        (job_params),
    .fill_start        (fill_start),
    .job_flush         (job_flush),
    .frame_open        (open_valid),
    .frame_ctx         (open_ctx),
    .frame_ap          (open_ap_q[open_ctx]),
    .frame_row         (row_q),
    .frame_room        (frame_room),
    .source_valid      (source_valid),
    .sample_valid      (sample_valid_q),
    .sample_ctx        (sample_ctx_q),
    .sample_row        (sample_row_q),
    .sample_antenna_end(sample_end_q),
    .sample_word       (sample_word),
    .sample_saturated  (sample_saturated),
    .src_token         (src_token),
    .src_y_bank        (src_y_bank),
    .src_flags_clear   (src_flags_clear),
    .src_flags_ctx     (src_flags_ctx),
    .src_flags_bank    (src_flags_bank),
    .src_write_last    (src_write_last),
    .src_saturated     (src_saturated),
    .src_window_valid  (src_window_valid),
    .src_window        (src_window),
    .src_blocked       (src_blocked),
    .src_room          (src_room),
    .fill_done         (fill_done),
    .fill_saturated    (fill_saturated),
    .busy              (busy)
  );

  // Fills, frames and the engine's writes as the builder sees them
  logic [CONTEXTS-1:0] filling_q;
  logic [CONTEXTS-1:0] framed_q;
  logic [APS_W-1:0]    scales_issued_q [CONTEXTS];
  logic [APS_W-1:0]    scales_written_q [CONTEXTS];
  logic [APS_W-1:0]    frames_q [CONTEXTS];
  logic [M_W-1:0]      build_writes_q [CONTEXTS];
  logic                in_frame_q;
  ctx_t                frame_ctx_q;
  logic                in_pass_q;
  ctx_t                pass_ctx_q;
  logic                row_end;
  logic                frame_end;
  logic [M_W-1:0]      antennas_q [CONTEXTS][NBANKS];

  // One L for both contexts, which share a signature set, fixed from the
  // first cycle
  logic [L_W-1:0]      length_q;

  // Passes in the engine, oldest at the far end
  logic [WRITE_LATENCY-1:0] write_valid_q;
  ctx_t [WRITE_LATENCY-1:0] write_ctx_q;
  logic [WRITE_LATENCY-1:0] write_scale_q;

  // Cycles the window still keeps free of tokens
  logic [FRAME_WINDOW_W-1:0] free_q;

  assign row_end = L_W'(row_q) == length_q - L_W'(1);
  assign frame_end = row_end
                  && (antenna_q == antennas_q[open_ctx][open_ap_q[open_ctx] % NBANKS] - M_W'(1));
  assign src_write_last = write_valid_q[WRITE_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling_q       <= '0;
      framed_q        <= '0;
      in_frame_q      <= 1'b0;
      frame_ctx_q     <= '0;
      in_pass_q       <= 1'b0;
      pass_ctx_q      <= '0;
      row_q           <= '0;
      antenna_q       <= '0;
      sample_valid_q  <= 1'b0;
      write_valid_q   <= '0;
      free_q          <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        build_writes_q[c]   <= '0;
        scales_issued_q[c]  <= '0;
        scales_written_q[c] <= '0;
        open_ap_q[c]        <= '0;
      end
    end else begin
      // Front end: one beat a cycle at most, the frame's own context
      sample_valid_q <= take && !job_flush[open_ctx];
      sample_ctx_q   <= open_ctx;
      sample_row_q   <= row_q;
      sample_end_q   <= row_end;
      if (take) begin
        in_frame_q  <= !frame_end;
        frame_ctx_q <= open_ctx;
        row_q       <= row_end ? '0 : row_q + 1'b1;
        antenna_q   <= row_end ? antenna_q + 1'b1 : antenna_q;
        if (frame_end) begin
          row_q     <= '0;
          antenna_q <= '0;
          open_ap_q[open_ctx] <= open_ap_q[open_ctx] + 1'b1;
          if (APS_W'(open_ap_q[open_ctx]) + 1'b1 == frames_q[open_ctx]) begin
            framed_q[open_ctx] <= 1'b1;
          end
        end
      end
      if ((in_frame_q && job_flush[frame_ctx_q]) || (take && job_flush[open_ctx])) begin
        in_frame_q <= 1'b0;
        row_q      <= '0;
        antenna_q  <= '0;
      end

      // Engine: the last write of a pass comes a fixed time after its last
      // token, and a flush removes the context's passes
      write_valid_q <= {write_valid_q[WRITE_LATENCY-2:0], src_token.valid && src_token.last};
      write_ctx_q   <= {write_ctx_q[WRITE_LATENCY-2:0], src_token.ctx};
      write_scale_q <= {write_scale_q[WRITE_LATENCY-2:0], src_token.mode == PASS_SCALE};
      for (int stage = 0; stage < WRITE_LATENCY - 1; stage++) begin
        if (job_flush[write_ctx_q[stage]]) begin
          write_valid_q[stage+1] <= 1'b0;
        end
      end
      if (job_flush[src_token.ctx]) begin
        write_valid_q[0] <= 1'b0;
      end

      if (src_token.valid) begin
        in_pass_q  <= !src_token.last;
        pass_ctx_q <= src_token.ctx;
        if (src_token.first && (src_token.mode == PASS_SCALE)) begin
          scales_issued_q[src_token.ctx] <= scales_issued_q[src_token.ctx] + 1'b1;
        end
      end
      // A frame's build writes all come before its scale pass's write
      if (src_write_last) begin
        if (write_scale_q[WRITE_LATENCY-1]) begin
          scales_written_q[write_ctx_q[WRITE_LATENCY-1]] <=
              scales_written_q[write_ctx_q[WRITE_LATENCY-1]] + 1'b1;
          build_writes_q[write_ctx_q[WRITE_LATENCY-1]] <= '0;
        end else begin
          build_writes_q[write_ctx_q[WRITE_LATENCY-1]] <=
              build_writes_q[write_ctx_q[WRITE_LATENCY-1]] + 1'b1;
        end
      end

      for (int c = 0; c < CONTEXTS; c++) begin
        if (job_flush[c]) begin
          filling_q[c] <= 1'b0;
          if (src_token.valid ? (src_token.ctx == ctx_t'(c)) : (pass_ctx_q == ctx_t'(c))) begin
            in_pass_q <= 1'b0;
          end
        end else if (fill_start[c]) begin
          filling_q[c]        <= 1'b1;
          framed_q[c]         <= 1'b0;
          scales_issued_q[c]  <= '0;
          scales_written_q[c] <= '0;
          build_writes_q[c]   <= '0;
          open_ap_q[c]        <= '0;
        end else if (fill_done[c]) begin
          filling_q[c] <= 1'b0;
        end
      end

      // A flush ends the promise: it removes either the filling context,
      // whose frame the window counts, or the other one, which was given it
      free_q <= (free_q > 1) ? free_q - 1'b1 : '0;
      if (job_flush != '0) begin
        free_q <= '0;
      end else if (src_window_valid && (src_window > 1) && (src_window - 1'b1 > free_q)) begin
        free_q <= src_window - 1'b1;
      end
    end
  end

  logic [APS_W-1:0] new_frames [CONTEXTS];

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      new_frames[c] = (job_params[c].num_aps == '0) ? APS_W'(1) : job_params[c].num_aps;
    end
  end

  always_ff @(posedge clk) begin
    length_q <= length_q;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (fill_start[c]) begin
        frames_q[c] <= new_frames[c];
        for (int ap = 0; ap < NBANKS; ap++) begin
          antennas_q[c][ap] <= (job_params[c].num_aps == '0) ? job_params[c].num_antennas
                                                             : job_params[c].aps[ap].num_antennas;
        end
      end
    end
  end

`ifdef COV_BUILDER_ARBITER
  localparam int unsigned SOURCE_LEAD = 4;

  logic [CONTEXTS-1:0] pass_grant;
  logic [SOURCE_LEAD-1:0] engine_recent_q;

  dmn_pass_arbiter #(
      .CONTEXTS   (CONTEXTS),
      .SOURCE_LEAD(SOURCE_LEAD)
  ) u_arbiter (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_flush       (job_flush),
    .pass_req        (pass_req),
    .pass_len        (pass_len),
    .src_window_valid(src_window_valid),
    .src_window      (src_window),
    .src_blocked     (src_blocked),
    .src_room        (src_room),
    .pass_grant      (pass_grant)
  );

  // Engine issue slots of the last SOURCE_LEAD cycles, the last at bit 0
  logic engine_slot;

  assign engine_slot = u_arbiter.remain_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_recent_q <= '0;
    end else begin
      engine_recent_q <= {engine_recent_q[SOURCE_LEAD-2:0], engine_slot};
    end
  end

  logic released_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q <= 1'b0;
    end else if (u_cov_builder.release_q) begin
      released_q <= 1'b1;
    end
  end

  logic any_unused;
  assign any_unused = ^{any_blocked, any_room};

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      assume (!pass_req[c] || (pass_len[c] != '0));
    end
  end
`else
  assign src_blocked = any_blocked;
  assign src_room    = any_room;

  logic any_unused;
  assign any_unused = ^{pass_req, pass_len};
`endif

  // Environment: checked shapes, one fill a cycle and one a job; the front
  // end opens only a filling context's frame, keeps one frame until its last
  // beat, and takes a beat only with the builder's room
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      assume (job_params[c].sig_len == length_q);
      assume (job_params[c].num_antennas != '0);
      assume (job_params[c].num_antennas <= M_W'(ANTENNAS_MAX));
      assume (job_params[c].num_aps <= APS_W'(NBANKS));
      for (int ap = 0; ap < NBANKS_MAX; ap++) begin
        assume (job_params[c].aps[ap].num_antennas != '0);
        assume (job_params[c].aps[ap].num_antennas <= M_W'(ANTENNAS_MAX));
      end
      if (fill_start[c]) begin
        assume (!filling_q[c] && !job_flush[c]);
      end
    end
    // Context 0 takes banks upward and context 1 downward, and the job
    // controller gives two jobs no more banks than there are
    if (fill_start[0] && filling_q[1]) begin
      assume ((APS_W+1)'(new_frames[0]) + frames_q[1] <= (APS_W+1)'(NBANKS));
    end
    if (fill_start[1] && filling_q[0]) begin
      assume ((APS_W+1)'(new_frames[1]) + frames_q[0] <= (APS_W+1)'(NBANKS));
    end
    assume ((length_q != '0) && (length_q <= L_W'(LENGTH_MAX)));
    assume ((fill_start & (fill_start - 1'b1)) == '0);
    if (open_valid) begin
      assume (filling_q[open_ctx] && !framed_q[open_ctx] && !fill_start[open_ctx]);
    end
    if (in_frame_q) begin
      assume (!open_valid || (open_ctx == frame_ctx_q));
    end
    if (take) begin
      assume (open_valid && frame_room && source_valid);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // Passes only inside their own context's fill, builds before the
      // scale pass, the scale pass after the M builds
      if (src_token.valid) begin
        assert (filling_q[src_token.ctx]);
        assert (!in_pass_q || (src_token.ctx == pass_ctx_q));
      end
      // Every pass of a frame goes to the bank of its AP, frames in AP
      // order, one scale pass a frame
      if (src_token.valid && (src_token.mode == PASS_BUILD)) begin
        assert (src_token.ap_bank
                == job_bank(src_token.ctx, ap_bank_t'(scales_issued_q[src_token.ctx])));
        assert (scales_issued_q[src_token.ctx] < frames_q[src_token.ctx]);
      end
      if (src_token.valid && src_token.first && (src_token.mode == PASS_SCALE)) begin
        assert (src_token.ap_bank
                == job_bank(src_token.ctx, ap_bank_t'(scales_issued_q[src_token.ctx])));
        assert (scales_issued_q[src_token.ctx] < frames_q[src_token.ctx]);
      end
      if (src_flags_clear) begin
        assert (filling_q[src_flags_ctx]
                && !(src_token.valid && (src_token.ap_bank == src_flags_bank)));
      end

      // No token with a window of one or more in its own cycle
      if (src_token.valid) begin
        assert (!src_window_valid || (src_window == '0));
      end

`ifdef COV_BUILDER_COUNTS
      // The scale pass follows the M-th build write, and the fill is done
      // only after its scale pass's last write
      if (src_token.valid && src_token.first && (src_token.mode == PASS_SCALE)) begin
        assert (build_writes_q[src_token.ctx]
                == antennas_q[src_token.ctx][scales_issued_q[src_token.ctx] % NBANKS]);
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (fill_done[c]) begin
          assert (filling_q[c] && (scales_written_q[c] == frames_q[c]));
        end
      end
`endif

`ifdef COV_BUILDER_ARBITER
      // A pass granted in a released window, and a build after the stream
      // waited for the room
      cover (u_cov_builder.release_q && (pass_grant != '0));
      cover (released_q && !frame_room && u_cov_builder.frame_here && !u_cov_builder.release_q);
      cover (released_q && src_token.valid && src_token.first && (src_token.mode == PASS_BUILD));

      // A source token never meets a granted pass, and a scale token's
      // early Σ⁻¹ read never meets the last tokens of one
      if (src_token.valid) begin
        assert (!engine_slot);
      end
      if (src_token.valid && (src_token.mode == PASS_SCALE)) begin
        assert ({engine_recent_q, engine_slot} == '0);
      end
`endif

`ifdef COV_BUILDER_WINDOW
      // No token inside a window already given
      if (src_token.valid) begin
        assert (free_q == '0);
      end
`endif
    end
  end

`ifdef COV_BUILDER_INVARIANTS
  // Invariants that make the properties inductive
  logic [APS_W-1:0]          frames_opened [CONTEXTS];
  logic [1:0]                scale_writes;
  logic [1:0]                build_writes_pending;
  logic                      scale_first;
  logic                      sample_end_pending;
  logic [M_W-1:0]            antennas_ended;
  logic [WL_W-1:0]           last_wordline;
  logic [FRAME_WINDOW_W-1:0] rows_left;
  logic                      building;
  ctx_t                      build_ctx;
  ap_bank_t                  build_ap;
  logic                      frame_taken;
  logic                      scaling;
  ctx_t                      scale_ctx;

  assign building           = u_cov_builder.build_q;
  assign build_ctx          = u_cov_builder.build_ctx_q;
  assign build_ap           = u_cov_builder.build_ap_q;
  assign frame_taken        = building && (APS_W'(build_ap) != frames_opened[build_ctx]);
  assign scaling            = u_cov_builder.scale_q;
  assign scale_ctx          = u_cov_builder.scale_ctx_q;
  assign scale_first        = src_token.valid && src_token.first && (src_token.mode == PASS_SCALE);
  assign sample_end_pending = sample_valid_q && sample_end_q;
  assign last_wordline      = (length_q > L_W'(HALF)) ? WL_W'(HALF - 1)
                                                      : WL_W'(length_q - L_W'(1));
  assign rows_left          = FRAME_WINDOW_W'(length_q) - FRAME_WINDOW_W'(row_q);

  logic [WRITE_LATENCY-1:0] scale_later;
  logic [WRITE_LATENCY-1:0] write_younger;

  always_comb begin
    write_younger = '0;
    for (int stage = 1; stage < WRITE_LATENCY; stage++) begin
      write_younger[stage] = write_younger[stage-1] || write_valid_q[stage-1];
    end
    scale_later = '0;
    for (int stage = WRITE_LATENCY - 2; stage >= 0; stage--) begin
      scale_later[stage] = scale_later[stage+1]
                        || (write_valid_q[stage+1] && write_scale_q[stage+1]);
    end
  end

  always_comb begin
    scale_writes = '0;
    build_writes_pending = '0;
    for (int stage = 0; stage < WRITE_LATENCY; stage++) begin
      if (write_valid_q[stage] && write_scale_q[stage]) begin
        scale_writes = scale_writes + 2'd1;
      end
      if (write_valid_q[stage] && !write_scale_q[stage]) begin
        build_writes_pending = build_writes_pending + 2'd1;
      end
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      frames_opened[c] = framed_q[c] ? frames_q[c] : APS_W'(open_ap_q[c]);
    end
    antennas_ended = ((APS_W'(build_ap) == frames_opened[build_ctx])
                      ? antenna_q
                      : antennas_q[build_ctx][build_ap])
                   - M_W'(sample_end_pending);
  end

  always_comb begin
    if (rst_n) begin
      assert ((filling_q != '1)
              || ((APS_W+1)'(frames_q[0]) + frames_q[1] <= (APS_W+1)'(NBANKS)));
      for (int c = 0; c < CONTEXTS; c++) begin
        if (filling_q[c]) begin
          // Shapes
          assert (u_cov_builder.rows_q[c] == length_q);
          assert (u_cov_builder.last_wordline_q[c] == last_wordline);
          assert ((frames_q[c] != '0) && (frames_q[c] <= APS_W'(NBANKS)));
          assert (APS_W'(u_cov_builder.last_ap_q[c]) + APS_W'(1) == frames_q[c]);
          for (int ap = 0; ap < NBANKS; ap++) begin
            assert ((antennas_q[c][ap] != '0) && (antennas_q[c][ap] <= M_W'(ANTENNAS_MAX)));
            assert (u_cov_builder.last_antenna_q[c][ap] + M_W'(1) == antennas_q[c][ap]);
          end

          // Frames taken and scaled
          assert (framed_q[c] ? (APS_W'(open_ap_q[c]) == frames_q[c] % NBANKS)
                              : (APS_W'(open_ap_q[c]) < frames_q[c]));
          assert (scales_issued_q[c] <= frames_opened[c]);
          assert (frames_opened[c] <= scales_issued_q[c] + APS_W'(1));
          if (!framed_q[c]) begin
            assert (u_cov_builder.armed_q[c] || (building && (build_ctx == ctx_t'(c))));
          end
          if (u_cov_builder.armed_q[c]) begin
            assert (!framed_q[c]);
            assert (!(building && (build_ctx == ctx_t'(c))));
            assert (!(in_frame_q && (frame_ctx_q == ctx_t'(c))));
            assert (frames_opened[c] == scales_issued_q[c]
                    + APS_W'(scale_first && (src_token.ctx == ctx_t'(c))));
          end
          if (fill_done[c]) begin
            assert (!u_cov_builder.armed_q[c]);
            assert (!(building && (build_ctx == ctx_t'(c))));
            assert (!(scaling && (scale_ctx == ctx_t'(c))));
            assert (framed_q[c] && (scales_issued_q[c] == frames_q[c]));
          end
        end else begin
          assert (!fill_done[c]);
          assert (!u_cov_builder.armed_q[c]);
          assert (!(building && (build_ctx == ctx_t'(c))));
          assert (!(scaling && (scale_ctx == ctx_t'(c))));
          assert (!(in_frame_q && (frame_ctx_q == ctx_t'(c))));
        end
      end

      // Frame position
      if (in_frame_q) begin
        assert (filling_q[frame_ctx_q] && !framed_q[frame_ctx_q]);
        assert (L_W'(row_q) < length_q);
        assert (antenna_q < antennas_q[frame_ctx_q][open_ap_q[frame_ctx_q] % NBANKS]);
      end else begin
        assert ((row_q == '0) && (antenna_q == '0));
      end

      // The frame building
      if (building) begin
        assert (APS_W'(build_ap) == scales_issued_q[build_ctx]);
        assert (APS_W'(build_ap) < frames_q[build_ctx]);
        assert (u_cov_builder.builds_done_q
                <= u_cov_builder.last_antenna_q[build_ctx][build_ap]);
        if (in_frame_q) begin
          assert (frame_ctx_q == build_ctx);
          assert (APS_W'(build_ap) == frames_opened[build_ctx]);
        end
        assert (u_cov_builder.builds_done_q + M_W'(build_writes_pending)
                + M_W'(src_token.valid && (src_token.mode == PASS_BUILD)) == antennas_ended);
      end else begin
        assert (!in_frame_q);
        assert (build_writes_pending == '0);
        assert (!(src_token.valid && (src_token.mode == PASS_BUILD)));
        assert (!sample_end_pending);
      end

      // The frame scaling
      if (scaling) begin
        if (src_token.valid && (src_token.mode == PASS_SCALE)) begin
          assert (scale_writes == '0);
        end else begin
          assert (scale_writes == 2'd1);
        end
        assert (scales_issued_q[scale_ctx] + APS_W'(scale_first) != '0);
        assert (scales_issued_q[scale_ctx] + APS_W'(scale_first)
                <= frames_q[scale_ctx]);
        assert (u_cov_builder.scale_final_q
                == (scales_issued_q[scale_ctx] + APS_W'(scale_first)
                    == frames_q[scale_ctx]));
        if (u_cov_builder.scale_final_q) begin
          assert (framed_q[scale_ctx]);
          assert (!u_cov_builder.armed_q[scale_ctx]);
          assert (!(building && (build_ctx == scale_ctx)));
        end
      end else begin
        assert (scale_writes == '0);
        assert (!(src_token.valid && (src_token.mode == PASS_SCALE)));
      end

      // Tokens and passes
      if (src_token.valid) begin
        assert ((src_token.mode == PASS_BUILD) || (src_token.mode == PASS_SCALE));
        assert (src_token.wordline <= last_wordline);
        assert (src_token.first == (src_token.wordline == '0));
        assert (src_token.last == (src_token.wordline == last_wordline));
        assert (u_cov_builder.pass_active_q == !src_token.last);
        if (src_token.mode == PASS_BUILD) begin
          assert (src_token.ctx == build_ctx);
          assert (src_token.ap_bank == job_bank(src_token.ctx, build_ap));
        end else begin
          assert (src_token.ctx == scale_ctx);
          assert (src_token.ap_bank == job_bank(src_token.ctx,
              ap_bank_t'(scales_issued_q[src_token.ctx] - APS_W'(!src_token.first))));
        end
      end else begin
        assert (!u_cov_builder.pass_active_q);
      end
      if (u_cov_builder.pass_active_q) begin
        assert (u_cov_builder.pass_wordline_q == src_token.wordline);
        assert (u_cov_builder.pass_ctx_q == src_token.ctx);
        assert (u_cov_builder.pass_mode_q == src_token.mode);
        assert (u_cov_builder.pass_ap_bank_q == src_token.ap_bank);
        assert (L_W'(row_q) <= L_W'(src_token.wordline) + L_W'(1));
        assert (!sample_end_pending);
      end
      assert (in_pass_q == (src_token.valid && !src_token.first));
      if (in_pass_q) begin
        assert (pass_ctx_q == src_token.ctx);
      end

`ifdef COV_BUILDER_COUNTS
      // Writes counted by the builder and by the engine
      for (int c = 0; c < CONTEXTS; c++) begin
        if (filling_q[c]) begin
          if (scaling && (scale_ctx == ctx_t'(c))) begin
            assert (scales_written_q[c] + APS_W'(1) == scales_issued_q[c] + APS_W'(scale_first));
            assert (build_writes_q[c]
                    == antennas_q[c][(scales_issued_q[c] + APS_W'(scale_first) - APS_W'(1))
                                     % NBANKS]);
          end else begin
            assert (scales_written_q[c] == scales_issued_q[c]);
            if (building && (build_ctx == ctx_t'(c))) begin
              assert (build_writes_q[c] == u_cov_builder.builds_done_q);
            end else begin
              assert (build_writes_q[c] == '0);
            end
          end
        end
      end
      if (building && scaling && (build_ctx == scale_ctx)) begin
        assert (u_cov_builder.builds_done_q == '0);
      end
`endif

`ifdef COV_BUILDER_WINDOW
      // The window given never runs past the next token
      if (src_token.valid) begin
        assert (free_q == '0);
      end else if (building) begin
        if (sample_end_pending || frame_taken) begin
          assert (free_q <= FRAME_WINDOW_W'(1));
        end else begin
          assert (free_q <= rows_left + FRAME_WINDOW_W'(1));
        end
      end else begin
        assert (free_q <= FRAME_WINDOW_W'(length_q) + FRAME_WINDOW_W'(1));
      end
`endif

`ifdef COV_BUILDER_ARBITER
      // The pass arbiter grants nothing from the frame's last beat until the
      // build or scale pass that follows it has issued
      if (building && sample_end_pending) begin
        assert (u_arbiter.remain_q <= PASS_LEN_W'(1));
      end
      if (frame_taken && !sample_end_pending && !src_token.valid) begin
        assert (u_arbiter.remain_q == '0);
        assert (!u_cov_builder.release_q);
        for (int stage = 0; stage < WRITE_LATENCY; stage++) begin
          for (int slot = 0; slot <= stage; slot++) begin
            if (write_valid_q[stage] && !write_younger[stage]) begin
              assert (!engine_recent_q[slot]);
            end
          end
        end
      end
      for (int stage = 0; stage < WRITE_LATENCY; stage++) begin
        if (write_valid_q[stage]) begin
          assert (!engine_recent_q[stage]);
        end
      end
`endif

      // Writes on their way back
      for (int stage = 0; stage < WRITE_LATENCY; stage++) begin
        if (write_valid_q[stage]) begin
          assert (filling_q[write_ctx_q[stage]]);
          if (write_scale_q[stage]) begin
            assert (scaling && (write_ctx_q[stage] == scale_ctx));
          end else begin
            assert (building && (write_ctx_q[stage] == build_ctx));
          end
        end
      end
      // A scale pass's write comes back ahead of the next frame's build writes
      if (scaling && src_token.valid && (src_token.mode == PASS_BUILD)) begin
        assert (scale_writes == 2'd1);
      end
      for (int stage = 0; stage < WRITE_LATENCY; stage++) begin
        if (scaling && write_valid_q[stage] && !write_scale_q[stage]) begin
          assert (scale_later[stage]);
        end
      end
    end
  end
`endif

`ifdef COV_BUILDER_COVER
  // Both contexts fill, one after the other, in this environment
  logic [CONTEXTS-1:0] done_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_seen_q <= '0;
    end else begin
      done_seen_q <= done_seen_q | fill_done;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (done_seen_q == '1);
    end
  end
`endif

endmodule
