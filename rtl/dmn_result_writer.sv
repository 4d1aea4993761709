// Result writer: γ̂ stores, convergence records and the active-user lists
//
// Each context has its own γ̂ store, a single-port RAM that its engine
// context reads and writes during the sweeps. The write port serves one
// request at a time, a sweep's record or a job's list, in the order they are
// raised. Records wait in a short queue, so a context starts its next sweep
// while an earlier record or the other context's list is written. For a list
// the list scan streams the context's store one signature a cycle and queues
// the entries of the users above the decision threshold, up to the capacity,
// in a FIFO, from which bursts of up to 16 beats are sent that end on 256-byte
// boundaries. The scan of a list runs as soon as the scan pipeline is free,
// and its bursts start once every record raised before it has started.
module dmn_result_writer
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  job_params_t  [CONTEXTS-1:0]               job_params,
  input  logic         [CONTEXTS-1:0]               job_flush,
  output logic                                      writer_busy,
  input  logic         [CONTEXTS-1:0]               gamma_ram_quiet,
  input  logic         [CONTEXTS-1:0]               engine_gamma_rd_valid,
  input  logic         [CONTEXTS-1:0][ USER_W-1:0]  engine_gamma_rd_user,
  output gamma_t       [CONTEXTS-1:0]               engine_gamma_rd_data,
  input  logic         [CONTEXTS-1:0]               engine_gamma_wr_valid,
  input  logic         [CONTEXTS-1:0][ USER_W-1:0]  engine_gamma_wr_user,
  input  gamma_t       [CONTEXTS-1:0]               engine_gamma_wr_data,
  input  logic         [CONTEXTS-1:0]               rec_valid,
  output logic         [CONTEXTS-1:0]               rec_ready,
  input  conv_record_t [CONTEXTS-1:0]               rec,
  input  logic         [CONTEXTS-1:0]               results_start,
  output logic         [CONTEXTS-1:0]               results_done,
  output logic         [CONTEXTS-1:0][COUNT_W-1:0]  results_active_count,
  output logic         [CONTEXTS-1:0][COUNT_W-1:0]  results_list_count,
  output logic         [CONTEXTS-1:0]               results_overflow,
  output logic                                      res_req_valid,
  input  logic                                      res_req_ready,
  output logic                       [ ADDR_W-1:0]  res_req_addr,
  output logic                       [BEATS_W-1:0]  res_req_beats,
  output ctx_t                                      res_req_ctx,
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

  // One record buffered per context and one for the other's list. A single
  // context keeps the one record buffer of release 1.0, so its timing holds.
  localparam int unsigned REC_DEPTH = (CONTEXTS > 1) ? 2 * CONTEXTS : 1;
  localparam int unsigned REC_COUNT_W = $clog2(REC_DEPTH + 1);

  // List entry as queued, without its zero bits
  typedef struct packed {
    logic [USER_W-1:0]        user;
    logic [LOG2_SIGS_MAX-1:0] data;
    logic [SIG_COUNT_W-1:0]   sig_count;
    gamma_t                   gamma;
    gamma_t                   second_gamma;
  } list_item_t;

  typedef struct packed {
    conv_record_t      record;
    logic [ADDR_W-1:0] addr;
  } rec_entry_t;

  typedef enum logic [1:0] {
    PORT_IDLE    = 2'd0,
    PORT_REQUEST = 2'd1,
    PORT_DATA    = 2'd2
  } port_state_e;

  // γ̂ RAM ports
  logic         [CONTEXTS-1:0]       scan_hit;
  gamma_t       [CONTEXTS-1:0]       ram_rdata;
  gamma_t                            scan_rdata;

  // List requests and scan
  ctx_t                              scan_ctx_q;
  job_params_t                       scan_params;
  logic         [CONTEXTS-1:0]       list_raised_q;
  logic         [CONTEXTS-1:0]       list_ahead_zero;
  logic         [CONTEXTS-1:0]       list_take;
  ctx_t                              list_take_ctx;
  logic                              scan_start;
  logic                              scan_flush;
  logic                              results_busy_q;
  logic                              scan_busy;
  logic                              scan_read;
  logic         [      USER_W-1:0]   scan_sig;
  logic                              scan_done;
  logic                              list_push;
  list_entry_t                       list_push_entry;
  logic                              list_entry_unused;
  logic                              results_done_q;
  logic         [CONTEXTS-1:0]       results_done_ctx;

  // List FIFO and bursts
  list_item_t                        list_push_item;
  list_item_t                        list_head;
  logic                              list_pop;
  logic                              list_fifo_pop;
  logic                              list_fifo_full_unused;
  logic                              list_fifo_empty;
  logic         [LIST_COUNT_W-1:0]   list_fifo_count;
  logic                              list_draining_q;
  logic         [LIST_COUNT_W-1:0]   list_pending_q;
  logic         [      ADDR_W-1:0]   list_addr_q;
  logic         [     BURST_W-1:0]   burst_room;
  logic                              burst_full;
  logic         [     BURST_W-1:0]   burst_beats;

  // Record queue
  logic         [CONTEXTS-1:0]       rec_accept;
  ctx_t                              rec_accept_ctx;
  logic                              rec_push;
  rec_entry_t                        rec_push_entry;
  logic                              rec_full;
  logic                              rec_pop;
  rec_entry_t                        rec_head;
  ctx_t                              rec_head_ctx;
  logic                              rec_head_valid;
  logic         [CONTEXTS-1:0]       rec_holds_ctx;
  logic         [ REC_COUNT_W-1:0]   rec_count;
  logic                              rec_shift;
  logic                              rec_head_started_q;
  logic                              rec_waiting;
  logic         [ REC_COUNT_W-1:0]   rec_unstarted;
  logic         [ REC_COUNT_W-1:0]   rec_ahead;
  logic                              rec_leave;

  // Write port
  port_state_e                       port_state_q;
  logic                              port_record_q;
  ctx_t                              port_ctx_q;
  logic         [     BURST_W-1:0]   port_beats_left_q;
  logic         [      ADDR_W-1:0]   port_addr_q;
  logic         [     BURST_W-1:0]   port_beats_q;
  logic                              port_beat;
  logic                              port_free;
  logic                              port_flush;
  logic                              start_record;
  logic                              start_list;

  // γ̂ stores, one per context. A context's scan starts only after its
  // sweeps have ended, so the engine and the scan never share a RAM in one
  // cycle. The inputs hold while the RAM is idle.
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_store
    logic              ram_en;
    logic              ram_we;
    logic [USER_W-1:0] ram_addr;
    gamma_t            ram_wdata;
    logic              ram_we_hold_q;
    logic [USER_W-1:0] ram_addr_hold_q;
    gamma_t            ram_wdata_hold_q;

    assign scan_hit[ctx] = scan_read && (scan_ctx_q == ctx_t'(ctx));
    assign ram_en = engine_gamma_wr_valid[ctx] || engine_gamma_rd_valid[ctx] || scan_hit[ctx];
    assign ram_we = engine_gamma_wr_valid[ctx]
                    || (!engine_gamma_rd_valid[ctx] && !scan_hit[ctx] && ram_we_hold_q);
    assign ram_addr  = engine_gamma_wr_valid[ctx] ? engine_gamma_wr_user[ctx]
                     : engine_gamma_rd_valid[ctx] ? engine_gamma_rd_user[ctx]
                     : scan_hit[ctx] ? scan_sig : ram_addr_hold_q;
    assign ram_wdata = engine_gamma_wr_valid[ctx] ? engine_gamma_wr_data[ctx] : ram_wdata_hold_q;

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
      end else if (engine_gamma_wr_valid[ctx]) begin
        ram_wdata_hold_q <= engine_gamma_wr_data[ctx];
      end
    end

    dmn_ram_1rw #(
        .DEPTH(K_MAX),
        .WIDTH(GAMMA_W)
    ) u_gamma_ram (
      .clk      (clk),
      .ram_quiet(gamma_ram_quiet[ctx]),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata[ctx])
    );

    assign engine_gamma_rd_data[ctx] = ram_rdata[ctx];
  end : g_store

  assign scan_rdata  = ram_rdata[scan_ctx_q];
  assign scan_params = job_params[scan_ctx_q];

  // List requests. A list raised while another one runs waits for the scan
  // pipeline and goes ahead of a list raised later.
  always_comb begin
    logic found;

    found         = 1'b0;
    list_take     = '0;
    list_take_ctx = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (!found && list_raised_q[ctx] && !job_flush[ctx]) begin
        found         = 1'b1;
        list_take_ctx = ctx_t'(ctx);
      end
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (!found && results_start[ctx] && !job_flush[ctx]) begin
        found         = 1'b1;
        list_take_ctx = ctx_t'(ctx);
      end
    end
    list_take[list_take_ctx] = found && !results_busy_q;
  end

  assign scan_start = |list_take;
  assign scan_flush = results_busy_q && job_flush[scan_ctx_q];

  // Records raised before each list and not yet started. A record leaves
  // that count when its write starts, or when a flush drops it unstarted.
  assign rec_unstarted = rec_count - REC_COUNT_W'(rec_head_started_q);
  assign rec_leave = start_record || (rec_shift && !rec_head_started_q);
  assign rec_ahead = rec_unstarted + REC_COUNT_W'(rec_push) - REC_COUNT_W'(rec_leave);

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_list
    logic [REC_COUNT_W-1:0] ahead_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_raised_q[ctx] <= 1'b0;
        ahead_q            <= '0;
      end else if (job_flush[ctx] || list_take[ctx]) begin
        list_raised_q[ctx] <= 1'b0;
        if (list_take[ctx] && !list_raised_q[ctx]) begin
          ahead_q <= rec_ahead;
        end else if (rec_leave && ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (results_start[ctx]) begin
        list_raised_q[ctx] <= 1'b1;
        ahead_q <= rec_ahead;
      end else if (rec_leave && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end

    assign list_ahead_zero[ctx] = (ahead_q == '0);
  end : g_list

  // List in progress, from its scan start to results_done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_busy_q <= 1'b0;
      scan_ctx_q     <= '0;
    end else if (scan_flush) begin
      results_busy_q <= 1'b0;
    end else if (scan_start) begin
      results_busy_q <= 1'b1;
      scan_ctx_q     <= list_take_ctx;
    end else if (results_done_q) begin
      results_busy_q <= 1'b0;
    end
  end

  assign scan_done = results_busy_q && !scan_busy;

  dmn_list_scan #(
      .CONTEXTS  (CONTEXTS),
      .LIST_DEPTH(LIST_FIFO_DEPTH)
  ) u_list_scan (
    .clk                 (clk),
    .rst_n               (rst_n),
    .scan_params         (scan_params),
    .scan_ctx            (scan_ctx_q),
    .results_start       (results_start),
    .scan_start          (scan_start),
    .scan_flush          (scan_flush),
    .scan_hold           (list_draining_q),
    .list_fifo_count     (list_fifo_count),
    .scan_busy           (scan_busy),
    .scan_gamma_rd_valid (scan_read),
    .scan_gamma_rd_sig   (scan_sig),
    .gamma_scan_rd_data  (scan_rdata),
    .scan_list_push      (list_push),
    .scan_list_entry     (list_push_entry),
    .results_active_count(results_active_count),
    .results_list_count  (results_list_count),
    .results_overflow    (results_overflow)
  );

  // List FIFO. A flush leaves its entries behind, which are popped unseen
  // before the next scan may push.
  assign list_push_item.user         = list_push_entry.user[USER_W-1:0];
  assign list_push_item.data         = list_push_entry.data[LOG2_SIGS_MAX-1:0];
  assign list_push_item.sig_count    = list_push_entry.sig_count[SIG_COUNT_W-1:0];
  assign list_push_item.gamma        = list_push_entry.gamma;
  assign list_push_item.second_gamma = list_push_entry.second_gamma;
  assign list_entry_unused           = ^list_push_entry;
  assign list_fifo_pop               = list_pop || (list_draining_q && !list_fifo_empty);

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
    end else if (scan_flush) begin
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
    end else if (scan_flush) begin
      list_pending_q <= '0;
    end else if (scan_start) begin
      list_pending_q <= '0;
      list_addr_q    <= job_params[list_take_ctx].list_base;
    end else begin
      list_pending_q <= list_pending_q + LIST_COUNT_W'(list_push)
                      - (start_list ? LIST_COUNT_W'(burst_beats) : '0);
      if (start_list) begin
        list_addr_q <= list_addr_q + ADDR_W'({burst_beats, BEAT_SHIFT'(0)});
      end
    end
  end

  // Convergence records, one taken a cycle, context 0 first
  always_comb begin
    rec_accept     = '0;
    rec_accept_ctx = '0;
    for (int ctx = CONTEXTS - 1; ctx >= 0; ctx--) begin
      if (rec_valid[ctx] && !job_flush[ctx]) begin
        rec_accept_ctx = ctx_t'(ctx);
      end
    end
    rec_accept[rec_accept_ctx] = !rec_full && rec_valid[rec_accept_ctx]
                                 && !job_flush[rec_accept_ctx];
  end

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_rec_ready
    assign rec_ready[ctx] = !rec_full
                            && ((ctx_t'(ctx) == rec_accept_ctx) || !rec_valid[rec_accept_ctx]);
  end : g_rec_ready

  assign rec_push = |rec_accept;

  always_comb begin
    rec_push_entry                    = '0;
    rec_push_entry.record             = rec[rec_accept_ctx];
    rec_push_entry.record.reserved_0e = '0;
    rec_push_entry.record.reserved_hi = '0;
    rec_push_entry.record.reserved_01 = '0;
    rec_push_entry.addr = job_params[rec_accept_ctx].conv_base
                          + ADDR_W'({rec[rec_accept_ctx].sweep - 8'd1, BEAT_SHIFT'(0)});
  end

  // A record stays at the head of the queue until its beat is handed over.
  // The queue drops the records of a flushed context.
  dmn_dma_burst_queue #(
      .DEPTH    (REC_DEPTH),
      .WIDTH    ($bits(rec_entry_t)),
      .CONTEXTS (CONTEXTS)
  ) u_rec_queue (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (rec_push),
    .push_data  (rec_push_entry),
    .push_ctx   (rec_accept_ctx),
    .full       (rec_full),
    .pop        (rec_pop),
    .head       (rec_head),
    .head_ctx   (rec_head_ctx),
    .head_valid (rec_head_valid),
    .holds_ctx  (rec_holds_ctx),
    .count      (rec_count),
    .shift      (rec_shift),
    .job_flush  (job_flush)
  );

  assign rec_pop = port_beat && port_record_q && (port_beats_left_q == BURST_W'(1));
  assign rec_waiting = rec_head_valid && !rec_head_started_q;

  // The head's write has started. A flushed head leaves the queue as a dead
  // entry, except with one context, where the flush empties the queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_head_started_q <= 1'b0;
    end else if (start_record) begin
      rec_head_started_q <= 1'b1;
    end else if (rec_shift || ((CONTEXTS == 1) && port_flush)) begin
      rec_head_started_q <= 1'b0;
    end
  end

  // Write port: one request, then its beats. A list's bursts go only after
  // every record raised before the list has started. A record waiting at
  // the head then was raised after the list, so it waits for the list's
  // last burst and must not hold the list back.
  assign port_beat = res_data_valid && res_data_ready;
  assign port_free    = (port_state_q == PORT_IDLE)
                     || (port_beat && (port_beats_left_q == BURST_W'(1)));
  assign port_flush = (port_state_q != PORT_IDLE) && job_flush[port_ctx_q];
  assign start_record = port_free && rec_waiting && !job_flush[rec_head_ctx]
                     && !(results_busy_q && list_ahead_zero[scan_ctx_q]);
  assign start_list   = port_free && results_busy_q
                     && list_ahead_zero[scan_ctx_q] && !job_flush[scan_ctx_q]
                     && (burst_full || (scan_done && (list_pending_q != '0)));
  assign list_pop = port_beat && !port_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_state_q      <= PORT_IDLE;
      port_record_q     <= 1'b0;
      port_ctx_q        <= '0;
      port_beats_left_q <= '0;
      port_addr_q       <= '0;
      port_beats_q      <= '0;
    end else if (port_flush) begin
      port_state_q <= PORT_IDLE;
    end else if (start_record || start_list) begin
      port_state_q      <= PORT_REQUEST;
      port_record_q     <= start_record;
      port_ctx_q        <= start_record ? rec_head_ctx : scan_ctx_q;
      port_beats_left_q <= start_record ? BURST_W'(1) : burst_beats;
      port_beats_q      <= start_record ? BURST_W'(1) : burst_beats;
      port_addr_q       <= start_record ? rec_head.addr : list_addr_q;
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
  assign res_req_ctx    = port_ctx_q;
  assign res_data_valid = (port_state_q == PORT_DATA);
  assign res_strb       = '1;

  always_comb begin
    list_entry_t entry;

    entry              = '0;
    entry.user         = 16'(list_head.user);
    entry.data         = 8'(list_head.data);
    entry.sig_count    = 8'(list_head.sig_count);
    entry.gamma        = list_head.gamma;
    entry.second_gamma = list_head.second_gamma;
    res_data           = port_record_q ? DATA_W'(rec_head.record) : DATA_W'(entry);
  end

  // Done once the scan has ended and every write of the context has been
  // handed over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_done_q <= 1'b0;
    end else begin
      results_done_q <= scan_done && !results_done_q && !scan_flush && !results_start[scan_ctx_q]
                     && (list_pending_q == '0)
                     && ((port_state_q == PORT_IDLE) || (port_ctx_q != scan_ctx_q))
                     && !rec_holds_ctx[scan_ctx_q] && !rec_valid[scan_ctx_q];
    end
  end

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_done
    assign results_done_ctx[ctx] = results_done_q && (scan_ctx_q == ctx_t'(ctx));
  end : g_done

  assign results_done = results_done_ctx;

  // Busy while any scan, list, record or write is in flight
  assign writer_busy = results_busy_q || results_done_q || scan_busy
                    || (|list_raised_q) || (|rec_holds_ctx) || rec_head_started_q
                    || (port_state_q != PORT_IDLE) || list_draining_q
                    || !list_fifo_empty || (list_pending_q != '0);

endmodule
