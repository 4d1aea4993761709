// Formal harness of dmn_stream_rx behind the port register: ready for the
// register's beat, the wish for beats, the frame-owner queue and the beats a
// job takes. A job's frames go to it in job order and AP order, only while
// it holds its banks, a dropped frame feeds no context, and a job that is
// flushed or ends early turns exactly its unfinished frames into drops and
// leaves the other's frame where it was. A fill that runs when the stream is
// disabled ends in the next cycle with an error. With one context the queue is
// driven as the job controller of one context drives it and must follow the
// owed-frame count.
module dmn_stream_rx_formal
  import dmn_pkg::*;
#(
  localparam int unsigned DROPS_W = RING_IDX_W,
  localparam int unsigned COUNT_W = DROPS_W + 2,
  localparam int unsigned FRAME_W = L_W + M_W
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic                               stream_enable,
  input job_params_t         [CONTEXTS-1:0] job_params,
  input logic                [CONTEXTS-1:0] fill_start,
  input logic                [CONTEXTS-1:0] job_flush,
  input logic                [CONTEXTS-1:0] job_end,
  input logic                               any_push,
  input logic                               any_push_drop,
  input ctx_t                               any_push_ctx,
  input logic             [AP_WORD_B_W-1:0] any_push_count,
  input logic                [CONTEXTS-1:0] banks_held,
  input logic                               any_room,
  input logic                               any_room_next,
  input logic                               port_valid,
  input logic                [STREAM_W-1:0] port_data,
  input logic                               port_last
);

  logic                frame_push;
  logic                frame_push_drop;
  ctx_t                frame_push_ctx;
  logic [AP_WORD_B_W-1:0] frame_push_count;
  logic                frame_room;
  logic                frame_room_next;
  logic                frame_open;
  ctx_t                frame_ctx;
  ap_bank_t            frame_ap;
  logic [   ROW_W-1:0] frame_row;
  logic                port_ready;
  logic                port_wanted;
  logic                sample_valid;
  ctx_t                sample_ctx;
  logic [   ROW_W-1:0] sample_row;
  logic                sample_antenna_end;
  y_word_t             sample_word;
  logic                sample_saturated;
  logic [CONTEXTS-1:0] fill_error;
  logic                busy;
  logic                fill_busy;

  dmn_stream_rx u_rx (
    .clk                (clk),
    .fill_clk           (clk),
    .rst_n              (rst_n),
    .stream_enable      (stream_enable),
    .job_params         (job_params),
    .fill_start         (fill_start),
    .job_flush          (job_flush),
    .job_end            (job_end),
    .frame_push         (frame_push),
    .frame_push_drop    (frame_push_drop),
    .frame_push_ctx     (frame_push_ctx),
    .frame_push_count   (frame_push_count),
    .banks_held         (banks_held),
    .frame_room         (frame_room),
    .frame_room_next    (frame_room_next),
    .frame_open         (frame_open),
    .frame_ctx          (frame_ctx),
    .frame_ap           (frame_ap),
    .frame_row          (frame_row),
    .port_valid         (port_valid),
    .port_data          (port_data),
    .port_last          (port_last),
    .port_ready         (port_ready),
    .port_wanted        (port_wanted),
    .sample_valid       (sample_valid),
    .sample_ctx         (sample_ctx),
    .sample_row         (sample_row),
    .sample_antenna_end (sample_antenna_end),
    .sample_word        (sample_word),
    .sample_saturated   (sample_saturated),
    .fill_error         (fill_error),
    .busy               (busy),
    .fill_busy          (fill_busy)
  );

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // Job control starts a fill only with checked parameters, one fill a
  // cycle and one a job, and never ends a job in the cycle its fill starts
  // or while it fills. A halt can end a filling job in the cycle of its
  // flush, which this proof leaves out because its induction then runs for
  // over half an hour; the simulations of the sample_halt tests and the
  // front end's checker cover it.
  logic [CONTEXTS-1:0] filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else begin
      filled_q <= (filled_q | fill_start) & ~job_end;
    end
  end

  // Fills that run with the stream disabled and no flush
  logic [CONTEXTS-1:0] disabled_fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_fill_q <= '0;
    end else begin
      disabled_fill_q <= u_rx.fill_q & ~job_flush & {CONTEXTS{!stream_enable}};
    end
  end

  always_comb begin
    if (rst_n) begin
      fill_in_job : assert ((u_rx.fill_q & ~filled_q) == '0);
      disabled_fill_ends : assert ((disabled_fill_q & ~(fill_error & ~u_rx.fill_q)) == '0);
    end
    assume ((fill_start & (fill_start - 1'b1)) == '0);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (fill_start[c]) begin
        assume (!filled_q[c]);
        assume ((job_params[c].sig_len >= L_W'(1)) && (job_params[c].sig_len <= L_W'(L_MAX)));
        assume ((job_params[c].num_antennas >= M_W'(1))
                && (job_params[c].num_antennas <= M_W'(M_MAX)));
        assume (job_params[c].num_aps <= APS_W'(NBANKS));
        for (int ap = 0; ap < NBANKS_MAX; ap++) begin
          assume ((job_params[c].aps[ap].num_antennas >= M_W'(1))
                  && (job_params[c].aps[ap].num_antennas <= M_W'(M_MAX)));
        end
        assume (!job_end[c]);
      end
      if (job_end[c]) begin
        assume (!u_rx.fill_q[c]);
      end
    end
  end

  // Shape and beats of the frame at the head, from the ports
  logic               accept;
  logic               take;
  logic [L_W-1:0]     length_q   [CONTEXTS];
  logic [M_W-1:0]     antennas_q [CONTEXTS][NBANKS];
  logic [FRAME_W-1:0] taken_q;
  logic [FRAME_W-1:0] frame_beats;
  logic [M_W-1:0]     head_antennas;

  assign accept = port_valid && port_ready;
  assign take   = u_rx.beat_take;
  assign head_antennas = antennas_q[frame_ctx][frame_ap % NBANKS];
  assign frame_beats = FRAME_W'(length_q[frame_ctx]) * FRAME_W'(head_antennas);

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        assert ((length_q[c] >= L_W'(1)) && (length_q[c] <= L_W'(L_MAX)));
        for (int ap = 0; ap < NBANKS; ap++) begin
          assert ((antennas_q[c][ap] >= M_W'(1)) && (antennas_q[c][ap] <= M_W'(M_MAX)));
        end
      end
    end
  end

  // The shape resets to one row of one antenna, as the front end's does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        length_q[c] <= L_W'(1);
        for (int ap = 0; ap < NBANKS; ap++) begin
          antennas_q[c][ap] <= M_W'(1);
        end
      end
      taken_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (fill_start[c]) begin
          length_q[c] <= job_params[c].sig_len;
          for (int ap = 0; ap < NBANKS; ap++) begin
            antennas_q[c][ap] <= (job_params[c].num_aps == '0) ? job_params[c].num_antennas
                                                               : job_params[c].aps[ap].num_antennas;
          end
        end
      end
      if (u_rx.head_removed || u_rx.head_next_frame) begin
        taken_q <= '0;
      end else if (take) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

`ifdef DMN_ONE_CONTEXT

  // One context: a job that starts its fill pushes its one frame, a job
  // that ends without a fill pushes the frames its descriptor names as
  // drops, the builder always has room and the job holds its bank
  logic job_filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_filled_q <= 1'b0;
    end else if (fill_start[0]) begin
      job_filled_q <= 1'b1;
    end else if (job_end[0]) begin
      job_filled_q <= 1'b0;
    end
  end

  assign frame_push      = fill_start[0] || (job_end[0] && !job_filled_q);
  assign frame_push_drop = !fill_start[0];
  assign frame_push_ctx  = '0;
  assign frame_push_count = fill_start[0] ? AP_WORD_B_W'(1) : any_push_count;
  assign frame_room      = 1'b1;
  assign frame_room_next = 1'b1;

  always_comb begin
    assume (any_push_count != '0);
    assume (banks_held == '1);
  end

  logic any_unused;
  assign any_unused = ^{any_push, any_push_drop, any_push_ctx, any_room, any_room_next};

  // The owed-frame count of the single-job front end: one owed frame for
  // every job that ends before its tlast, one less for every tlast dropped
  // while any is owed, held at the maximum and at zero while disabled
  logic               tlast_taken_q;
  logic               owed_add;
  logic               owed_drop;
  logic [DROPS_W-1:0] owed_q;
  logic               fill_q;
  logic               take_expected;

  logic [DROPS_W-1:0] owed_frames;

  assign owed_add      = job_end[0] && !tlast_taken_q && !(take_expected && port_last);
  assign owed_frames   = job_filled_q ? DROPS_W'(1) : DROPS_W'(any_push_count);
  assign owed_drop     = accept && stream_enable && (owed_q != '0) && port_last;
  assign take_expected = accept && stream_enable && (owed_q == '0) && fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlast_taken_q <= 1'b0;
      owed_q        <= '0;
      fill_q        <= 1'b0;
    end else begin
      if (job_end[0] || fill_start[0]) begin
        tlast_taken_q <= fill_start[0] && !stream_enable;
      end else if (take_expected && port_last) begin
        tlast_taken_q <= 1'b1;
      end

      // The count stays well below the maximum, where the front end holds it
      if (!stream_enable) begin
        owed_q <= '0;
      end else begin
        owed_q <= owed_q + (owed_add ? owed_frames : '0) - DROPS_W'(owed_drop);
      end

      if (job_flush[0]) begin
        fill_q <= 1'b0;
      end else if (fill_start[0]) begin
        fill_q <= stream_enable;
      end else if (!stream_enable) begin
        fill_q <= 1'b0;
      end else if (take_expected && (port_last || (taken_q + 1'b1 == frame_beats))) begin
        fill_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!rst_n) begin
      wanted_in_reset : assert (!port_wanted);
    end else begin
      ready_rules : assert (port_ready == (!stream_enable || (owed_q != '0) || fill_q));
      if (stream_enable) begin
        wanted_rules : assert (port_wanted == ((owed_q != '0) || fill_q));
      end
      take_follows : assert (take == take_expected);
      owed_bounded : assume (owed_q < DROPS_W'(2 ** DROPS_W - 64));
      owed_count : assert (u_rx.owner_q[0].drops + u_rx.tail_drops_q == owed_q);
      tlast_in_job : assert (!tlast_taken_q || job_filled_q);
      filled_alike : assert (job_filled_q == filled_q[0]);
      fill_before_tlast : assert (!fill_q || !tlast_taken_q);
      tail_alone : assert (!u_rx.owner_q[0].valid || (u_rx.tail_drops_q == '0));
      single_frame : assert ((u_rx.frames_q[0] == AP_WORD_B_W'(u_rx.owner_q[0].valid))
                             && (u_rx.head_ap_q == '0));
      owner_kept : assert (u_rx.owner_q[0].valid ? (u_rx.owner_q[0].ctx == '0)
                                                 : (u_rx.owner_q[0] == '0));
      fill_follows : assert (u_rx.fill_q[0] == fill_q);
      owner_while_filling : assert (!fill_q || u_rx.owner_q[0].valid);
      owner_untaken : assert (u_rx.owner_q[0].valid == (fill_q || (job_filled_q
                                                                   && !tlast_taken_q)));
      beats_bounded : assert (taken_q <= frame_beats);
      if (!u_rx.owner_q[0].valid || (u_rx.owner_q[0].drops != '0)) begin
        position_clear : assert ((u_rx.row_q == '0) && (u_rx.antenna_q == '0)
                                 && (taken_q == '0));
      end
      if (fill_q) begin
        beats_at_position : assert (taken_q == FRAME_W'(u_rx.antenna_q) * FRAME_W'(length_q[0])
                                               + FRAME_W'(u_rx.row_q));
        row_inside : assert (L_W'(u_rx.row_q) < length_q[0]);
        antenna_inside : assert (u_rx.antenna_q < antennas_q[0][0]);
        shape_kept : assert ((L_W'(u_rx.last_row_q[0]) + 1'b1 == length_q[0])
                             && (u_rx.last_antenna_q[0][0] + 1'b1 == antennas_q[0][0]));
      end
    end
  end

`else

  // Two contexts: the job controller pushes a context's frames only while
  // that context owns none, at most NBANKS of them for a job that runs and
  // up to 31 drops for a job that fails its checks. The builder's room and
  // the banks held are free.
  assign frame_push      = any_push;
  assign frame_push_drop = any_push_drop;
  assign frame_push_ctx  = any_push_ctx;
  assign frame_push_count = any_push_count;
  assign frame_room      = any_room;
  assign frame_room_next = any_room_next;

  // Our account: how many frames each context still owns, how many it was
  // pushed, which context was pushed first, and how many frames are dropped
  localparam int unsigned OWN_W = AP_WORD_B_W;

  logic [CONTEXTS-1:0] owns_q;
  logic [OWN_W-1:0]    owned_q  [CONTEXTS];
  logic [OWN_W-1:0]    pushed_q [CONTEXTS];
  logic [CONTEXTS-1:0] final_take;
  ctx_t                older_q;
  logic [COUNT_W-1:0]  drops_q;
  logic [CONTEXTS-1:0] tlast_take;
  logic [CONTEXTS-1:0] leave;
  logic [CONTEXTS-1:0] ends;
  logic [COUNT_W-1:0]  drops_next;
  logic [COUNT_W-1:0]  drops_kept;
  logic                dropped_q;
  logic [CONTEXTS-1:0] flushed_q;
  logic                taken_q_valid;
  ctx_t                taken_ctx_q;

  // A job gives up its frame at its flush or at its end, whichever comes
  // first
  assign leave = job_end | job_flush;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      owns_q[c] = (owned_q[c] != '0);
      tlast_take[c] = take && port_last && (frame_ctx == ctx_t'(c));
      final_take[c] = tlast_take[c] && (owned_q[c] == OWN_W'(1));
      ends[c] = leave[c] && owns_q[c] && !final_take[c];
    end
    drops_next = drops_q;
    if (accept && stream_enable && u_rx.head_drop && port_last) begin
      drops_next = drops_next - 1'b1;
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ends[c]) begin
        drops_next = drops_next + COUNT_W'(owned_q[c]) - COUNT_W'(tlast_take[c]);
      end
    end
    if (frame_push && frame_push_drop && stream_enable) begin
      drops_next = drops_next + COUNT_W'(frame_push_count);
    end
    drops_kept = stream_enable ? drops_next : '0;
    assume (drops_q < COUNT_W'(2 ** DROPS_W - 64));
    if (frame_push) begin
      assume (frame_push_count != '0);
    end
    if (frame_push && !frame_push_drop) begin
      assume (!owns_q[frame_push_ctx]);
      assume (frame_push_count <= OWN_W'(NBANKS));
    end
    // A job pushes its frame no later than its fill start
    for (int c = 0; c < CONTEXTS; c++) begin
      if (fill_start[c] && stream_enable) begin
        assume (owns_q[c] || (frame_push && !frame_push_drop && (frame_push_ctx == ctx_t'(c))));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        owned_q[c]  <= '0;
        pushed_q[c] <= '0;
      end
      older_q       <= '0;
      drops_q       <= '0;
      dropped_q     <= 1'b0;
      flushed_q     <= '0;
      taken_q_valid <= 1'b0;
      taken_ctx_q   <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (leave[c] || final_take[c]) begin
          owned_q[c] <= '0;
        end else if (tlast_take[c]) begin
          owned_q[c] <= owned_q[c] - 1'b1;
        end
      end
      if (frame_push && !frame_push_drop && stream_enable) begin
        owned_q[frame_push_ctx]  <= frame_push_count;
        pushed_q[frame_push_ctx] <= frame_push_count;
        // The older owner is the other context if it keeps a frame
        if (owns_q[!frame_push_ctx] && !final_take[!frame_push_ctx]
            && !leave[!frame_push_ctx]) begin
          older_q <= !frame_push_ctx;
        end else begin
          older_q <= frame_push_ctx;
        end
      end else if (owns_q[older_q] && (final_take[older_q] || leave[older_q])) begin
        older_q <= !older_q;
      end
      drops_q       <= drops_kept;
      dropped_q     <= accept && stream_enable && u_rx.head_drop;
      flushed_q     <= job_flush;
      if (frame_push && !frame_push_drop) begin
        flushed_q[frame_push_ctx] <= 1'b0;
      end
      taken_q_valid <= take && !job_flush[frame_ctx];
      taken_ctx_q   <= frame_ctx;
    end
  end

`ifdef STREAM_RX_OTHER_END
  // The flush or end of one job leaves the frame that flows to the other
  // where it was
  logic kept;

  assign kept = u_rx.head_deliver && u_rx.fill_q[frame_ctx] && !take && !job_end[frame_ctx]
             && !job_flush[frame_ctx] && ((leave & ~(CONTEXTS'(1) << frame_ctx)) != '0);
`endif

  logic [COUNT_W-1:0] drops_held;
  logic [CONTEXTS-1:0] held;

  always_comb begin
    drops_held = COUNT_W'(u_rx.tail_drops_q);
    held = '0;
    for (int index = 0; index < CONTEXTS; index++) begin
      drops_held = drops_held + COUNT_W'(u_rx.owner_q[index].drops);
      if (u_rx.owner_q[index].valid) begin
        held[u_rx.owner_q[index].ctx] = 1'b1;
      end
    end
  end

  always_comb begin
    if (!rst_n) begin
      wanted_in_reset : assert (!port_wanted);
    end else begin
      // No beat taken or wished for while no job holds a frame, or while
      // the head frame's job does not hold its banks; one a clock while a
      // frame flows to a context with its banks and room
      if (stream_enable && (drops_held == '0) && !u_rx.owner_q[0].valid) begin
        ready_empty : assert (!port_ready && !port_wanted);
      end
      if (stream_enable && u_rx.head_deliver && !banks_held[frame_ctx]) begin
        ready_banks : assert (!port_ready && !port_wanted);
      end
      if (stream_enable && u_rx.fill_q[frame_ctx] && u_rx.head_deliver && banks_held[frame_ctx]
          && frame_room) begin
        ready_flowing : assert (port_ready);
      end
      if (stream_enable && u_rx.fill_q[frame_ctx] && u_rx.head_deliver && banks_held[frame_ctx]
          && frame_room_next) begin
        wanted_flowing : assert (port_wanted);
      end
      // A wish only for a dropped frame or the frame of a filling context
      if (port_wanted) begin
        wanted_for_owner : assert (u_rx.head_drop || (u_rx.head_deliver
                                                     && u_rx.fill_q[frame_ctx]));
      end

      // Owners in job order, each context at most once with its frames
      // still owed, drops counted exactly
      owners_held : assert (held == owns_q);
      drops_count : assert (drops_held == drops_q);
      for (int index = 0; index < CONTEXTS; index++) begin
        if (u_rx.owner_q[index].valid) begin
          assert (u_rx.frames_q[index] == owned_q[u_rx.owner_q[index].ctx]);
          if (index != 0) begin
            assert (owned_q[u_rx.owner_q[index].ctx] == pushed_q[u_rx.owner_q[index].ctx]);
          end
        end else begin
          assert (u_rx.frames_q[index] == '0);
        end
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        assert ((owned_q[c] <= pushed_q[c]) && (pushed_q[c] <= OWN_W'(NBANKS)));
      end
      // The head's frames go in AP order
      if (u_rx.owner_q[0].valid) begin
        head_order : assert (OWN_W'(u_rx.head_ap_q) + owned_q[frame_ctx] == pushed_q[frame_ctx]);
      end else begin
        head_first : assert (u_rx.head_ap_q == '0);
      end
      if (u_rx.owner_q[0].valid && (u_rx.owner_q[0].drops != '0)) begin
        head_unstarted : assert (u_rx.head_ap_q == '0);
      end
      owners_packed : assert (u_rx.owner_q[1].valid ? (u_rx.owner_q[0].valid
                                 && (u_rx.owner_q[0].ctx != u_rx.owner_q[1].ctx))
                                                     : (u_rx.owner_q[1] == '0));
      if (!u_rx.owner_q[0].valid) begin
        owner_empty : assert (u_rx.owner_q[0] == '0);
      end
      if ((owns_q == '1)) begin
        head_is_older : assert (u_rx.owner_q[0].ctx == older_q);
      end

`ifdef STREAM_RX_OTHER_END
      if (kept) begin
        other_end_keeps_frame : assert (!u_rx.head_removed
                                         && (u_rx.owner_next[0] == u_rx.owner_q[0]));
      end
`endif

      // A frame feeds only the context at the head, one that has started
      // its fill; a dropped frame feeds none
      if (take) begin
        take_by_owner : assert (owns_q[frame_ctx] && u_rx.fill_q[frame_ctx]
                                && banks_held[frame_ctx]);
      end
      if (sample_valid) begin
        sample_of_take : assert (taken_q_valid && (sample_ctx == taken_ctx_q));
      end
      if (dropped_q) begin
        drop_feeds_none : assert (!sample_valid && (fill_error == '0));
      end

      if (!u_rx.owner_q[0].valid || (u_rx.owner_q[0].drops != '0) || !filled_q[frame_ctx]) begin
        position_clear : assert ((u_rx.row_q == '0) && (u_rx.antenna_q == '0)
                                 && (taken_q == '0));
      end
      if (u_rx.head_deliver && u_rx.fill_q[frame_ctx]) begin
        beats_at_position : assert (taken_q == FRAME_W'(u_rx.antenna_q)
                                               * FRAME_W'(length_q[frame_ctx])
                                               + FRAME_W'(u_rx.row_q));
        row_inside : assert (L_W'(u_rx.row_q) < length_q[frame_ctx]);
        antenna_inside : assert (u_rx.antenna_q < head_antennas);
      end
      // Labels are left off in loops, where they would repeat
      for (int c = 0; c < CONTEXTS; c++) begin
        if (u_rx.fill_q[c]) begin
          assert (owns_q[c]);
        end
        // The rest of a flushed job's frame is dropped from the next cycle
        if (flushed_q[c]) begin
          assert (!held[c]);
        end
        assert (L_W'(u_rx.last_row_q[c]) + 1'b1 == length_q[c]);
        for (int ap = 0; ap < NBANKS; ap++) begin
          assert (u_rx.last_antenna_q[c][ap] + 1'b1 == antennas_q[c][ap]);
        end
      end
    end
  end

`endif

endmodule
