// Covariance builder control of the sample top
//
// Samples land in one of two y banks, one antenna a bank, so the build pass
// of antenna m reads its bank while antenna m+1 fills the other. The cycle
// after an antenna's last sample lands we issue its BUILD pass, W tokens on
// consecutive cycles, and after the engine has written the last wordline of
// the frame's M-th build pass we issue one SCALE pass. A job has one frame
// per access point, built and scaled in AP order into the AP's bank, and its
// fill is done when the last frame's scale pass reports its last Σ_y write.
// One frame is built at a time: a context's fill is armed at its fill start
// and again at each of its frames' scale passes, it builds once the front
// end opens that frame, and we give the front end room for another frame
// only when no frame is still building antennas. The window we give the
// engine's pass arbiter is released while the source stays silent, so that
// the other context keeps sweeping, and the stream then waits for the pass in
// flight.
module dmn_cov_builder
  import dmn_pkg::*;
#(
  // The parameter takes the package's value under the package's name
  /* verilator lint_off VARHIDDEN */
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  /* verilator lint_on VARHIDDEN */
  parameter int unsigned RELEASE_IDLE = 16
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
  input  job_params_t         [CONTEXTS-1:0]       job_params,
  input  logic                [CONTEXTS-1:0]       fill_start,
  input  logic                [CONTEXTS-1:0]       job_flush,
  input  logic                                     frame_open,
  input  ctx_t                                     frame_ctx,
  input  ap_bank_t                                 frame_ap,
  input  logic                [   ROW_W-1:0]       frame_row,
  output logic                                     frame_room,
  output logic                                     frame_room_next,
  input  logic                                     source_valid,
  input  logic                                     sample_valid,
  input  ctx_t                                     sample_ctx,
  input  logic                [   ROW_W-1:0]       sample_row,
  input  logic                                     sample_antenna_end,
  input  y_word_t                                  sample_word,
  input  logic                                     sample_saturated,
  output token_t                                   src_token,
  output y_line_t             [         1:0]       src_y_bank,
  output logic                                     src_flags_clear,
  output ctx_t                                     src_flags_ctx,
  output ap_bank_t                                 src_flags_bank,
  input  logic                                     src_write_last,
  input  logic                                     src_saturated,
  output logic                                     src_window_valid,
  output logic                [FRAME_WINDOW_W-1:0] src_window,
  input  logic                                     src_blocked,
  input  logic                                     src_room,
  output logic                [CONTEXTS-1:0]       fill_done,
  output logic                [CONTEXTS-1:0]       fill_saturated,
  output logic                                     busy
);

  // Job shapes, taken at each context's fill start
  logic       [CONTEXTS-1:0][L_W-1:0]  rows_q;
  logic       [CONTEXTS-1:0][WL_W-1:0] last_wordline_q;
  logic       [CONTEXTS-1:0][NBANKS_MAX-1:0][M_W-1:0] last_antenna_q;
  ap_bank_t   [CONTEXTS-1:0]           last_ap_q;

  // Fills: armed per context, one building antennas, one scaling
  logic       [CONTEXTS-1:0]           armed_q;
  logic                                build_q;
  ctx_t                                build_ctx_q;
  ap_bank_t                            build_ap_q;
  logic                                build_final;
  logic       [         M_W-1:0]       builds_done_q;
  logic                                bank_fill_q;
  logic                                scale_q;
  ctx_t                                scale_ctx_q;
  logic                                scale_final_q;
  logic                                flags_clear_q;
  ctx_t                                flags_ctx_q;
  ap_bank_t                            flags_bank_q;
  logic       [CONTEXTS-1:0]           fill_done_q;
  logic       [CONTEXTS-1:0]           saturated_q;
  y_line_t    [         1:0]           y_bank_q;
  logic                                frame_begin;
  logic                                frame_here;
  logic                                frame_building;
  logic                                frame_flows;
  logic                                build_write_last;
  logic                                last_build_write;

  // Pass generator
  logic                                pass_active_q;
  pass_mode_e                          pass_mode_q;
  ctx_t                                pass_ctx_q;
  logic       [        WL_W-1:0]       pass_wordline_q;
  logic                                pass_bank_q;
  ap_bank_t                            pass_ap_bank_q;
  token_t                              token_q;
  logic                                build_start;
  logic                                scale_start;
  logic                                pass_start;
  pass_mode_e                          start_mode;
  logic                                start_bank;
  logic       [        WL_W-1:0]       next_wordline;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_shape
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rows_q[c]          <= '0;
        last_wordline_q[c] <= '0;
        last_antenna_q[c]  <= '0;
        last_ap_q[c]       <= '0;
      end else if (fill_start[c]) begin
        rows_q[c] <= job_params[c].sig_len;
        last_wordline_q[c] <= (job_params[c].sig_len > L_W'(HALF))
            ? WL_W'(HALF - 1) : WL_W'(job_params[c].sig_len - L_W'(1));
        // An ordinary job has the descriptor's antennas as its one AP
        for (int unsigned ap = 0; ap < NBANKS_MAX; ap++) begin
          last_antenna_q[c][ap] <= ((job_params[c].num_aps == '0) ? job_params[c].num_antennas
                                    : job_params[c].aps[ap].num_antennas) - M_W'(1);
        end
        last_ap_q[c] <= (job_params[c].num_aps == '0) ? '0
                                                      : ap_bank_t'(job_params[c].num_aps - 1'b1);
      end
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

  // Frame hand-over. The front end takes the first beat of a frame in the
  // cycle we arm its build, so the build is set up before the first sample.
  // The next frame of the same job waits like another context's frame until
  // the building one has its scale pass.
  logic release_q;

  assign frame_building = !build_q || ((build_ctx_q == frame_ctx) && (build_ap_q == frame_ap));
  assign frame_here     = frame_open && frame_building;
  assign frame_flows    = frame_here && frame_room;

  if (CONTEXTS > 1) begin : g_room
    assign frame_room = frame_building && !release_q && src_room;
  end else begin : g_room_one
    assign frame_room = frame_building;
  end
  assign frame_begin = frame_flows && armed_q[frame_ctx] && !job_flush[frame_ctx];

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_armed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed_q[c] <= 1'b0;
      end else if (job_flush[c]) begin
        armed_q[c] <= 1'b0;
      end else if (fill_start[c]) begin
        armed_q[c] <= 1'b1;
      end else if (frame_begin && (frame_ctx == ctx_t'(c))) begin
        armed_q[c] <= 1'b0;
      end else if (scale_start && !build_final && (build_ctx_q == ctx_t'(c))) begin
        armed_q[c] <= 1'b1;
      end
    end
  end

  // Build and scale sequence. The scale pass of one context is issued before
  // the next context's first build, so a write while a context scales is the
  // end of its scale pass.
  assign build_write_last = src_write_last && !scale_q;
  assign last_build_write = build_q && build_write_last
                         && (builds_done_q == last_antenna_q[build_ctx_q][build_ap_q]);
  assign build_final      = (build_ap_q == last_ap_q[build_ctx_q]);
  assign build_start = build_q && sample_valid && sample_antenna_end;
  assign scale_start = last_build_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_q       <= 1'b0;
      build_ctx_q   <= '0;
      build_ap_q    <= '0;
      builds_done_q <= '0;
      bank_fill_q   <= 1'b0;
    end else if (build_q && job_flush[build_ctx_q]) begin
      build_q <= 1'b0;
    end else if (frame_begin) begin
      build_q       <= 1'b1;
      build_ctx_q   <= frame_ctx;
      build_ap_q    <= frame_ap;
      builds_done_q <= '0;
      bank_fill_q   <= 1'b0;
    end else if (build_q) begin
      if (last_build_write) begin
        build_q <= 1'b0;
      end else if (build_write_last) begin
        builds_done_q <= builds_done_q + M_W'(1);
      end
      if (sample_valid && sample_antenna_end) begin
        bank_fill_q <= !bank_fill_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q       <= 1'b0;
      scale_ctx_q   <= '0;
      scale_final_q <= 1'b0;
      fill_done_q   <= '0;
    end else begin
      fill_done_q <= '0;
      if (scale_q && job_flush[scale_ctx_q]) begin
        scale_q <= 1'b0;
      end else if (scale_start && !job_flush[build_ctx_q]) begin
        scale_q       <= 1'b1;
        scale_ctx_q   <= build_ctx_q;
        scale_final_q <= build_final;
      end else if (scale_q && src_write_last) begin
        scale_q                  <= 1'b0;
        fill_done_q[scale_ctx_q] <= scale_final_q;
      end
    end
  end

  // Pass generator: a pass never starts while another is issuing, because
  // an antenna takes at least L beats and a pass W <= L tokens. The next
  // frame may begin as the scale pass starts, and its first antenna lands
  // after the scale pass has issued because every frame of a job and both
  // contexts have the same L. A context with another L runs only once the
  // other holds no job. Every token carries the bank of its frame's AP.
  assign pass_start = (build_start || scale_start) && !job_flush[build_ctx_q];
  assign start_mode = scale_start ? PASS_SCALE : PASS_BUILD;
  assign start_bank = scale_start ? 1'b0 : bank_fill_q;
  assign next_wordline = pass_wordline_q + WL_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q   <= 1'b0;
      pass_mode_q     <= PASS_NONE;
      pass_ctx_q      <= '0;
      pass_wordline_q <= '0;
      pass_bank_q     <= 1'b0;
      pass_ap_bank_q  <= '0;
      token_q         <= '0;
    end else if (pass_start) begin
      pass_active_q   <= (last_wordline_q[build_ctx_q] != '0);
      pass_mode_q     <= start_mode;
      pass_ctx_q      <= build_ctx_q;
      pass_wordline_q <= '0;
      pass_bank_q     <= start_bank;
      pass_ap_bank_q  <= job_bank(build_ctx_q, build_ap_q);
      token_q <= wordline_token(start_mode, '0, last_wordline_q[build_ctx_q], rows_q[build_ctx_q],
                                start_bank);
      token_q.ctx     <= build_ctx_q;
      token_q.ap_bank <= job_bank(build_ctx_q, build_ap_q);
    end else if (job_flush[pass_ctx_q]) begin
      pass_active_q <= 1'b0;
      token_q.valid <= 1'b0;
    end else if (pass_active_q) begin
      pass_active_q   <= (next_wordline != last_wordline_q[pass_ctx_q]);
      pass_wordline_q <= next_wordline;
      token_q <= wordline_token(pass_mode_q, next_wordline, last_wordline_q[pass_ctx_q],
                                rows_q[pass_ctx_q], pass_bank_q);
      token_q.ctx     <= pass_ctx_q;
      token_q.ap_bank <= pass_ap_bank_q;
    end else begin
      token_q.valid <= 1'b0;
    end
  end

  // The written flags of a frame's bank are cleared behind the frame's
  // begin, at least L cycles before its first build token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_clear_q <= 1'b0;
      flags_ctx_q   <= '0;
      flags_bank_q  <= '0;
    end else begin
      flags_clear_q <= frame_begin;
      if (frame_begin) begin
        flags_ctx_q  <= frame_ctx;
        flags_bank_q <= job_bank(frame_ctx, frame_ap);
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_saturated
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        saturated_q[c] <= 1'b0;
      end else if (fill_start[c]) begin
        saturated_q[c] <= 1'b0;
      end else if ((sample_saturated && (sample_ctx == ctx_t'(c)))
                   || (src_saturated && (scale_ctx_q == ctx_t'(c)))) begin
        saturated_q[c] <= 1'b1;
      end
    end
  end

  // Window for the engine's pass arbiter: the cycles before our next token
  // at the earliest, counting from this cycle. Zero while a pass issues, and
  // zero from a frame's last beat until its scale pass has issued, because
  // the scale pass follows the engine's last build write.
  always_comb begin
    src_window_valid = (token_q.valid || build_q || frame_here) && !release_q;
    if (token_q.valid) begin
      src_window = '0;
    end else if (pass_start) begin
      src_window = FRAME_WINDOW_W'(1);
    end else if (build_q && !(frame_here && (frame_ctx == build_ctx_q))) begin
      src_window = '0;
    end else begin
      src_window = FRAME_WINDOW_W'(rows_q[frame_ctx]) - FRAME_WINDOW_W'(frame_row)
                 + FRAME_WINDOW_W'(1);
    end
  end

  // Window release. Once the source has offered nothing for RELEASE_IDLE
  // cycles of an open frame, with no source pass owed, and the window stops
  // a pass of the other context, we drop the window and hold tready low. The
  // release is registered, so the arbiter never grants on a beat taken in
  // the same cycle, and it ends the cycle after source_valid shows a beat.
  // In the sample top source_valid comes from the port register, one cycle
  // after the source offers.
  // From then on frame_room waits until the pass in flight ends before the
  // build of the antenna could start. A short gap never releases, so a
  // source with small gaps keeps its rate.
  if (CONTEXTS > 1) begin : g_release
    localparam int unsigned IDLE_W = $clog2(RELEASE_IDLE + 1);

    logic [IDLE_W-1:0] idle_q;
    logic              quiet;
    logic              release_next;

    assign quiet = frame_here && !source_valid && !token_q.valid && !pass_start
                && !sample_valid && !job_flush[frame_ctx];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_q    <= '0;
        release_q <= 1'b0;
      end else begin
        if (!quiet) begin
          idle_q <= '0;
        end else if (idle_q != IDLE_W'(RELEASE_IDLE)) begin
          idle_q <= idle_q + IDLE_W'(1);
        end
        release_q <= release_next;
      end
    end

    assign release_next = quiet && (release_q || ((idle_q == IDLE_W'(RELEASE_IDLE))
                                                  && src_blocked));

    // The front end registers the port's tready from this room, which
    // already sees a release that begins or ends at the coming edge
    assign frame_room_next = frame_building && !release_next && src_room;
  end else begin : g_release_one
    logic window_unused;

    assign release_q       = 1'b0;
    assign frame_room_next = frame_room;
    assign window_unused = ^{source_valid, src_blocked, src_room};
  end

  assign src_token       = token_q;
  assign src_y_bank      = y_bank_q;
  assign src_flags_clear = flags_clear_q;
  assign src_flags_ctx   = flags_ctx_q;
  assign src_flags_bank  = flags_bank_q;
  assign fill_done       = fill_done_q;
  assign fill_saturated  = saturated_q;
  assign busy            = (armed_q != '0) || build_q || scale_q || token_q.valid || flags_clear_q
                        || (fill_done_q != '0);

  logic job_params_unused;
  assign job_params_unused = ^job_params;

endmodule
