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
(
  input logic                      clk,
  input logic                      rst_n,
  input job_params_t               job_params,
  input logic                      fill_start,
  input logic                      job_flush,
  input logic                      fill_done,
  input logic                      sy_req_valid,
  input logic                      sy_req_ready,
  input logic        [ ADDR_W-1:0] sy_req_addr,
  input logic        [BEATS_W-1:0] sy_req_beats,
  input logic                      sy_data_valid,
  input logic                      sy_data_ready,
  input logic                      sy_data_last,
  input logic                      sy_wr_valid,
  input logic        [   WL_W-1:0] sy_wr_wordline,
  input sy_line_t                  sy_wr_line,
  input logic        [  ROW_W-1:0] data_row,
  input logic        [  ROW_W-1:0] data_group
);

  logic                   busy_q;
  logic        [HALF-1:0] written_q;
  int unsigned            wordlines;

  assign wordlines = (int'(job_params.sig_len) < HALF) ? int'(job_params.sig_len) : HALF;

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

  function automatic logic all_written(input logic [HALF-1:0] written, input int unsigned count);
    for (int unsigned w = 0; w < HALF; w++) begin
      if ((w < count) != written[w]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      written_q <= '0;
    end else if (job_flush) begin
      busy_q <= 1'b0;
    end else if (fill_start) begin
      busy_q    <= 1'b1;
      written_q <= '0;
    end else begin
      if (fill_done) begin
        busy_q <= 1'b0;
      end
      if (sy_wr_valid) begin
        written_q[sy_wr_wordline] <= 1'b1;
      end
    end
  end

  // Wordline writes
  wordline_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    sy_wr_valid |-> busy_q && !written_q[sy_wr_wordline] && (int'(sy_wr_wordline) < wordlines))
  else
    $error(
        "dmn_cov_loader_checker: wordline %0d written twice, out of range or outside a fill",
        sy_wr_wordline
    );

  absent_lanes_clear :
  assert property (@(posedge clk) disable iff (!rst_n) sy_wr_valid |-> absent_lanes_zero(
      sy_wr_wordline, sy_wr_line, job_params.sig_len
  ))
  else $error("dmn_cov_loader_checker: wordline %0d has data in an absent lane", sy_wr_wordline);

  done_after_every_wordline :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> busy_q && all_written(
      written_q, wordlines
  ))
  else $error("dmn_cov_loader_checker: fill_done with wordlines %b written", written_q);

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |=> !fill_done)
  else $error("dmn_cov_loader_checker: fill_done longer than one cycle");

  // Row requests
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sy_req_valid && !sy_req_ready && !job_flush
    |=> sy_req_valid && $stable(
      sy_req_addr
  ) && $stable(
      sy_req_beats
  ))
  else $error("dmn_cov_loader_checker: request dropped or changed before ready");

  // Rows end where their length says, in the lane group of column L-1
  row_ends_at_last_column :
  assert property (@(posedge clk) disable iff (!rst_n)
    sy_data_valid && sy_data_ready
    |-> (int'(data_group) <= (int'(job_params.sig_len) - 1) / 4)
        && (sy_data_last == (int'(data_group) == (int'(job_params.sig_len) - 1) / 4)))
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
                     && (int'(sy_req_beats) <= (int'(job_params.sig_len) + 3) / 4))
  else $error("dmn_cov_loader_checker: request %h/%0d", sy_req_addr, sy_req_beats);

endmodule

module dmn_result_writer_checker
  import dmn_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input job_params_t                job_params,
  input logic                       job_flush,
  input logic                       engine_gamma_rd_valid,
  input logic                       engine_gamma_wr_valid,
  input logic                       rec_valid,
  input logic                       rec_ready,
  input conv_record_t               rec,
  input logic                       results_start,
  input logic                       results_done,
  input logic         [COUNT_W-1:0] results_active_count,
  input logic         [COUNT_W-1:0] results_list_count,
  input logic                       results_overflow,
  input logic                       res_req_valid,
  input logic                       res_req_ready,
  input logic         [ ADDR_W-1:0] res_req_addr,
  input logic         [BEATS_W-1:0] res_req_beats,
  input logic                       res_data_valid,
  input logic                       res_data_ready,
  input logic         [ DATA_W-1:0] res_data,
  input logic                       port_record,
  input logic                       results_busy,
  input logic                       ram_en,
  input logic                       ram_we,
  input logic         [ USER_W-1:0] ram_addr,
  input gamma_t                     ram_wdata
);

  logic                      busy_q;
  logic                      list_seen_q;
  logic        [       15:0] list_user_q;
  logic        [        7:0] sweep_q;
  logic        [BEATS_W-1:0] beats_left_q;
  logic                      req_fire;
  logic                      beat_fire;
  list_entry_t               entry;

  assign req_fire  = res_req_valid && res_req_ready;
  assign beat_fire = res_data_valid && res_data_ready;
  assign entry     = list_entry_t'(res_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      list_seen_q  <= 1'b0;
      list_user_q  <= '0;
      sweep_q      <= '0;
      beats_left_q <= '0;
    end else if (job_flush) begin
      busy_q       <= 1'b0;
      sweep_q      <= '0;
      beats_left_q <= '0;
    end else begin
      if (results_start) begin
        busy_q      <= 1'b1;
        list_seen_q <= 1'b0;
      end else if (results_done) begin
        busy_q <= 1'b0;
      end
      if (beat_fire && !port_record) begin
        list_seen_q <= 1'b1;
        list_user_q <= entry.user;
      end
      if (rec_valid && rec_ready) begin
        sweep_q <= rec.sweep;
      end
      if (req_fire) begin
        beats_left_q <= res_req_beats;
      end else if (beat_fire) begin
        beats_left_q <= beats_left_q - BEATS_W'(1);
      end
    end
  end

  // Active list
  list_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire && !port_record && list_seen_q |-> entry.user > list_user_q)
  else $error("dmn_result_writer_checker: list entry %0d after %0d", entry.user, list_user_q);

  list_above_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire && !port_record
    |-> (entry.gamma > job_params.decision_threshold) && (entry.reserved_02 == '0)
        && (entry.reserved_hi == '0) && (int'(entry.user) < int'(job_params.num_users)))
  else $error("dmn_result_writer_checker: list entry %0d, γ̂ %h", entry.user, entry.gamma);

  counts_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) results_active_count >= results_list_count)
  else
    $error(
        "dmn_result_writer_checker: %0d active, %0d listed",
        results_active_count,
        results_list_count
    );

  counts_at_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    results_done |-> (int'(results_list_count) <= int'(job_params.list_capacity))
                     && (results_overflow == (results_active_count > results_list_count))
                     && (results_overflow || (results_active_count == results_list_count)))
  else
    $error(
        "dmn_result_writer_checker: %0d active, %0d listed, capacity %0d, overflow %0d",
        results_active_count,
        results_list_count,
        job_params.list_capacity,
        results_overflow
    );

  // Records
  records_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && rec_ready |-> (rec.sweep == 8'd1) || (rec.sweep == sweep_q + 8'd1))
  else $error("dmn_result_writer_checker: record of sweep %0d after sweep %0d", rec.sweep, sweep_q);

  record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready && !job_flush |=> rec_valid && $stable(
      rec
  ))
  else $error("dmn_result_writer_checker: record dropped or changed before ready");

  record_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_req_valid && port_record
    |-> (res_req_beats == BEATS_W'(1))
        && (res_req_addr == job_params.conv_base + ADDR_W'({sweep_q - 8'd1, 4'h0})))
  else $error("dmn_result_writer_checker: record of sweep %0d at %h", sweep_q, res_req_addr);

  // Write port
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_req_valid && !res_req_ready && !job_flush
    |=> res_req_valid && $stable(
      res_req_addr
  ) && $stable(
      res_req_beats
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

  // Start, done and the γ̂ port
  done_answers_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    results_done |-> busy_q && (beats_left_q == '0) && !res_req_valid)
  else $error("dmn_result_writer_checker: results_done with writes left");

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) results_done |=> !results_done)
  else $error("dmn_result_writer_checker: results_done longer than one cycle");

  engine_outside_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
    (engine_gamma_rd_valid || engine_gamma_wr_valid)
    |-> !results_busy && !(engine_gamma_rd_valid && engine_gamma_wr_valid))
  else
    $error("dmn_result_writer_checker: γ̂ port used during the scan or read and write at once");

  ram_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_en |-> $stable(
      ram_we
  ) && $stable(
      ram_addr
  ) && $stable(
      ram_wdata
  ))
  else $error("dmn_result_writer_checker: RAM inputs toggle while idle");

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

bind dmn_cov_loader dmn_cov_loader_checker u_cov_loader_checker (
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
  .sy_data_valid (sy_data_valid),
  .sy_data_ready (sy_data_ready),
  .sy_data_last  (sy_data_last),
  .sy_wr_valid   (sy_wr_valid),
  .sy_wr_wordline(sy_wr_wordline),
  .sy_wr_line    (sy_wr_line),
  .data_row      (data_row),
  .data_group    (ROW_W'(data_group))
);

bind dmn_result_writer dmn_result_writer_checker u_result_writer_checker (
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
  .res_data_valid       (res_data_valid),
  .res_data_ready       (res_data_ready),
  .res_data             (res_data),
  .port_record          (port_record_q),
  .results_busy         (results_busy_q),
  .ram_en               (ram_en),
  .ram_we               (ram_we),
  .ram_addr             (ram_addr),
  .ram_wdata            (ram_wdata)
);
