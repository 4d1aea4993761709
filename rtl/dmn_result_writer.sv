// Result writer: γ̂ store, convergence records and the active-user list
//
// The γ̂ store is a single-port RAM that the engine reads and writes during
// the sweeps. Each convergence record the engine hands over is written out as
// a one-beat request as soon as the write port is free. After results_start
// we stream the store one user a cycle, count every γ̂ above the decision
// threshold and queue list entries up to the capacity in a FIFO, from which
// bursts of up to 16 beats are sent that end on 256-byte boundaries.
module dmn_result_writer
  import dmn_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  job_params_t                job_params,
  input  logic                       job_flush,
  output logic                       writer_busy,
  input  logic                       gamma_ram_quiet,
  input  logic                       engine_gamma_rd_valid,
  input  logic         [ USER_W-1:0] engine_gamma_rd_user,
  output gamma_t                     engine_gamma_rd_data,
  input  logic                       engine_gamma_wr_valid,
  input  logic         [ USER_W-1:0] engine_gamma_wr_user,
  input  gamma_t                     engine_gamma_wr_data,
  input  logic                       rec_valid,
  output logic                       rec_ready,
  input  conv_record_t               rec,
  input  logic                       results_start,
  output logic                       results_done,
  output logic         [COUNT_W-1:0] results_active_count,
  output logic         [COUNT_W-1:0] results_list_count,
  output logic                       results_overflow,
  output logic                       res_req_valid,
  input  logic                       res_req_ready,
  output logic         [ ADDR_W-1:0] res_req_addr,
  output logic         [BEATS_W-1:0] res_req_beats,
  output logic                       res_data_valid,
  input  logic                       res_data_ready,
  output logic         [ DATA_W-1:0] res_data,
  output logic         [ STRB_W-1:0] res_strb
);

  localparam int unsigned LIST_FIFO_DEPTH = 32;
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_FIFO_DEPTH + 1);
  localparam int unsigned BURST_W = $clog2(BURST_MAX + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned BURST_SHIFT = $clog2(BURST_MAX);

  typedef struct packed {
    logic [USER_W-1:0] user;
    gamma_t            gamma;
  } list_item_t;

  typedef enum logic [1:0] {
    PORT_IDLE    = 2'd0,
    PORT_REQUEST = 2'd1,
    PORT_DATA    = 2'd2
  } port_state_e;

  logic                            job_params_unused;

  // γ̂ RAM port
  logic                            ram_en;
  logic                            ram_we;
  logic         [      USER_W-1:0] ram_addr;
  gamma_t                          ram_wdata;
  gamma_t                          ram_rdata;
  logic                            ram_we_hold_q;
  logic         [      USER_W-1:0] ram_addr_hold_q;
  gamma_t                          ram_wdata_hold_q;

  // Scan pipeline
  logic                            results_busy_q;
  logic                            scan_active_q;
  logic         [      USER_W-1:0] scan_user_q;
  logic                            scan_room;
  logic                            scan_read;
  logic                            scan_done;
  logic                            s1_valid_q;
  logic         [      USER_W-1:0] s1_user_q;
  logic                            s2_valid_q;
  logic                            s2_above_q;
  logic         [      USER_W-1:0] s2_user_q;
  gamma_t                          s2_gamma_q;
  logic                            s2_hit;
  logic                            list_room;
  logic                            list_push;
  logic         [     COUNT_W-1:0] active_count_q;
  logic         [     COUNT_W-1:0] list_count_q;
  logic                            overflow_q;
  logic                            results_done_q;

  // List FIFO and bursts
  list_item_t                      list_push_item;
  list_item_t                      list_head;
  logic                            list_pop;
  logic                            list_fifo_pop;
  logic                            list_fifo_full_unused;
  logic                            list_fifo_empty;
  logic         [LIST_COUNT_W-1:0] list_fifo_count;
  logic                            list_draining_q;
  logic         [LIST_COUNT_W-1:0] list_pending_q;
  logic         [      ADDR_W-1:0] list_addr_q;
  logic         [     BURST_W-1:0] burst_room;
  logic                            burst_full;
  logic         [     BURST_W-1:0] burst_beats;

  // Records
  logic                            rec_waiting_q;
  conv_record_t                    record_q;
  logic         [      ADDR_W-1:0] record_addr_q;
  logic                            rec_accept;

  // Write port
  port_state_e                     port_state_q;
  logic                            port_record_q;
  logic         [     BURST_W-1:0] port_beats_left_q;
  logic         [      ADDR_W-1:0] port_addr_q;
  logic         [     BURST_W-1:0] port_beats_q;
  logic                            port_beat;
  logic                            port_free;
  logic                            start_record;
  logic                            start_list;

  assign job_params_unused = ^job_params;

  // γ̂ store. The scan starts only after the engine has finished, so the
  // two never use the RAM together. Its inputs hold while it is idle.
  assign ram_en = engine_gamma_wr_valid || engine_gamma_rd_valid || scan_read;
  assign ram_we = engine_gamma_wr_valid || (!engine_gamma_rd_valid && !scan_read && ram_we_hold_q);
  assign ram_addr  = engine_gamma_wr_valid ? engine_gamma_wr_user
                   : engine_gamma_rd_valid ? engine_gamma_rd_user
                   : scan_read ? scan_user_q : ram_addr_hold_q;
  assign ram_wdata = engine_gamma_wr_valid ? engine_gamma_wr_data : ram_wdata_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_we_hold_q   <= 1'b0;
      ram_addr_hold_q <= '0;
    end else if (ram_en) begin
      ram_we_hold_q   <= ram_we;
      ram_addr_hold_q <= ram_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wdata_hold_q <= '0;
    end else if (engine_gamma_wr_valid) begin
      ram_wdata_hold_q <= engine_gamma_wr_data;
    end
  end

  dmn_ram_1rw #(
      .DEPTH(K_MAX),
      .WIDTH(GAMMA_W)
  ) u_gamma_ram (
    .clk      (clk),
    .ram_quiet(gamma_ram_quiet),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata),
    .ram_rdata(ram_rdata)
  );

  assign engine_gamma_rd_data = ram_rdata;

  // Scan issue. A read is issued only while the FIFO has room for it and
  // for the two reads ahead of it, counting every one as a list entry.
  assign scan_room = (LIST_COUNT_W + 1)'(list_fifo_count)
                   + (LIST_COUNT_W + 1)'(s1_valid_q) + (LIST_COUNT_W + 1)'(s2_valid_q)
                   < (LIST_COUNT_W + 1)'(LIST_FIFO_DEPTH);
  assign scan_read = scan_active_q && scan_room && !list_draining_q;
  assign scan_done = results_busy_q && !scan_active_q && !s1_valid_q && !s2_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_busy_q <= 1'b0;
      scan_active_q  <= 1'b0;
      scan_user_q    <= '0;
    end else if (job_flush) begin
      results_busy_q <= 1'b0;
      scan_active_q  <= 1'b0;
    end else if (results_start) begin
      results_busy_q <= 1'b1;
      scan_active_q  <= 1'b1;
      scan_user_q    <= '0;
    end else begin
      if (results_done_q) begin
        results_busy_q <= 1'b0;
      end
      if (scan_read) begin
        scan_user_q <= scan_user_q + USER_W'(1);
        if (K_W'(scan_user_q) == job_params.num_users - K_W'(1)) begin
          scan_active_q <= 1'b0;
        end
      end
    end
  end

  // Read and compare stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= scan_read && !job_flush;
      s2_valid_q <= s1_valid_q && !job_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_read) begin
      s1_user_q <= scan_user_q;
    end
    if (s1_valid_q) begin
      s2_user_q  <= s1_user_q;
      s2_gamma_q <= ram_rdata;
      s2_above_q <= ram_rdata > job_params.decision_threshold;
    end
  end

  // Counts and list entries
  assign s2_hit    = s2_valid_q && s2_above_q;
  assign list_room = (USER_W + 1)'(list_count_q) < job_params.list_capacity;
  assign list_push = s2_hit && list_room && !job_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_count_q <= '0;
      list_count_q   <= '0;
      overflow_q     <= 1'b0;
    end else if (results_start) begin
      active_count_q <= '0;
      list_count_q   <= '0;
      overflow_q     <= 1'b0;
    end else if (s2_hit) begin
      active_count_q <= active_count_q + COUNT_W'(1);
      if (list_room) begin
        list_count_q <= list_count_q + COUNT_W'(1);
      end else begin
        overflow_q <= 1'b1;
      end
    end
  end

  assign results_active_count = active_count_q;
  assign results_list_count   = list_count_q;
  assign results_overflow     = overflow_q;

  // List FIFO. A flush leaves its entries behind, which are popped unseen
  // before the next scan may push.
  assign list_push_item.user  = s2_user_q;
  assign list_push_item.gamma = s2_gamma_q;
  assign list_fifo_pop        = list_pop || (list_draining_q && !list_fifo_empty);

  dmn_fifo #(
      .DEPTH(LIST_FIFO_DEPTH),
      .WIDTH($bits(list_item_t))
  ) u_list_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (list_push),
    .push_data(list_push_item),
    .full     (list_fifo_full_unused),
    .pop      (list_fifo_pop),
    .pop_data (list_head),
    .empty    (list_fifo_empty),
    .count    (list_fifo_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_draining_q <= 1'b0;
    end else if (job_flush) begin
      list_draining_q <= 1'b1;
    end else if (list_fifo_empty) begin
      list_draining_q <= 1'b0;
    end
  end

  // Burst sizing: a burst takes the entries not yet requested, up to the
  // next 256-byte boundary, and waits for a full burst until the scan ends.
  assign burst_room  = BURST_W'(BURST_MAX) - BURST_W'(list_addr_q[BEAT_SHIFT+:BURST_SHIFT]);
  assign burst_full  = (BURST_W + 1)'(list_pending_q) >= (BURST_W + 1)'(burst_room);
  assign burst_beats = burst_full ? burst_room : BURST_W'(list_pending_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_pending_q <= '0;
      list_addr_q    <= '0;
    end else if (job_flush) begin
      list_pending_q <= '0;
    end else if (results_start) begin
      list_pending_q <= '0;
      list_addr_q    <= job_params.list_base;
    end else begin
      list_pending_q <= list_pending_q + LIST_COUNT_W'(list_push)
                      - (start_list ? LIST_COUNT_W'(burst_beats) : '0);
      if (start_list) begin
        list_addr_q <= list_addr_q + ADDR_W'({burst_beats, BEAT_SHIFT'(0)});
      end
    end
  end

  // Convergence records, one buffered at a time
  assign rec_ready  = !rec_waiting_q && !(port_record_q && (port_state_q != PORT_IDLE));
  assign rec_accept = rec_valid && rec_ready && !job_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_waiting_q <= 1'b0;
    end else if (job_flush) begin
      rec_waiting_q <= 1'b0;
    end else if (rec_accept) begin
      rec_waiting_q <= 1'b1;
    end else if (start_record) begin
      rec_waiting_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_accept) begin
      record_q             <= rec;
      record_q.reserved_0e <= '0;
      record_q.reserved_hi <= '0;
      record_q.reserved_01 <= '0;
      record_addr_q        <= job_params.conv_base + ADDR_W'({rec.sweep - 8'd1, BEAT_SHIFT'(0)});
    end
  end

  // Write port: one request, then its beats. Records go first, because the
  // list waits for full bursts anyway.
  assign port_beat = res_data_valid && res_data_ready;
  assign port_free    = (port_state_q == PORT_IDLE)
                     || (port_beat && (port_beats_left_q == BURST_W'(1)));
  assign start_record = port_free && rec_waiting_q && !job_flush;
  assign start_list   = port_free && !rec_waiting_q && !job_flush
                     && (burst_full || (scan_done && (list_pending_q != '0)));
  assign list_pop = port_beat && !port_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_state_q      <= PORT_IDLE;
      port_record_q     <= 1'b0;
      port_beats_left_q <= '0;
      port_addr_q       <= '0;
      port_beats_q      <= '0;
    end else if (job_flush) begin
      port_state_q <= PORT_IDLE;
    end else if (start_record || start_list) begin
      port_state_q      <= PORT_REQUEST;
      port_record_q     <= start_record;
      port_beats_left_q <= start_record ? BURST_W'(1) : burst_beats;
      port_beats_q      <= start_record ? BURST_W'(1) : burst_beats;
      port_addr_q       <= start_record ? record_addr_q : list_addr_q;
    end else begin
      unique case (port_state_q)
        PORT_REQUEST: begin
          if (res_req_ready) begin
            port_state_q <= PORT_DATA;
          end
        end
        PORT_DATA: begin
          if (port_beat) begin
            port_beats_left_q <= port_beats_left_q - BURST_W'(1);
            if (port_beats_left_q == BURST_W'(1)) begin
              port_state_q <= PORT_IDLE;
            end
          end
        end
        default: begin
          port_state_q <= PORT_IDLE;
        end
      endcase
    end
  end

  assign res_req_valid  = (port_state_q == PORT_REQUEST);
  assign res_req_addr   = port_addr_q;
  assign res_req_beats  = BEATS_W'(port_beats_q);
  assign res_data_valid = (port_state_q == PORT_DATA);
  assign res_strb       = '1;

  always_comb begin
    list_entry_t entry;

    entry       = '0;
    entry.user  = 16'(list_head.user);
    entry.gamma = list_head.gamma;
    res_data    = port_record_q ? DATA_W'(record_q) : DATA_W'(entry);
  end

  // Done once the scan has ended and every write has been handed over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_done_q <= 1'b0;
    end else begin
      results_done_q <= scan_done && !results_done_q && !job_flush && !results_start
                     && (list_pending_q == '0) && (port_state_q == PORT_IDLE)
                     && !rec_waiting_q && !rec_valid;
    end
  end

  assign results_done = results_done_q;

  // Busy while any scan, list, record or write is in flight
  assign writer_busy = results_busy_q || results_done_q || s1_valid_q || s2_valid_q
                    || rec_waiting_q || (port_state_q != PORT_IDLE) || list_draining_q
                    || !list_fifo_empty || (list_pending_q != '0);

endmodule
