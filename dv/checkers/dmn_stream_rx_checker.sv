// Stream front end rules: frame owners in job order, each with its count of frames, ready for the
// port register's beat, and no beat lost while a context fills
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dmn_stream_rx_checker
  import dmn_pkg::*;
#(
  /* verilator lint_off VARHIDDEN */
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  /* verilator lint_on VARHIDDEN */
  localparam int unsigned DROPS_W = RING_IDX_W,
  localparam int unsigned OWNER_W = 1 + CTX_W + DROPS_W
) (
  input logic                                clk,
  input logic                                rst_n,
  input logic                                stream_enable,
  input job_params_t [CONTEXTS-1:0]          job_params,
  input logic        [CONTEXTS-1:0]          fill_start,
  input logic        [CONTEXTS-1:0]          job_flush,
  input logic        [CONTEXTS-1:0]          job_end,
  input logic                                frame_push,
  input logic                                frame_push_drop,
  input ctx_t                                frame_push_ctx,
  input logic        [AP_WORD_B_W-1:0]       frame_push_count,
  input logic        [CONTEXTS-1:0]          banks_held,
  input ctx_t                                frame_ctx,
  input ap_bank_t                            frame_ap,
  input logic                                frame_room,
  input logic                                frame_room_next,
  input logic                                port_valid,
  input logic                                port_ready,
  input logic                                port_last,
  input logic                                port_wanted,
  input logic                                sample_valid,
  input ctx_t                                sample_ctx,
  input logic                                sample_antenna_end,
  input logic        [CONTEXTS-1:0]          fill_error,
  input logic        [CONTEXTS-1:0]          fill,
  input logic        [CONTEXTS-1:0][OWNER_W-1:0] owners,
  input logic        [CONTEXTS-1:0][AP_WORD_B_W-1:0] owner_frames,
  input logic        [DROPS_W-1:0]           tail_drops
);

  localparam int DROP = -1;

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // Our own account: one entry a frame, in job order, each a context or a
  // drop, and the AP of each context's next frame
  int          frames_q[$];
  logic        fill_q[CONTEXTS];
  int unsigned frame_beats_q[CONTEXTS][NBANKS_MAX];
  int unsigned rows_q[CONTEXTS];
  int unsigned ap_q[CONTEXTS];
  int unsigned beat_q;
  int          head_q;
  logic        take_q;
  int          take_ctx_q;
  logic        take_bad_q;
  logic        take_row_end_q;
  logic        start_disabled_q[CONTEXTS];
  logic        running_disabled_q[CONTEXTS];

  int          head;
  logic        head_fill;
  logic        accept;
  logic        take;
  logic        drop_last;
  logic        ready_expected;
  logic        wanted_expected;
  logic        frame_last;
  int unsigned frame_beats;
  int unsigned run_longest;

  assign head           = head_q;
  assign head_fill      = (head >= 0) && fill_q[head] && banks_held[head];
  assign frame_beats    = (head >= 0) ? frame_beats_q[head][ap_q[head] % NBANKS_MAX] : 0;
  assign ready_expected = !stream_enable || (head == DROP) || (head_fill && frame_room);
  assign wanted_expected = (head == DROP) || (head_fill && frame_room_next);
  assign accept         = port_valid && port_ready;
  assign take           = accept && stream_enable && head_fill && frame_room;
  assign drop_last      = accept && stream_enable && (head == DROP) && port_last;
  assign frame_last     = (beat_q + 1 == frame_beats);

  // Owners, their frame counts and drop counts as the front end keeps them.
  // A job's frames follow each other, so a run of one context is one owner.
  function automatic logic [CONTEXTS-1:0][OWNER_W-1:0] packed_owners(
      output logic [CONTEXTS-1:0][AP_WORD_B_W-1:0] counts, output int tail, output int longest);
    logic [CONTEXTS-1:0][OWNER_W-1:0] result;
    int                               slot;
    int                               run;
    int                               last;
    result  = '0;
    counts  = '0;
    slot    = 0;
    run     = 0;
    longest = 0;
    last    = DROP;
    foreach (frames_q[index]) begin
      if (frames_q[index] == DROP) begin
        run++;
        longest = (run > longest) ? run : longest;
      end else if ((frames_q[index] == last) && (run == 0)) begin
        if ((slot > 0) && (slot <= CONTEXTS)) begin
          counts[slot-1] = counts[slot-1] + 1'b1;
        end
      end else begin
        if (slot < CONTEXTS) begin
          result[slot] = {1'b1, ctx_t'(frames_q[index]), DROPS_W'(run)};
          counts[slot] = AP_WORD_B_W'(1);
        end
        slot++;
        run = 0;
      end
      last = frames_q[index];
    end
    tail = run;
    return result;
  endfunction

  function automatic logic owns_frame(input int c);
    foreach (frames_q[index]) begin
      if (frames_q[index] == c) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic [CONTEXTS-1:0][OWNER_W-1:0] owners_expected;
  logic [CONTEXTS-1:0][AP_WORD_B_W-1:0] counts_expected;
  int                               tail_expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q.delete();
      for (int c = 0; c < CONTEXTS; c++) begin
        fill_q[c]           = 1'b0;
        rows_q[c]           = 1;
        ap_q[c]             = 0;
        for (int ap = 0; ap < NBANKS_MAX; ap++) begin
          frame_beats_q[c][ap] = 0;
        end
        start_disabled_q[c] = 1'b0;
        running_disabled_q[c] = 1'b0;
      end
      beat_q         = 0;
      head_q         = DROP - 1;
      owners_expected = '0;
      counts_expected = '0;
      tail_expected  = 0;
      run_longest    = 0;
      take_q         = 1'b0;
      take_ctx_q     = 0;
      take_bad_q     = 1'b0;
      take_row_end_q = 1'b0;
    end else begin
      // Values of this cycle, before the account moves on
      int   head_now;
      logic take_now;
      logic drop_last_now;
      logic frame_last_now;
      head_now       = head;
      take_now       = take;
      drop_last_now  = drop_last;
      frame_last_now = frame_last;

      take_q         = take_now && !job_flush[head_now];
      take_ctx_q     = head_now;
      take_bad_q     = port_last != frame_last_now;
      take_row_end_q = take_now && (((beat_q + 1) % rows_q[head_now]) == 0);

      // Head frame. The context keeps filling only into the next frame of its job.
      if (take_now) begin
        beat_q++;
        if (port_last) begin
          frames_q.pop_front();
          ap_q[head_now]++;
          beat_q = 0;
        end
        if ((port_last != frame_last_now)
            || (port_last && ((frames_q.size() == 0) || (frames_q[0] != head_now)))) begin
          fill_q[head_now] = 1'b0;
        end
      end
      if (drop_last_now) begin
        frames_q.pop_front();
      end

      // A job that ends turns its unfinished frames into drops, with two
      // contexts already at its flush
      for (int c = 0; c < CONTEXTS; c++) begin
        if (job_end[c] || ((CONTEXTS > 1) && job_flush[c])) begin
          foreach (frames_q[index]) begin
            if (frames_q[index] == c) begin
              frames_q[index] = DROP;
            end
          end
        end
      end

      // Each context owns the frames of at most one job, pushed after its
      // previous job ended. A job that holds banks has at most NBANKS frames.
      if (frame_push && stream_enable) begin
        push_counted : assert ((frame_push_count != '0)
                               && (frame_push_drop || (frame_push_count <= NBANKS)))
        else begin
          failures++;
          $error("dmn_stream_rx_checker: push of %0d frames, drop %0d", frame_push_count,
                 frame_push_drop);
        end
        if (!frame_push_drop) begin
          one_frame_each : assert (!owns_frame(int'(frame_push_ctx)))
          else begin
            failures++;
            $error("dmn_stream_rx_checker: second job's frames pushed for context %0d",
                   frame_push_ctx);
          end
        end
        for (int frame = 0; frame < int'(frame_push_count); frame++) begin
          frames_q.push_back(frame_push_drop ? DROP : int'(frame_push_ctx));
        end
      end

      // Nothing is dropped while the stream is disabled
      if (!stream_enable) begin
        for (int index = frames_q.size() - 1; index >= 0; index--) begin
          if (frames_q[index] == DROP) begin
            frames_q.delete(index);
          end
        end
      end

      // A fill that starts or runs while the stream is disabled ends with
      // an error, unless its job is flushed in that cycle
      for (int c = 0; c < CONTEXTS; c++) begin
        start_disabled_q[c] = fill_start[c] && !stream_enable && !job_flush[c];
        running_disabled_q[c] = fill_q[c] && !fill_start[c] && !stream_enable && !job_flush[c];
        if (job_flush[c]) begin
          fill_q[c] = 1'b0;
        end else if (fill_start[c]) begin
          fill_q[c] = stream_enable;
          rows_q[c] = int'(job_params[c].sig_len);
          ap_q[c]   = 0;
          for (int ap = 0; ap < NBANKS_MAX; ap++) begin
            frame_beats_q[c][ap] = int'(job_params[c].sig_len)
                * ((job_params[c].num_aps == '0) ? int'(job_params[c].num_antennas)
                                                 : int'(job_params[c].aps[ap].num_antennas));
          end
        end else if (!stream_enable) begin
          fill_q[c] = 1'b0;
        end
      end

      // Beat count of the frame at the head
      if (frames_q.size() == 0 || frames_q[0] != head_q) begin
        beat_q = 0;
      end
      head_q = (frames_q.size() != 0) ? frames_q[0] : DROP - 1;
      owners_expected = packed_owners(counts_expected, tail_expected, run_longest);
    end
  end

  // The ready for the port register's beat follows the ready rules, and so
  // does the wish for beats from which the port's tready is registered. The
  // port's own reset rule is checked on the port register. The reset is
  // sampled here rather than disabling the check, so the cycle in which the
  // block leaves reset is checked too.
  ready_rules: assert property (@(posedge clk)
    rst_n |-> port_ready == ready_expected)
    else begin
      failures++;
      $error("dmn_stream_rx_checker: port_ready %0d, expected %0d (enable %0d, head %0d, room %0d)",
             port_ready, ready_expected, stream_enable, head, frame_room);
    end

  // No beat is wished for while no job holds the next frame, so the port
  // takes none for a job that has no context yet
  wanted_rules: assert property (@(posedge clk)
    rst_n && stream_enable |-> port_wanted == wanted_expected)
    else begin
      failures++;
      $error("dmn_stream_rx_checker: port_wanted %0d, expected %0d (head %0d, room %0d)",
             port_wanted, wanted_expected, head, frame_room_next);
    end

  // One beat a clock while a frame flows to a context with room
  ready_while_flowing: assert property (@(posedge clk) disable iff (!rst_n)
    stream_enable && head_fill && frame_room |-> port_ready)
    else begin
      failures++;
      $error("dmn_stream_rx_checker: port_ready low while the frame of context %0d flows", head);
    end

  // Every beat taken goes on to the builder with its owner's context, or
  // ends that owner's job; no dropped beat reaches a context
  taken_beat_used: assert property (@(posedge clk) disable iff (!rst_n)
    take_q |-> (take_bad_q ? (fill_error[take_ctx_q] && !sample_valid)
                           : (sample_valid && (int'(sample_ctx) == take_ctx_q)
                              && !fill_error[take_ctx_q]
                              && (sample_antenna_end == take_row_end_q))))
    else begin
      failures++;
      $error("dmn_stream_rx_checker: beat taken for context %0d gave sample %0d of context %0d, error %b",
             take_ctx_q, sample_valid, sample_ctx, fill_error);
    end

  sample_from_take: assert property (@(posedge clk) disable iff (!rst_n)
    sample_valid |-> take_q)
    else begin
      failures++;
      $error("dmn_stream_rx_checker: sample without a beat taken for its context");
    end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    // A fill that starts with the stream disabled ends at once with an error
    disabled_start_error: assert property (@(posedge clk) disable iff (!rst_n)
      start_disabled_q[c] |-> fill_error[c])
      else begin
        failures++;
        $error("dmn_stream_rx_checker: context %0d filled with the stream disabled, no error", c);
      end

    // A fill that runs when the stream is disabled, in its frame or between
    // the frames of a cell-free job, ends in the next cycle with an error
    running_disabled_error: assert property (@(posedge clk) disable iff (!rst_n)
      fill[c] && !stream_enable && !job_flush[c] |=> fill_error[c] && !fill[c])
      else begin
        failures++;
        $error("dmn_stream_rx_checker: context %0d still fills with the stream disabled, error %0d",
               c, $sampled(fill_error[c]));
      end

    // The front end's fill is the one of our account
    fill_follows: assert property (@(posedge clk) disable iff (!rst_n)
      fill[c] == fill_q[c])
      else begin
        failures++;
        $error("dmn_stream_rx_checker: context %0d fill %0d, expected %0d", c, $sampled(fill[c]),
               $sampled(fill_q[c]));
      end

    error_from_take: assert property (@(posedge clk) disable iff (!rst_n)
      fill_error[c] |-> start_disabled_q[c] || running_disabled_q[c]
                        || (take_q && (take_ctx_q == c)))
      else begin
        failures++;
        $error("dmn_stream_rx_checker: stream error of context %0d without a bad beat", c);
      end

    // A job's completion never meets its own fill. A halt stops a filling
    // job with its flush in the same cycle, and the rest of its frame is
    // dropped as for any early end.
    end_outside_fill: assert property (@(posedge clk) disable iff (!rst_n)
      job_end[c] && !job_flush[c] |-> !fill_q[c])
      else begin
        failures++;
        $error("dmn_stream_rx_checker: completion of context %0d while it still fills", c);
      end

  end

  // The owner queue follows our account: owners in job order, the drops
  // ahead of each, and the drops after the last, none held at the maximum
  owner_queue: assert property (@(posedge clk) disable iff (!rst_n)
    (owners == owners_expected) && (owner_frames == counts_expected)
    && (int'(tail_drops) == tail_expected) && (run_longest < 2 ** DROPS_W - 1))
    else begin
      failures++;
      $error("dmn_stream_rx_checker: owners %h frames %h tail %0d, expected %h frames %h tail %0d",
             owners, owner_frames, tail_drops, owners_expected, counts_expected, tail_expected);
    end

  // A frame flows in AP order, and never to a job that does not hold its banks
  frame_in_order: assert property (@(posedge clk) disable iff (!rst_n)
    take |-> (int'(frame_ctx) == head) && (int'(frame_ap) == ap_q[head]) && banks_held[head])
    else begin
      failures++;
      $error("dmn_stream_rx_checker: beat of AP %0d taken for context %0d, expected AP %0d, banks %b",
             frame_ap, frame_ctx, ap_q[head], banks_held);
    end

  one_fill_start: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(fill_start))
    else begin
      failures++;
      $error("dmn_stream_rx_checker: fills of two contexts started in one cycle");
    end

  beats_bounded: assert property (@(posedge clk) disable iff (!rst_n)
    take |-> (beat_q < frame_beats))
    else begin
      failures++;
      $error("dmn_stream_rx_checker: beat %0d taken of a %0d-beat frame", beat_q + 1, frame_beats);
    end

  // Cover points
  cover_owed_two : cover property (@(posedge clk) disable iff (!rst_n) run_longest >= 2);

  cover_early_tlast : cover property (@(posedge clk) disable iff (!rst_n)
    take && port_last && !frame_last);

  cover_missing_tlast : cover property (@(posedge clk) disable iff (!rst_n)
    take && frame_last && !port_last);

  cover_fill_disabled : cover property (@(posedge clk) disable iff (!rst_n)
    (fill_start != '0) && !stream_enable);

  cover_running_disabled : cover property (@(posedge clk) disable iff (!rst_n)
    (fill != '0) && !stream_enable);

  cover_between_frames_disabled : cover property (@(posedge clk) disable iff (!rst_n)
    (head >= 0) && fill[head] && (ap_q[head] != 0) && (beat_q == 0) && !stream_enable);

  cover_owner_behind_drop : cover property (@(posedge clk) disable iff (!rst_n)
    owners_expected[0][OWNER_W-1] && (owners_expected[0][DROPS_W-1:0] != '0));

  cover_two_owners : cover property (@(posedge clk) disable iff (!rst_n)
    owners_expected[CONTEXTS-1][OWNER_W-1]);

  cover_later_frame : cover property (@(posedge clk) disable iff (!rst_n)
    take && (frame_ap != '0));

  cover_banks_wait : cover property (@(posedge clk) disable iff (!rst_n)
    (head >= 0) && fill_q[head] && !banks_held[head] && port_valid);

endmodule
