// Covariance builder rules: y bank reuse, pass timing, token order, frames in AP order and the
// arbiter's window
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dmn_cov_builder_checker
  import dmn_pkg::*;
#(
  /* verilator lint_off VARHIDDEN */
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
  /* verilator lint_on VARHIDDEN */
) (
  input logic                               clk,
  input logic                               rst_n,
  input job_params_t   [CONTEXTS-1:0]       job_params,
  input logic          [CONTEXTS-1:0]       fill_start,
  input logic          [CONTEXTS-1:0]       job_flush,
  input logic                               frame_begin,
  input ctx_t                               frame_ctx,
  input ap_bank_t                           frame_ap,
  input logic                               sample_valid,
  input ctx_t                               sample_ctx,
  input logic          [ROW_W-1:0]          sample_row,
  input logic                               sample_antenna_end,
  input logic                               bank_fill,
  input token_t                             src_token,
  input logic                               src_flags_clear,
  input ctx_t                               src_flags_ctx,
  input ap_bank_t                           src_flags_bank,
  input logic                               src_write_last,
  input logic                               src_window_valid,
  input logic          [FRAME_WINDOW_W-1:0] src_window,
  input logic                               frame_room,
  input logic                               window_release,
  input logic          [CONTEXTS-1:0]       fill_done
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // A pass whose last write the engine has yet to report
  typedef struct {
    int     ctx;
    int     ap;
    logic   scale;
    int     bank;
    longint start;
  } pass_t;

  longint      cycle = 0;
  longint      pass_start_q[2];
  int          pass_ctx_q[2];
  int          pass_frame_q[2];
  int          frame_q;
  logic [1:0]  pass_seen_q;
  logic [1:0]  pass_written_q;
  logic [1:0]  pending_q;
  logic        in_pass_q;
  int          pass_token_ctx_q;
  int unsigned wordline_q;
  logic        antenna_landed_q;
  logic        antenna_bank_q;
  int          antenna_ctx_q;
  pass_t       inflight_q[$];
  longint      free_until_q;

  // Per context, and per frame (AP) of its job
  logic        filling_q[CONTEXTS];
  int unsigned rows_q[CONTEXTS];
  int unsigned frames_q[CONTEXTS];
  int unsigned begun_q[CONTEXTS];
  int unsigned antennas_q[CONTEXTS][NBANKS_MAX];
  int unsigned build_writes_q[CONTEXTS][NBANKS_MAX];
  logic        building_q[CONTEXTS];
  logic        scale_issued_q[CONTEXTS][NBANKS_MAX];
  logic        scale_written_q[CONTEXTS][NBANKS_MAX];

  int unsigned rows;
  int unsigned wordlines;
  int unsigned position;
  int          token_ctx;
  int          token_ap;
  token_t      expected;

  // AP of a context's bank, the inverse of job_bank
  function automatic int bank_ap(input int c, input int bank);
    return (c == 0) ? bank : int'(NBANKS) - 1 - bank;
  endfunction

  function automatic logic frames_scaled(input int c);
    for (int ap = 0; ap < int'(frames_q[c]); ap++) begin
      if (!scale_written_q[c][ap]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  assign token_ctx = int'(src_token.ctx);
  assign token_ap  = bank_ap(token_ctx, int'(src_token.ap_bank));
  assign rows = rows_q[token_ctx];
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
      pass_start_q     = '{-1, -1};
      pass_ctx_q       = '{0, 0};
      pass_frame_q     = '{0, 0};
      frame_q          = 0;
      pass_seen_q      = '0;
      pass_written_q   = '0;
      pending_q        = '0;
      in_pass_q        = 1'b0;
      pass_token_ctx_q = 0;
      wordline_q       = 0;
      antenna_landed_q = 1'b0;
      antenna_bank_q   = 1'b0;
      antenna_ctx_q    = 0;
      free_until_q     = 0;
      inflight_q.delete();
      for (int c = 0; c < CONTEXTS; c++) begin
        filling_q[c]  = 1'b0;
        rows_q[c]     = 0;
        frames_q[c]   = 0;
        begun_q[c]    = 0;
        building_q[c] = 1'b0;
        for (int ap = 0; ap < NBANKS_MAX; ap++) begin
          antennas_q[c][ap]      = 0;
          build_writes_q[c][ap]  = 0;
          scale_issued_q[c][ap]  = 1'b0;
          scale_written_q[c][ap] = 1'b0;
        end
      end
    end else begin
      antenna_landed_q = sample_valid && sample_antenna_end && !job_flush[sample_ctx];
      antenna_bank_q   = bank_fill;
      antenna_ctx_q    = int'(sample_ctx);

      // The window promises that many cycles with no token, this one first
      if (src_window_valid && (cycle + longint'(src_window) > free_until_q)) begin
        free_until_q = cycle + longint'(src_window);
      end

      // One frame is built at a time
      if (src_token.valid && (src_token.mode == PASS_BUILD)) begin
        builds_one_frame : assert (!other_building(token_ctx))
        else begin
          failures++;
          $error("dmn_cov_builder_checker: build pass of context %0d while another builds",
                 token_ctx);
        end
      end

      if (frame_begin) begin
        frames_in_order : assert ((int'(frame_ap) == begun_q[frame_ctx])
                                  && (begun_q[frame_ctx] < frames_q[frame_ctx]))
        else begin
          failures++;
          $error("dmn_cov_builder_checker: frame of AP %0d begun for context %0d after %0d of %0d",
                 frame_ap, frame_ctx, begun_q[frame_ctx], frames_q[frame_ctx]);
        end
        begun_q[frame_ctx]++;
        frame_q++;
        pending_q = '0;
        building_q[frame_ctx] = 1'b1;
      end
      if (sample_valid && sample_antenna_end) begin
        pending_q[bank_fill] = 1'b1;
      end

      if (src_token.valid) begin
        in_pass_q  = !src_token.last;
        wordline_q = wordline_q + 1;
        pass_token_ctx_q = token_ctx;
        if (src_token.first) begin
          wordline_q = 1;
          if (src_token.mode == PASS_BUILD) begin
            pass_start_q[src_token.bank]   = cycle;
            pass_ctx_q[src_token.bank]     = token_ctx;
            pass_frame_q[src_token.bank]   = frame_q;
            pass_seen_q[src_token.bank]    = 1'b1;
            pass_written_q[src_token.bank] = 1'b0;
            pending_q[src_token.bank]      = 1'b0;
          end else begin
            scale_issued_q[token_ctx][token_ap % NBANKS_MAX] = 1'b1;
          end
        end
        if (src_token.last) begin
          inflight_q.push_back('{ctx: token_ctx, ap: token_ap % NBANKS_MAX,
                                 scale: src_token.mode == PASS_SCALE,
                                 bank: int'(src_token.bank),
                                 start: pass_start_q[src_token.bank]});
        end
      end

      // The engine reports the last writes of the passes in issue order
      if (src_write_last && inflight_q.size() != 0) begin
        pass_t done;
        done = inflight_q.pop_front();
        if (done.scale) begin
          scale_written_q[done.ctx][done.ap] = 1'b1;
        end else begin
          build_writes_q[done.ctx][done.ap]++;
          if (pass_start_q[done.bank] == done.start) begin
            pass_written_q[done.bank] = 1'b1;
          end
          if (build_writes_q[done.ctx][done.ap] == antennas_q[done.ctx][done.ap]) begin
            building_q[done.ctx] = 1'b0;
          end
        end
      end

      for (int c = 0; c < CONTEXTS; c++) begin
        if (job_flush[c]) begin
          filling_q[c]  = 1'b0;
          building_q[c] = 1'b0;
          if (pass_token_ctx_q == c) begin
            in_pass_q = 1'b0;
          end
          // The engine drops a flushed pass, which frees its bank
          for (int bank = 0; bank < 2; bank++) begin
            if (pass_ctx_q[bank] == c) begin
              pass_written_q[bank] = 1'b1;
            end
          end
          for (int index = inflight_q.size() - 1; index >= 0; index--) begin
            if (inflight_q[index].ctx == c) begin
              inflight_q.delete(index);
            end
          end
        end else if (fill_start[c]) begin
          filling_q[c]  = 1'b1;
          rows_q[c]     = int'(job_params[c].sig_len);
          frames_q[c]   = (job_params[c].num_aps == '0) ? 1 : int'(job_params[c].num_aps);
          begun_q[c]    = 0;
          building_q[c] = 1'b0;
          for (int ap = 0; ap < NBANKS_MAX; ap++) begin
            antennas_q[c][ap] = (job_params[c].num_aps == '0) ? int'(job_params[c].num_antennas)
                                : int'(job_params[c].aps[ap].num_antennas);
            build_writes_q[c][ap]  = 0;
            scale_issued_q[c][ap]  = 1'b0;
            scale_written_q[c][ap] = 1'b0;
          end
        end else if (fill_done[c]) begin
          filling_q[c] = 1'b0;
        end
      end
    end
  end

  function automatic logic other_building(input int c);
    for (int other = 0; other < CONTEXTS; other++) begin
      if (other != c && building_q[other]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Proved on the builder in dv/formal, with token_order and done_after_scale
  // The flags cleared are those of the bank of the frame just begun
  flags_clear_in_fill: assert property (@(posedge clk) disable iff (!rst_n)
    src_flags_clear |-> filling_q[src_flags_ctx] && (begun_q[src_flags_ctx] != 0)
                        && (src_flags_bank == job_bank(src_flags_ctx,
                                                       ap_bank_t'(begun_q[src_flags_ctx] - 1)))
                        && !(src_token.valid && (src_token.ap_bank == src_flags_bank)))
    else begin
      failures++;
      $error("dmn_cov_builder_checker: Σ⁻¹ flags of bank %0d (context %0d) cleared outside its frame or during its pass",
             src_flags_bank, src_flags_ctx);
    end

  // Every token carries the bank of its frame's AP; a build pass is of the
  // frame begun last
  token_bank: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid |-> (token_ap >= 0) && (token_ap < int'(frames_q[token_ctx]))
                        && ((src_token.mode != PASS_BUILD) || (token_ap + 1 == int'(begun_q[token_ctx]))))
    else begin
      failures++;
      $error("dmn_cov_builder_checker: token of context %0d in bank %0d (AP %0d), %0d frames begun",
             token_ctx, src_token.ap_bank, token_ap, begun_q[token_ctx]);
    end

  // Sample r of a bank stays until L + r cycles after the first token of
  // the pass that reads it; the next frame writes a bank only after the
  // engine has written the last pass on it; and no antenna lands on a bank
  // whose pass has not started
  bank_write_after_read: assert property (@(posedge clk) disable iff (!rst_n)
    sample_valid && pass_seen_q[bank_fill]
    |-> ((pass_frame_q[bank_fill] == frame_q)
         ? (cycle >= pass_start_q[bank_fill] + longint'(rows_q[sample_ctx]) + longint'(sample_row))
         : pass_written_q[bank_fill]))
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

  // The build pass follows the antenna's last sample by one cycle, with the
  // sample's context
  pass_after_antenna: assert property (@(posedge clk) disable iff (!rst_n)
    antenna_landed_q && !job_flush[antenna_ctx_q]
    |-> src_token.valid && src_token.first && (src_token.mode == PASS_BUILD)
        && (src_token.bank == antenna_bank_q) && (token_ctx == antenna_ctx_q))
    else begin
      failures++;
      $error("dmn_cov_builder_checker: no build pass the cycle after the antenna landed");
    end

  // Tokens: W on consecutive cycles, fields as the sequencer's own, and the
  // context of a fill
  token_order: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid |-> (src_token == expected) && filling_q[token_ctx]
                        && (!in_pass_q || (token_ctx == pass_token_ctx_q)))
    else begin
      failures++;
      $error("dmn_cov_builder_checker: token %p, expected %p in pass %0d", src_token, expected,
             in_pass_q);
    end

  token_run: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid && !src_token.last && !job_flush[src_token.ctx]
    |=> src_token.valid || job_flush[pass_token_ctx_q])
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

  // One scale pass a frame after its M_i build writes, and the fill is done
  // after the last frame's scale write
  scale_after_builds: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid && src_token.first && (src_token.mode == PASS_SCALE)
    |-> !scale_issued_q[token_ctx][token_ap % NBANKS_MAX]
        && (build_writes_q[token_ctx][token_ap % NBANKS_MAX]
            == antennas_q[token_ctx][token_ap % NBANKS_MAX]))
    else begin
      failures++;
      $error("dmn_cov_builder_checker: scale pass of context %0d AP %0d after %0d build writes",
             token_ctx, token_ap, build_writes_q[token_ctx][token_ap % NBANKS_MAX]);
    end

  build_after_scale: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid && (src_token.mode == PASS_BUILD)
    |-> !scale_issued_q[token_ctx][token_ap % NBANKS_MAX])
    else begin
      failures++;
      $error("dmn_cov_builder_checker: build pass of context %0d after its scale pass", token_ctx);
    end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    done_after_scale: assert property (@(posedge clk) disable iff (!rst_n)
      fill_done[c] |-> frames_scaled(c) && filling_q[c])
      else begin
        failures++;
        $error("dmn_cov_builder_checker: fill of context %0d done before its scale pass's last write",
               c);
      end
  end

  // No token inside a window the arbiter was given
  window_kept: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid |-> (cycle >= free_until_q)
                        && !(src_window_valid && (src_window != '0)))
    else begin
      failures++;
      $error("dmn_cov_builder_checker: token inside the window given to the arbiter (until cycle %0d)",
             free_until_q);
    end

  window_while_building: assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid || sample_valid |-> src_window_valid)
    else begin
      failures++;
      $error("dmn_cov_builder_checker: no window while a frame flows");
    end

  // A released window holds the stream, and is released only while no beat
  // or source pass is in flight
  release_holds_stream: assert property (@(posedge clk) disable iff (!rst_n)
    window_release |-> !frame_room && !src_window_valid && !sample_valid && !src_token.valid)
    else begin
      failures++;
      $error("dmn_cov_builder_checker: window released with a beat or source pass in flight");
    end

  release_of_two: assert property (@(posedge clk) disable iff (!rst_n)
    (CONTEXTS == 1) |-> !window_release)
    else begin
      failures++;
      $error("dmn_cov_builder_checker: window released with one context");
    end

  cover_window_released : cover property (@(posedge clk) disable iff (!rst_n)
    window_release ##1 !window_release);

  cover_later_frame : cover property (@(posedge clk) disable iff (!rst_n)
    frame_begin && (frame_ap != '0));

  cover_window_used : cover property (@(posedge clk) disable iff (!rst_n)
    src_token.valid && src_token.first && (cycle == free_until_q));

endmodule
