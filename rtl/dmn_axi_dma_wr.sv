// Write engine of the AXI4 master. Each client's request is cut into bursts
// like the reads, and a burst takes part in the round-robin only once all of
// its beats wait in the client's data FIFO. A granted burst loads the AW
// register and queues its client and length for the W side, which streams
// the beats on its own, so the next address never waits for earlier data.
// Each buffered beat is tagged with the context of the request it was fed
// for, and a flush drops only that context's unclaimed beats.
module dmn_axi_dma_wr
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  parameter int unsigned OUTSTANDING_MAX = 8,
  parameter int unsigned TX_DEPTH = 2 * BURST_MAX,
  parameter int unsigned W_QUEUE_DEPTH = 4,
  parameter int unsigned BURST_QUEUE_DEPTH = 2
) (
  input  logic                           clk,
  input  logic                           rst_n,

  // Clients
  input  logic [NUM_WR-1:0]              wr_req_valid,
  output logic [NUM_WR-1:0]              wr_req_ready,
  input  logic [NUM_WR-1:0][ADDR_W-1:0]  wr_req_addr,
  input  logic [NUM_WR-1:0][BEATS_W-1:0] wr_req_beats,
  input  ctx_t [NUM_WR-1:0]              wr_req_ctx,
  input  logic [NUM_WR-1:0]              wr_data_valid,
  output logic [NUM_WR-1:0]              wr_data_ready,
  input  logic [NUM_WR-1:0][DATA_W-1:0]  wr_data,
  input  logic [NUM_WR-1:0][STRB_W-1:0]  wr_strb,
  output logic [NUM_WR-1:0]              wr_idle,

  // Job control
  input  logic [CONTEXTS-1:0]            job_flush,
  input  logic [CONTEXTS-1:0]            dma_wr_issue_block,
  output logic [CONTEXTS-1:0]            wr_ctx_idle,
  output ctx_t                           wr_bus_ctx,

  // AXI4 write channels
  output logic [AXI_ID_W-1:0]            axi_awid,
  output logic [ADDR_W-1:0]              axi_awaddr,
  output logic [7:0]                     axi_awlen,
  output logic                           axi_awvalid,
  input  logic                           axi_awready,
  output logic [DATA_W-1:0]              axi_wdata,
  output logic [STRB_W-1:0]              axi_wstrb,
  output logic                           axi_wlast,
  output logic                           axi_wvalid,
  input  logic                           axi_wready,
  input  logic [AXI_ID_W-1:0]            axi_bid,
  input  logic                           axi_bvalid,
  output logic                           axi_bready
);

  localparam int unsigned LEN_W = $clog2(BURST_MAX);
  localparam int unsigned TX_COUNT_W = $clog2(TX_DEPTH + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int unsigned CLIENT_W = (NUM_WR > 1) ? $clog2(NUM_WR) : 1;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
  } burst_t;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [LEN_W-1:0]    len;
  } w_entry_t;

  // Requests a client may have taken with beats still owed: one cut into
  // the request register, one a queued burst, and one taken in the cycle
  localparam int unsigned FEED_DEPTH = BURST_QUEUE_DEPTH + 2;

  // Per-client state
  logic [NUM_WR-1:0]                   req_active;
  ctx_t [NUM_WR-1:0]                   req_ctx;
  ctx_t [NUM_WR-1:0]                   req_ctx_in;
  burst_t [NUM_WR-1:0]                 burst_head;
  ctx_t [NUM_WR-1:0]                   burst_head_ctx;
  logic [NUM_WR-1:0][CONTEXTS-1:0]     burst_holds_ctx;
  logic [NUM_WR-1:0]                   burst_valid;
  logic [NUM_WR-1:0][TX_COUNT_W-1:0]   claimed_q;
  logic [NUM_WR-1:0][CONTEXTS-1:0][TX_COUNT_W-1:0] claimed_ctx;
  logic [NUM_WR-1:0][CONTEXTS-1:0][TX_COUNT_W-1:0] tx_ctx_count;
  logic [NUM_WR-1:0][OUT_COUNT_W-1:0]  resp_pending_q;
  logic [NUM_WR-1:0][CONTEXTS-1:0][OUT_COUNT_W-1:0] resp_ctx_count;
  logic [NUM_WR-1:0][CONTEXTS-1:0]     drain_q;
  logic [NUM_WR-1:0]                   draining;
  ctx_t [NUM_WR-1:0]                   feed_ctx;
  logic [NUM_WR-1:0]                   feed_block;
  ctx_t [NUM_WR-1:0]                   tx_head_ctx;
  logic [NUM_WR-1:0]                   tx_head_dead;
  ctx_t [NUM_WR-1:0]                   b_bus_ctx;

  logic [NUM_WR-1:0]                   eligible;
  logic [NUM_WR-1:0]                   grant;

  logic [NUM_WR-1:0]                   tx_push;
  logic [NUM_WR-1:0]                   tx_pop;
  logic [NUM_WR-1:0]                   tx_full;
  logic [NUM_WR-1:0]                   tx_empty;
  logic [NUM_WR-1:0][TX_COUNT_W-1:0]   tx_count;
  logic [NUM_WR-1:0][DATA_W-1:0]       tx_data;
  logic [NUM_WR-1:0][STRB_W-1:0]       tx_strb;
  logic [NUM_WR-1:0]                   w_take;
  logic [NUM_WR-1:0]                   b_hit;

  // Arbiter and AW register
  logic [CLIENT_W-1:0]                 grant_index;
  burst_t                              grant_burst;
  logic                                grant_any;
  logic                                grant_enable;
  logic                                aw_free;
  logic [OUT_COUNT_W-1:0]              outstanding_q;
  logic                                aw_valid_q;
  logic [AXI_ID_W-1:0]                 aw_id_q;
  burst_t                              aw_burst_q;

  // W side
  logic                                wq_full;
  logic [$clog2(W_QUEUE_DEPTH+1)-1:0]  wq_count_unused;
  logic                                wq_empty;
  logic                                wq_pop;
  w_entry_t                            wq_head;
  logic [LEN_W-1:0]                    w_beat_q;
  logic                                w_load;
  logic                                w_last;
  logic                                w_valid_q;
  logic [DATA_W-1:0]                   w_data_q;
  logic [STRB_W-1:0]                   w_strb_q;
  logic                                w_last_q;

  // Write responses
  logic                                bready_q;
  logic                                b_valid_s1_q;
  logic [AXI_ID_W-1:0]                 b_id_s1_q;
  logic                                b_done_s1;

  // Burst cutting, data buffering and client handshakes
  for (genvar client = 0; client < NUM_WR; client++) begin : g_client

    // The completion client writes one beat a job, so one burst of buffering
    // is enough there
    localparam int unsigned DEPTH = (client == WR_COMPLETION) ? BURST_MAX : TX_DEPTH;
    localparam int unsigned FIFO_COUNT_W = $clog2(DEPTH + 1);

    logic                    burst_ready;
    logic                    burst_push;
    logic                    queue_full;
    logic [$clog2(BURST_QUEUE_DEPTH + 1)-1:0] queue_count_unused;
    logic   queue_shift_unused;
    burst_t                  burst_new;
    logic                    burst_last_unused;
    logic [TX_COUNT_W-1:0]   unclaimed;
    logic [FIFO_COUNT_W-1:0] count;
    logic                    strb_full_unused;
    logic                    strb_empty_unused;
    logic [FIFO_COUNT_W-1:0] strb_count_unused;

    assign req_ctx_in[client] = (CONTEXTS > 1) ? wr_req_ctx[client] : '0;

    dmn_dma_request #(
        .CONTEXTS(CONTEXTS)
    ) u_request (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (wr_req_valid[client]),
      .req_ready   (wr_req_ready[client]),
      .req_addr    (wr_req_addr[client]),
      .req_beats   (wr_req_beats[client]),
      .req_ctx     (wr_req_ctx[client]),
      .req_hold    (drain_q[client][req_ctx_in[client]]),
      .burst_valid (req_active[client]),
      .burst_ready (burst_ready),
      .burst_addr  (burst_new.addr),
      .burst_len   (burst_new.len),
      .burst_last  (burst_last_unused),
      .burst_ctx   (req_ctx[client]),
      .job_flush   (job_flush)
    );

    assign burst_ready = !queue_full;
    assign burst_push  = req_active[client] && burst_ready;

    dmn_dma_burst_queue #(
        .DEPTH    (BURST_QUEUE_DEPTH),
        .WIDTH    ($bits(burst_t)),
        .CONTEXTS (CONTEXTS)
    ) u_burst_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (burst_push),
      .push_data  (burst_new),
      .push_ctx   (req_ctx[client]),
      .full       (queue_full),
      .pop        (grant[client]),
      .head       (burst_head[client]),
      .head_ctx   (burst_head_ctx[client]),
      .head_valid (burst_valid[client]),
      .holds_ctx  (burst_holds_ctx[client]),
      .count      (queue_count_unused),
      .shift      (queue_shift_unused),
      .job_flush  (job_flush)
    );

    // A burst competes once every one of its beats is buffered. Beats come
    // in request order, so the first unclaimed beats of the head burst's
    // context are its own.
    assign unclaimed = tx_ctx_count[client][burst_head_ctx[client]]
                       - claimed_ctx[client][burst_head_ctx[client]];
    assign eligible[client] = burst_valid[client]
                              && (unclaimed > TX_COUNT_W'(burst_head[client].len))
                              && !dma_wr_issue_block[burst_head_ctx[client]];

    // Data FIFOs. Beats of a flushed context that no burst has claimed are
    // popped unseen as they reach the head.
    assign wr_data_ready[client] = !tx_full[client] && !drain_q[client][feed_ctx[client]]
                                   && !feed_block[client];
    assign tx_push[client] = wr_data_valid[client] && wr_data_ready[client];
    assign tx_head_dead[client] = drain_q[client][tx_head_ctx[client]]
                                  && (claimed_ctx[client][tx_head_ctx[client]] == '0)
                                  && !tx_empty[client];
    assign tx_pop[client] = w_take[client] || tx_head_dead[client];
    assign tx_count[client] = TX_COUNT_W'(count);

    dmn_fifo #(
        .DEPTH (DEPTH),
        .WIDTH (DATA_W)
    ) u_tx_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (tx_push[client]),
      .push_data (wr_data[client]),
      .full      (tx_full[client]),
      .pop       (tx_pop[client]),
      .pop_data  (tx_data[client]),
      .empty     (tx_empty[client]),
      .count     (count)
    );

    // Kept apart from the data so that each FIFO stays within the flop limit
    dmn_fifo #(
        .DEPTH (DEPTH),
        .WIDTH (STRB_W)
    ) u_tx_strb_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (tx_push[client]),
      .push_data (wr_strb[client]),
      .full      (strb_full_unused),
      .pop       (tx_pop[client]),
      .pop_data  (tx_strb[client]),
      .empty     (strb_empty_unused),
      .count     (strb_count_unused)
    );

    assign b_hit[client] = b_valid_s1_q && (b_id_s1_q == AXI_ID_W'(client));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        claimed_q[client]      <= '0;
        resp_pending_q[client] <= '0;
      end else begin
        claimed_q[client] <= claimed_q[client]
                             + (grant[client] ? TX_COUNT_W'(burst_head[client].len) + 1'b1 : '0)
                             - TX_COUNT_W'(w_take[client]);

        if (grant[client] != b_hit[client]) begin
          resp_pending_q[client] <= grant[client] ? resp_pending_q[client] + 1'b1
                                                  : resp_pending_q[client] - 1'b1;
        end
      end
    end

    // Contexts of the buffered beats, of the claims and of the responses
    if (CONTEXTS > 1) begin : g_ctx
      logic                    tag_full_unused;
      logic                    tag_empty_unused;
      logic [FIFO_COUNT_W-1:0] tag_count_unused;
      ctx_t                    b_head_ctx_unused;
      logic [TX_COUNT_W-1:0]   tx_count_unused;
      logic                    req_fire;
      logic [BEATS_W-1:0]      feed_beats;
      logic [BEATS_W-1:0]      feed_head_beats;
      ctx_t                    feed_head_ctx;
      logic                    feed_push;
      logic                    feed_pop;
      logic                    feed_shift;
      logic                    feed_head_valid;
      logic                    feed_full_unused;
      logic [CONTEXTS-1:0]     feed_holds_unused;
      logic [$clog2(FEED_DEPTH+1)-1:0] feed_count;
      logic                    feed_empty;
      logic [BEATS_W-1:0]      fed_q;
      logic                    fed_now;

      assign tx_count_unused = tx_count[client];

      // Requests whose beats are still owed, oldest first. A beat belongs to
      // the oldest of them, or to a request taken in its own cycle. A flush
      // kills the owed requests of its context, and no beat is taken while
      // a killed one leaves the head.
      assign req_fire   = wr_req_valid[client] && wr_req_ready[client];
      assign feed_empty = (feed_count == '0);
      assign fed_now    = tx_push[client] && feed_empty;
      assign feed_beats = wr_req_beats[client] - BEATS_W'(fed_now);
      assign feed_push  = req_fire && (feed_beats != '0);
      assign feed_pop   = tx_push[client] && feed_head_valid
                          && (fed_q + 1'b1 == feed_head_beats);
      assign feed_ctx[client] = feed_head_valid ? feed_head_ctx : wr_req_ctx[client];
      assign feed_block[client] = !feed_empty && !feed_head_valid;

      dmn_dma_burst_queue #(
          .DEPTH    (FEED_DEPTH),
          .WIDTH    (BEATS_W),
          .CONTEXTS (CONTEXTS)
      ) u_feed_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .push       (feed_push),
        .push_data  (feed_beats),
        .push_ctx   (wr_req_ctx[client]),
        .full       (feed_full_unused),
        .pop        (feed_pop),
        .head       (feed_head_beats),
        .head_ctx   (feed_head_ctx),
        .head_valid (feed_head_valid),
        .holds_ctx  (feed_holds_unused),
        .count      (feed_count),
        .shift      (feed_shift),
        .job_flush  (job_flush)
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fed_q <= '0;
        end else if (feed_shift) begin
          fed_q <= '0;
        end else if (tx_push[client] && feed_head_valid) begin
          fed_q <= fed_q + 1'b1;
        end
      end

      dmn_fifo #(
          .DEPTH (DEPTH),
          .WIDTH (CTX_W)
      ) u_tx_ctx_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (tx_push[client]),
        .push_data (feed_ctx[client]),
        .full      (tag_full_unused),
        .pop       (tx_pop[client]),
        .pop_data  (tx_head_ctx[client]),
        .empty     (tag_empty_unused),
        .count     (tag_count_unused)
      );

      dmn_dma_ctx_track #(
          .DEPTH    (OUTSTANDING_MAX),
          .CONTEXTS (CONTEXTS)
      ) u_ctx_track (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (grant[client]),
        .push_ctx  (burst_head_ctx[client]),
        .pop       (b_hit[client]),
        .head_ctx  (b_head_ctx_unused),
        .bus_ctx   (b_bus_ctx[client]),
        .ctx_count (resp_ctx_count[client])
      );

      for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_count
        logic push_hit;
        logic pop_hit;
        logic grant_hit;
        logic take_hit;
        logic [TX_COUNT_W-1:0] count_q;
        logic [TX_COUNT_W-1:0] claimed_count_q;

        assign push_hit  = tx_push[client] && (feed_ctx[client] == ctx_t'(ctx));
        assign pop_hit   = tx_pop[client] && (tx_head_ctx[client] == ctx_t'(ctx));
        assign grant_hit = grant[client] && (burst_head_ctx[client] == ctx_t'(ctx));
        assign take_hit  = w_take[client] && (tx_head_ctx[client] == ctx_t'(ctx));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q         <= '0;
            claimed_count_q <= '0;
          end else begin
            if (push_hit != pop_hit) begin
              count_q <= push_hit ? count_q + 1'b1 : count_q - 1'b1;
            end
            if (grant_hit || take_hit) begin
              claimed_count_q <= claimed_count_q
                                 + (grant_hit ? TX_COUNT_W'(burst_head[client].len) + 1'b1 : '0)
                                 - TX_COUNT_W'(take_hit);
            end
          end
        end

        assign tx_ctx_count[client][ctx] = count_q;
        assign claimed_ctx[client][ctx]  = claimed_count_q;
      end : g_count
    end else begin : g_one_ctx
      logic [OUT_COUNT_W-1:0] resp_count_unused;

      assign resp_count_unused         = resp_ctx_count[client][0];
      assign feed_ctx[client]          = '0;
      assign feed_block[client]        = 1'b0;
      assign tx_head_ctx[client]       = '0;
      assign b_bus_ctx[client]         = '0;
      assign tx_ctx_count[client][0]   = tx_count[client];
      assign claimed_ctx[client][0]    = claimed_q[client];
      assign resp_ctx_count[client][0] = resp_pending_q[client];
    end

    for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_drain
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drain_q[client][ctx] <= 1'b0;
        end else if (job_flush[ctx]) begin
          drain_q[client][ctx] <= 1'b1;
        end else if (tx_ctx_count[client][ctx] == '0) begin
          drain_q[client][ctx] <= 1'b0;
        end
      end
    end : g_drain

    assign draining[client] = |drain_q[client];

    assign wr_idle[client] = !req_active[client] && !(|burst_holds_ctx[client])
                             && tx_empty[client] && !draining[client]
                             && (resp_pending_q[client] == '0);

  end : g_client

  // Round-robin pick, starting after the last client served. A burst is
  // granted only into an empty AW register, so that AWREADY never reaches the
  // arbiter; AW then issues at most every other cycle.
  assign aw_free = !aw_valid_q;
  assign grant_enable = aw_free && !wq_full && (outstanding_q < OUT_COUNT_W'(OUTSTANDING_MAX));

  dmn_rr_arbiter #(
      .CLIENTS (NUM_WR),
      .WIDTH   ($bits(burst_t))
  ) u_arbiter (
    .clk          (clk),
    .rst_n        (rst_n),
    .request      (eligible),
    .request_data (burst_head),
    .grant_enable (grant_enable),
    .grant        (grant),
    .grant_valid  (grant_any),
    .grant_index  (grant_index),
    .grant_data   (grant_burst)
  );

  // AW register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
      aw_burst_q <= '0;
    end else begin
      if (grant_any) begin
        aw_valid_q <= 1'b1;
        aw_id_q    <= AXI_ID_W'(grant_index);
        aw_burst_q <= grant_burst;
      end else if (axi_awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign axi_awvalid = aw_valid_q;
  assign axi_awid    = aw_id_q;
  assign axi_awaddr  = aw_burst_q.addr;
  assign axi_awlen   = 8'(aw_burst_q.len);

  // Bursts granted and waiting for their data phase
  dmn_fifo #(
      .DEPTH (W_QUEUE_DEPTH),
      .WIDTH ($bits(w_entry_t))
  ) u_w_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (grant_any),
    .push_data ({grant_index, grant_burst.len}),
    .full      (wq_full),
    .pop       (wq_pop),
    .pop_data  (wq_head),
    .empty     (wq_empty),
    .count     (wq_count_unused)
  );

  // W register, one beat a cycle from the head burst's client
  assign w_load = !wq_empty && (!w_valid_q || axi_wready) && !tx_head_dead[wq_head.client];
  assign w_last = (w_beat_q == wq_head.len);
  assign wq_pop = w_load && w_last;

  always_comb begin
    w_take = '0;
    if (w_load) begin
      w_take[wq_head.client] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q  <= '0;
      w_valid_q <= 1'b0;
      w_strb_q  <= '0;
      w_last_q  <= 1'b0;
    end else begin
      if (w_load) begin
        w_beat_q  <= w_last ? '0 : w_beat_q + 1'b1;
        w_valid_q <= 1'b1;
        w_strb_q  <= tx_strb[wq_head.client];
        w_last_q  <= w_last;
      end else if (axi_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_data_q <= tx_data[wq_head.client];
    end
  end

  assign axi_wvalid = w_valid_q;
  assign axi_wdata  = w_data_q;
  assign axi_wstrb  = w_strb_q;
  assign axi_wlast  = w_last_q;

  // Write responses, registered before they are counted
  assign axi_bready = bready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q     <= 1'b0;
      b_valid_s1_q <= 1'b0;
      b_id_s1_q    <= '0;
    end else begin
      bready_q     <= 1'b1;
      b_valid_s1_q <= axi_bvalid && bready_q;
      if (axi_bvalid && bready_q) begin
        b_id_s1_q <= axi_bid;
      end
    end
  end

  assign b_done_s1 = |b_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (grant_any != b_done_s1) begin
      outstanding_q <= grant_any ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // Context of the response on the bus, for the error flags
  always_comb begin
    wr_bus_ctx = '0;
    for (int client = 0; client < NUM_WR; client++) begin
      if (axi_bid == AXI_ID_W'(client)) begin
        wr_bus_ctx = b_bus_ctx[client];
      end
    end
  end

  // No write of a context waiting for its data, its address or its response
  if (CONTEXTS > 1) begin : g_ctx_idle
    for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_idle
      logic [NUM_WR-1:0] client_busy;

      for (genvar client = 0; client < NUM_WR; client++) begin : g_client_busy
        assign client_busy[client] = (req_active[client] && (req_ctx[client] == ctx_t'(ctx)))
                                     || burst_holds_ctx[client][ctx] || drain_q[client][ctx]
                                     || (tx_ctx_count[client][ctx] != '0)
                                     || (resp_ctx_count[client][ctx] != '0);
      end

      assign wr_ctx_idle[ctx] = !(|client_busy);
    end : g_idle
  end else begin : g_one_idle
    assign wr_ctx_idle[0] = &wr_idle;
  end

endmodule
