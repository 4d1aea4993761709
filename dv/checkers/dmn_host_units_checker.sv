// Checkers for the signature store, the Σ_y loader and the result writer

module dmn_sig_store_checker
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input logic                                clk,
  input logic                                rst_n,
  input job_params_t [CONTEXTS-1:0]          ctx_params,
  input logic                                load_start,
  input ctx_t                                load_ctx,
  input logic        [CONTEXTS-1:0]          job_flush,
  input logic        [CONTEXTS-1:0]          sig_load_done,
  input sig_set_t                            sig_set,
  input logic                                sig_req_valid,
  input logic                                sig_req_ready,
  input logic        [ ADDR_W-1:0]           sig_req_addr,
  input logic        [BEATS_W-1:0]           sig_req_beats,
  input logic                                sig_data_valid,
  input logic                                sig_data_ready,
  input logic                                sig_data_last,
  input logic                                engine_sig_rd_valid,
  input logic                                loading,
  input ctx_t                                loading_ctx,
  input logic                                store_write,
  input logic        [ USER_W-1:0]           beat_user,
  input logic                                beat_odd,
  input logic                                ram_en,
  input logic                                ram_we,
  input logic        [ USER_W-1:0]           ram_addr,
  input sig_word_t                           ram_wdata
);

  function automatic logic same_set(input job_params_t first, input job_params_t second);
    return (first.sig_tag == second.sig_tag) && (first.sig_base == second.sig_base)
        && (first.num_users == second.num_users) && (first.sig_len == second.sig_len);
  endfunction

  job_params_t loading_params;

  assign loading_params = ctx_params[loading_ctx];

  // Set validity
  invalid_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
    (loading || store_write || (sig_data_valid && sig_data_ready)) |-> !sig_set.valid)
  else $error("dmn_sig_store_checker: signature set valid during a load");

  // A context joins only a load of its own set
  join_same_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_start && loading && !job_flush[loading_ctx]
    |-> same_set(ctx_params[load_ctx], loading_params))
  else $error("dmn_sig_store_checker: context %0d joins a load of another set", load_ctx);

  // DMA request
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_req_valid && !sig_req_ready && !job_flush[loading_ctx]
    |=> sig_req_valid && $stable(
      sig_req_addr
  ) && $stable(
      sig_req_beats
  ))
  else $error("dmn_sig_store_checker: request dropped or changed before ready");

  request_covers_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_req_valid |-> (sig_req_addr == loading_params.sig_base)
                      && (sig_req_beats == BEATS_W'({loading_params.num_users, 1'b0})))
  else
    $error(
        "dmn_sig_store_checker: request %h/%0d does not cover the set", sig_req_addr, sig_req_beats
    );

  last_beat_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_data_valid && sig_data_ready && sig_data_last
    |-> beat_odd && (K_W'(beat_user) == loading_params.num_users - K_W'(1)))
  else $error("dmn_sig_store_checker: last beat at user %0d", beat_user);

  // Start and done, per context
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_context
    logic busy_q;
    logic start;

    assign start = load_start && (load_ctx == ctx_t'(index));

    // Outstanding start, answered by a done or dropped by a flush
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q <= 1'b0;
      end else if (job_flush[index] || sig_load_done[index]) begin
        busy_q <= 1'b0;
      end else if (start) begin
        busy_q <= 1'b1;
      end
    end

    done_leaves_job_set :
    assert property (@(posedge clk) disable iff (!rst_n)
      sig_load_done[index] |-> sig_set.valid
                            && (sig_set.tag == ctx_params[index].sig_tag)
                            && (sig_set.base == ctx_params[index].sig_base)
                            && (sig_set.num_users == ctx_params[index].num_users)
                            && (sig_set.sig_len == ctx_params[index].sig_len))
    else $error("dmn_sig_store_checker: load done without context %0d's set resident", index);

    start_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_q)
    else $error("dmn_sig_store_checker: load_start of context %0d while its load runs", index);

    done_answers_start :
    assert property (@(posedge clk) disable iff (!rst_n) sig_load_done[index] |-> busy_q)
    else $error("dmn_sig_store_checker: sig_load_done of context %0d without load_start", index);

    done_is_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
      sig_load_done[index] |=> !sig_load_done[index])
    else $error("dmn_sig_store_checker: sig_load_done longer than one cycle");
  end

  // RAM port
  engine_reads_resident_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_sig_rd_valid |-> sig_set.valid && !store_write && !loading)
  else $error("dmn_sig_store_checker: engine read with no valid set or during a load");

  ram_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_en |-> $stable(
      ram_we
  ) && $stable(
      ram_addr
  ) && $stable(
      ram_wdata
  ))
  else $error("dmn_sig_store_checker: RAM inputs toggle while idle");

endmodule

module dmn_cov_loader_checker
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input logic                                     clk,
  input logic                                     rst_n,
  input job_params_t [CONTEXTS-1:0]               job_params,
  input logic        [CONTEXTS-1:0]               fill_start,
  input logic        [CONTEXTS-1:0]               job_flush,
  input logic        [CONTEXTS-1:0]               fill_done,
  input logic                                     sy_req_valid,
  input logic                                     sy_req_ready,
  input logic                      [ ADDR_W-1:0]  sy_req_addr,
  input logic                      [BEATS_W-1:0]  sy_req_beats,
  input ctx_t                                     sy_req_ctx,
  input logic                                     sy_data_valid,
  input logic                                     sy_data_ready,
  input logic                                     sy_data_last,
  input logic                                     sy_wr_valid,
  input ap_bank_t                                 sy_wr_bank,
  input logic                      [   WL_W-1:0]  sy_wr_wordline,
  input sy_line_t                                 sy_wr_line,
  input logic                      [  ROW_W-1:0]  data_row,
  input logic                      [  ROW_W-1:0]  data_group
);

  logic                   busy_q;
  ctx_t                   ctx_q;
  logic        [NBANKS_MAX-1:0][HALF-1:0] written_q;
  bank_mask_t             fill_banks;
  int unsigned            wordlines;
  job_params_t            params;
  logic                   start_any;
  ctx_t                   start_ctx;
  logic                   start_taken;
  logic                   fill_flush;

  assign params    = job_params[ctx_q];
  assign wordlines = (int'(params.sig_len) < HALF) ? int'(params.sig_len) : HALF;

  // Banks of the fill: one per access point, or the context's first bank
  always_comb begin
    fill_banks = '0;
    for (int ap = 0; ap < NBANKS; ap++) begin
      if ((ap == 0) || (ap < int'(params.num_aps))) begin
        fill_banks[job_bank(ctx_q, AP_BANK_W'(ap))] = 1'b1;
      end
    end
  end

  // A start of a context not flushed in the same cycle, the lowest first.
  // It is taken while no fill runs or in the cycle the running one is
  // flushed or done.
  always_comb begin
    start_ctx = '0;
    for (int ctx = CONTEXTS - 1; ctx >= 0; ctx--) begin
      if (fill_start[ctx] && !job_flush[ctx]) begin
        start_ctx = ctx_t'(ctx);
      end
    end
  end

  assign start_any   = |(fill_start & ~job_flush);
  assign fill_flush  = busy_q && job_flush[ctx_q];
  assign start_taken = start_any && (!busy_q || fill_flush || fill_done[ctx_q]);

  // Lanes that carry no element of wordline w must be zero
  function automatic logic absent_lanes_zero(input logic [WL_W-1:0] wordline, input sy_line_t line,
                                             input int unsigned sig_len);
    int unsigned w;
    logic        reflected;

    w         = int'(wordline);
    reflected = (LANES - 1 - w) < sig_len;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic native_lane;
      logic reflected_lane;

      native_lane    = (lane >= w) && (lane < sig_len);
      reflected_lane = reflected && (lane <= w) && (lane >= LANES - sig_len);
      if (!native_lane && !reflected_lane && (line[lane] != '0)) begin
        return 1'b0;
      end
      if ((lane == w) && !reflected && (line[lane].im != '0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic all_written(input logic [NBANKS_MAX-1:0][HALF-1:0] written,
                                       input bank_mask_t banks, input int unsigned count);
    for (int unsigned bank = 0; bank < NBANKS_MAX; bank++) begin
      for (int unsigned w = 0; w < HALF; w++) begin
        if ((banks[bank] && (w < count)) != written[bank][w]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      ctx_q     <= '0;
      written_q <= '0;
    end else if (start_taken) begin
      busy_q    <= 1'b1;
      ctx_q     <= start_ctx;
      written_q <= '0;
    end else if (fill_flush) begin
      busy_q <= 1'b0;
    end else begin
      if (fill_done[ctx_q]) begin
        busy_q <= 1'b0;
      end
      if (sy_wr_valid) begin
        written_q[sy_wr_bank][sy_wr_wordline] <= 1'b1;
      end
    end
  end

  // One fill at a time: the job controller starts the next one only after
  // the running one has ended or been flushed
  one_fill_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_any |-> !busy_q || fill_flush || fill_done[ctx_q])
  else $error("dmn_cov_loader_checker: fill started while the fill of context %0d runs", ctx_q);

  // Wordline writes
  wordline_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    sy_wr_valid |-> busy_q && !written_q[sy_wr_bank][sy_wr_wordline]
                    && (int'(sy_wr_wordline) < wordlines) && fill_banks[sy_wr_bank])
  else
    $error(
        "dmn_cov_loader_checker: wordline %0d of bank %0d written twice, out of range or outside a fill",
        sy_wr_wordline,
        sy_wr_bank
    );

  absent_lanes_clear :
  assert property (@(posedge clk) disable iff (!rst_n) sy_wr_valid |-> absent_lanes_zero(
      sy_wr_wordline, sy_wr_line, params.sig_len
  ))
  else $error("dmn_cov_loader_checker: wordline %0d has data in an absent lane", sy_wr_wordline);

  done_after_every_wordline :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fill_done != '0) |-> busy_q && (fill_done == (CONTEXTS'(1) << ctx_q))
                          && all_written(written_q, fill_banks, wordlines))
  else $error("dmn_cov_loader_checker: fill_done %b with wordlines %b written", fill_done,
              written_q);

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_done != '0) |=> (fill_done == '0))
  else $error("dmn_cov_loader_checker: fill_done longer than one cycle");

  // Row requests
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sy_req_valid && !sy_req_ready && !job_flush[sy_req_ctx]
    |=> sy_req_valid && $stable(
      sy_req_addr
  ) && $stable(
      sy_req_beats
  ) && $stable(
      sy_req_ctx
  ))
  else $error("dmn_cov_loader_checker: request dropped or changed before ready");

  // Rows end where their length says, in the lane group of column L-1
  row_ends_at_last_column :
  assert property (@(posedge clk) disable iff (!rst_n)
    sy_data_valid && sy_data_ready
    |-> (int'(data_group) <= (int'(params.sig_len) - 1) / 4)
        && (sy_data_last == (int'(data_group) == (int'(params.sig_len) - 1) / 4)))
  else
    $error(
        "dmn_cov_loader_checker: row %0d beat of lane group %0d, last %0d",
        data_row,
        data_group,
        sy_data_last
    );

  request_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    sy_req_valid |-> (sy_req_addr[3:0] == '0) && (sy_req_beats != '0)
                     && (int'(sy_req_beats) <= (int'(params.sig_len) + 3) / 4)
                     && (sy_req_ctx == ctx_q))
  else $error("dmn_cov_loader_checker: request %h/%0d of context %0d", sy_req_addr, sy_req_beats,
              sy_req_ctx);

endmodule

module dmn_result_writer_checker
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input logic                                      clk,
  input logic                                      rst_n,
  input job_params_t  [CONTEXTS-1:0]               job_params,
  input logic         [CONTEXTS-1:0]               job_flush,
  input logic         [CONTEXTS-1:0]               engine_gamma_rd_valid,
  input logic         [CONTEXTS-1:0]               engine_gamma_wr_valid,
  input logic         [CONTEXTS-1:0]               rec_valid,
  input logic         [CONTEXTS-1:0]               rec_ready,
  input conv_record_t [CONTEXTS-1:0]               rec,
  input logic         [CONTEXTS-1:0]               results_start,
  input logic         [CONTEXTS-1:0]               results_done,
  input logic         [CONTEXTS-1:0][COUNT_W-1:0]  results_active_count,
  input logic         [CONTEXTS-1:0][COUNT_W-1:0]  results_list_count,
  input logic         [CONTEXTS-1:0]               results_overflow,
  input logic                                      res_req_valid,
  input logic                                      res_req_ready,
  input logic                       [ ADDR_W-1:0]  res_req_addr,
  input logic                       [BEATS_W-1:0]  res_req_beats,
  input ctx_t                                      res_req_ctx,
  input logic                                      res_data_valid,
  input logic                                      res_data_ready,
  input logic                       [ DATA_W-1:0]  res_data,
  input logic                                      port_record,
  input logic                                      results_busy,
  input ctx_t                                      scan_ctx,
  input logic         [CONTEXTS-1:0]               ram_en,
  input logic         [CONTEXTS-1:0]               ram_we,
  input logic         [CONTEXTS-1:0][ USER_W-1:0]  ram_addr,
  input gamma_t       [CONTEXTS-1:0]               ram_wdata
);

  typedef struct {
    logic        list;
    ctx_t        ctx;
    logic [7:0]  sweep;
  } request_t;

  logic         [CONTEXTS-1:0]       busy_q;
  logic         [CONTEXTS-1:0]       list_seen_q;
  logic         [CONTEXTS-1:0][15:0] list_user_q;
  logic         [CONTEXTS-1:0][ 7:0] sweep_q;
  logic         [BEATS_W-1:0]        beats_left_q;
  logic                              req_fire;
  logic                              beat_fire;
  list_entry_t                       entry;
  conv_record_t                      record;
  job_params_t                       port_params;
  logic         [CONTEXTS-1:0]       port_flush;

  // Requests raised and not yet served, in the order raised
  request_t                          pending[$];
  request_t                          pending_head;
  logic                              pending_known;

  assign req_fire    = res_req_valid && res_req_ready;
  assign beat_fire   = res_data_valid && res_data_ready;
  assign entry       = list_entry_t'(res_data);
  assign record      = conv_record_t'(res_data);
  assign port_params = job_params[res_req_ctx];
  assign port_flush  = job_flush & (CONTEXTS'(1) << res_req_ctx);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= '0;
      list_seen_q  <= '0;
      list_user_q  <= '0;
      sweep_q      <= '0;
      beats_left_q <= '0;
      pending.delete();
    end else begin
      // A served record leaves the queue once its request is taken, a list
      // when its done pulse is out
      if (req_fire && port_record && pending.size() != 0) begin
        void'(pending.pop_front());
      end
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (results_done[ctx] && pending.size() != 0 && pending[0].list
            && pending[0].ctx == ctx_t'(ctx)) begin
          void'(pending.pop_front());
        end
      end
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (rec_valid[ctx] && rec_ready[ctx] && !job_flush[ctx]) begin
          pending.push_back('{list: 1'b0, ctx: ctx_t'(ctx), sweep: rec[ctx].sweep});
        end
      end
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (results_start[ctx] && !job_flush[ctx]) begin
          pending.push_back('{list: 1'b1, ctx: ctx_t'(ctx), sweep: '0});
        end
        if (job_flush[ctx]) begin
          for (int index = pending.size() - 1; index >= 0; index--) begin
            if (pending[index].ctx == ctx_t'(ctx)) begin
              pending.delete(index);
            end
          end
        end
      end

      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (job_flush[ctx]) begin
          busy_q[ctx]  <= 1'b0;
          sweep_q[ctx] <= '0;
        end else begin
          if (results_start[ctx]) begin
            busy_q[ctx]      <= 1'b1;
            list_seen_q[ctx] <= 1'b0;
          end else if (results_done[ctx]) begin
            busy_q[ctx] <= 1'b0;
          end
          if (beat_fire && !port_record && res_req_ctx == ctx_t'(ctx)) begin
            list_seen_q[ctx] <= 1'b1;
            list_user_q[ctx] <= entry.user;
          end
          if (rec_valid[ctx] && rec_ready[ctx]) begin
            sweep_q[ctx] <= rec[ctx].sweep;
          end
        end
      end
      if (port_flush != '0) begin
        beats_left_q <= '0;
      end else if (req_fire) begin
        beats_left_q <= res_req_beats;
      end else if (beat_fire) begin
        beats_left_q <= beats_left_q - BEATS_W'(1);
      end
    end
    pending_known = (pending.size() != 0);
    pending_head  = pending_known ? pending[0] : '{list: 1'b0, ctx: '0, sweep: '0};
  end

  // One request at a time, in the order raised
  request_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_req_valid |-> pending_known && (pending_head.list == !port_record)
                      && (pending_head.ctx == res_req_ctx))
  else
    $error(
        "dmn_result_writer_checker: %s of context %0d written ahead of the %s of context %0d",
        port_record ? "record" : "list",
        res_req_ctx,
        pending_head.list ? "list" : "record",
        pending_head.ctx
    );

  // Active list
  list_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire && !port_record && list_seen_q[res_req_ctx]
    |-> entry.user > list_user_q[res_req_ctx])
  else $error("dmn_result_writer_checker: list entry %0d after %0d", entry.user,
              list_user_q[res_req_ctx]);

  list_above_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire && !port_record
    |-> (entry.gamma > port_params.decision_threshold) && (entry.second_gamma <= entry.gamma)
        && (entry.reserved_08 == '0) && (entry.reserved_hi == '0)
        && (int'(entry.user) < (int'(port_params.num_users) >> port_params.log2_sigs)))
  else $error("dmn_result_writer_checker: list entry %0d, γ̂ %h and %h", entry.user, entry.gamma,
              entry.second_gamma);

  // Data value, count and second γ̂ are zero at S = 1; above it the user has
  // at least its largest signature above the threshold
  list_grouping :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire && !port_record
    |-> (port_params.log2_sigs == '0)
        ? ((entry.data == '0) && (entry.sig_count == '0) && (entry.second_gamma == '0))
        : ((int'(entry.data) < (1 << port_params.log2_sigs)) && (entry.sig_count != '0)
           && (int'(entry.sig_count) <= (1 << port_params.log2_sigs))))
  else $error("dmn_result_writer_checker: list entry %0d with data %0d, count %0d at log2 S %0d",
              entry.user, entry.data, entry.sig_count, port_params.log2_sigs);

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    counts_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
      results_active_count[ctx] >= results_list_count[ctx])
    else
      $error(
          "dmn_result_writer_checker: %0d active, %0d listed",
          results_active_count[ctx],
          results_list_count[ctx]
      );

    counts_at_done :
    assert property (@(posedge clk) disable iff (!rst_n)
      results_done[ctx]
      |-> (int'(results_list_count[ctx]) <= int'(job_params[ctx].list_capacity))
          && (results_overflow[ctx] == (results_active_count[ctx] > results_list_count[ctx]))
          && (results_overflow[ctx] || (results_active_count[ctx] == results_list_count[ctx])))
    else
      $error(
          "dmn_result_writer_checker: %0d active, %0d listed, capacity %0d, overflow %0d",
          results_active_count[ctx],
          results_list_count[ctx],
          job_params[ctx].list_capacity,
          results_overflow[ctx]
      );

    records_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[ctx] && rec_ready[ctx]
      |-> (rec[ctx].sweep == 8'd1) || (rec[ctx].sweep == sweep_q[ctx] + 8'd1))
    else
      $error("dmn_result_writer_checker: record of sweep %0d after sweep %0d", rec[ctx].sweep,
             sweep_q[ctx]);

    record_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[ctx] && !rec_ready[ctx] && !job_flush[ctx] |=> rec_valid[ctx] && $stable(
        rec[ctx]
    ))
    else $error("dmn_result_writer_checker: record dropped or changed before ready");

    done_answers_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      results_done[ctx] |-> busy_q[ctx] && !(res_req_ctx == ctx_t'(ctx) && (beats_left_q != '0))
                            && !(res_req_valid && res_req_ctx == ctx_t'(ctx)))
    else $error("dmn_result_writer_checker: results_done of context %0d with writes left", ctx);

    done_is_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) results_done[ctx] |=> !results_done[ctx])
    else $error("dmn_result_writer_checker: results_done longer than one cycle");

    engine_outside_scan :
    assert property (@(posedge clk) disable iff (!rst_n)
      (engine_gamma_rd_valid[ctx] || engine_gamma_wr_valid[ctx])
      |-> !(results_busy && scan_ctx == ctx_t'(ctx))
          && !(engine_gamma_rd_valid[ctx] && engine_gamma_wr_valid[ctx]))
    else
      $error("dmn_result_writer_checker: γ̂ port used during the scan or read and write at once");

    ram_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) !ram_en[ctx] |-> $stable(
        ram_we[ctx]
    ) && $stable(
        ram_addr[ctx]
    ) && $stable(
        ram_wdata[ctx]
    ))
    else $error("dmn_result_writer_checker: RAM inputs toggle while idle");
  end : g_ctx

  // Records
  record_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_req_valid && port_record
    |-> (res_req_beats == BEATS_W'(1)) && pending_known
        && (res_req_addr == port_params.conv_base + ADDR_W'({pending_head.sweep - 8'd1, 4'h0})))
  else $error("dmn_result_writer_checker: record of sweep %0d at %h", pending_head.sweep,
              res_req_addr);

  // Write port
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_req_valid && !res_req_ready && !job_flush[res_req_ctx]
    |=> res_req_valid && $stable(
      res_req_addr
  ) && $stable(
      res_req_beats
  ) && $stable(
      res_req_ctx
  ))
  else $error("dmn_result_writer_checker: request dropped or changed before ready");

  request_in_256_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_req_valid |-> (res_req_addr[3:0] == '0) && (res_req_beats != '0)
                      && (int'(res_req_addr[7:4]) + int'(res_req_beats) <= BURST_MAX))
  else $error("dmn_result_writer_checker: request %h/%0d", res_req_addr, res_req_beats);

  beats_follow_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_data_valid |-> (beats_left_q != '0) && !res_req_valid)
  else $error("dmn_result_writer_checker: data beat beyond its request");

  request_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n) res_req_valid |-> (beats_left_q == '0))
  else $error("dmn_result_writer_checker: request before the previous beats");

endmodule

bind dmn_sig_store dmn_sig_store_checker #(
  .CONTEXTS(CONTEXTS)
) u_sig_store_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .ctx_params         (ctx_params),
  .load_start         (load_start),
  .load_ctx           (load_ctx),
  .job_flush          (job_flush),
  .sig_load_done      (sig_load_done),
  .sig_set            (sig_set),
  .sig_req_valid      (sig_req_valid),
  .sig_req_ready      (sig_req_ready),
  .sig_req_addr       (sig_req_addr),
  .sig_req_beats      (sig_req_beats),
  .sig_data_valid     (sig_data_valid),
  .sig_data_ready     (sig_data_ready),
  .sig_data_last      (sig_data_last),
  .engine_sig_rd_valid(engine_sig_rd_valid),
  .loading            (load_state_q != LOAD_IDLE),
  .loading_ctx        (loading_ctx_q),
  .store_write        (store_write_q),
  .beat_user          (beat_user_q),
  .beat_odd           (beat_odd_q),
  .ram_en             (ram_en),
  .ram_we             (ram_we),
  .ram_addr           (ram_addr),
  .ram_wdata          (store_word_q)
);

bind dmn_cov_loader dmn_cov_loader_checker #(
  .CONTEXTS (CONTEXTS)
) u_cov_loader_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .job_params    (job_params),
  .fill_start    (fill_start),
  .job_flush     (job_flush),
  .fill_done     (fill_done),
  .sy_req_valid  (sy_req_valid),
  .sy_req_ready  (sy_req_ready),
  .sy_req_addr   (sy_req_addr),
  .sy_req_beats  (sy_req_beats),
  .sy_req_ctx    (sy_req_ctx),
  .sy_data_valid (sy_data_valid),
  .sy_data_ready (sy_data_ready),
  .sy_data_last  (sy_data_last),
  .sy_wr_valid   (sy_wr_valid),
  .sy_wr_bank    (sy_wr_bank),
  .sy_wr_wordline(sy_wr_wordline),
  .sy_wr_line    (sy_wr_line),
  .data_row      (data_row),
  .data_group    (ROW_W'(data_group))
);

bind dmn_result_writer dmn_result_writer_checker #(
  .CONTEXTS (CONTEXTS)
) u_result_writer_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .job_params           (job_params),
  .job_flush            (job_flush),
  .engine_gamma_rd_valid(engine_gamma_rd_valid),
  .engine_gamma_wr_valid(engine_gamma_wr_valid),
  .rec_valid            (rec_valid),
  .rec_ready            (rec_ready),
  .rec                  (rec),
  .results_start        (results_start),
  .results_done         (results_done),
  .results_active_count (results_active_count),
  .results_list_count   (results_list_count),
  .results_overflow     (results_overflow),
  .res_req_valid        (res_req_valid),
  .res_req_ready        (res_req_ready),
  .res_req_addr         (res_req_addr),
  .res_req_beats        (res_req_beats),
  .res_req_ctx          (res_req_ctx),
  .res_data_valid       (res_data_valid),
  .res_data_ready       (res_data_ready),
  .res_data             (res_data),
  .port_record          (port_record_q),
  .results_busy         (results_busy_q),
  .scan_ctx             (scan_ctx_q),
`ifdef DMN_ONE_CONTEXT
  .ram_en               (g_store[0].ram_en),
  .ram_we               (g_store[0].ram_we),
  .ram_addr             (g_store[0].ram_addr),
  .ram_wdata            (g_store[0].ram_wdata)
`else
  .ram_en               ({g_store[1].ram_en, g_store[0].ram_en}),
  .ram_we               ({g_store[1].ram_we, g_store[0].ram_we}),
  .ram_addr             ({g_store[1].ram_addr, g_store[0].ram_addr}),
  .ram_wdata            ({g_store[1].ram_wdata, g_store[0].ram_wdata})
`endif
);
