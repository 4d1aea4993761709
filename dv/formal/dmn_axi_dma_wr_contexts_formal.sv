// Formal harness of the write engine at two contexts
module dmn_axi_dma_wr_contexts_formal
  import dmn_pkg::*;
#(
  parameter  int unsigned OUTSTANDING_MAX   = 2,
  parameter  int unsigned TX_DEPTH          = 16,
  parameter  int unsigned W_QUEUE_DEPTH     = 2,
  parameter  int unsigned BURST_QUEUE_DEPTH = 2,
  parameter  int unsigned REQUEST_BEATS_MAX = 4,
  localparam int unsigned CONTEXTS          = 2,
  localparam int unsigned LEN_W             = $clog2(BURST_MAX),
  localparam int unsigned CLIENT_W          = (NUM_WR > 1) ? $clog2(NUM_WR) : 1,
  localparam int unsigned OUT_COUNT_W       = $clog2(OUTSTANDING_MAX + 1),
  localparam int unsigned BEAT_SHIFT        = $clog2(BEAT_BYTES)
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic [NUM_WR-1:0]              wr_req_valid,
  input logic [NUM_WR-1:0][11:0]        wr_req_page_offset,
  input logic [NUM_WR-1:0][BEATS_W-1:0] wr_req_beats,
  input ctx_t [NUM_WR-1:0]              wr_req_ctx,
  input logic [NUM_WR-1:0]              wr_data_valid,
  input logic [NUM_WR-1:0][DATA_W-1:0]  wr_data,
  input logic [NUM_WR-1:0][STRB_W-1:0]  wr_strb,
  input logic [CONTEXTS-1:0]            job_flush,
  input logic [CONTEXTS-1:0]            issue_block,
  input logic                           axi_awready,
  input logic                           axi_wready,
  input logic [AXI_ID_W-1:0]            axi_bid,
  input logic                           axi_bvalid
);

  logic [NUM_WR-1:0][ADDR_W-1:0] wr_req_addr;
  logic [NUM_WR-1:0]             wr_req_ready;
  logic [NUM_WR-1:0]             wr_data_ready;
  logic [NUM_WR-1:0]             wr_idle;
  logic [CONTEXTS-1:0]           wr_ctx_idle;
  ctx_t                          wr_bus_ctx;
  logic [AXI_ID_W-1:0]           axi_awid;
  logic [ADDR_W-1:0]             axi_awaddr;
  logic [7:0]                    axi_awlen;
  logic                          axi_awvalid;
  logic [DATA_W-1:0]             axi_wdata;
  logic [STRB_W-1:0]             axi_wstrb;
  logic                          axi_wlast;
  logic                          axi_wvalid;
  logic                          axi_bready;

  dmn_axi_dma_wr #(
      .CONTEXTS          (CONTEXTS),
      .OUTSTANDING_MAX   (OUTSTANDING_MAX),
      .TX_DEPTH          (TX_DEPTH),
      .W_QUEUE_DEPTH     (W_QUEUE_DEPTH),
      .BURST_QUEUE_DEPTH (BURST_QUEUE_DEPTH)
  ) u_wr (
    .clk                (clk),
    .rst_n              (rst_n),
    .wr_req_valid       (wr_req_valid),
    .wr_req_ready       (wr_req_ready),
    .wr_req_addr        (wr_req_addr),
    .wr_req_beats       (wr_req_beats),
    .wr_req_ctx         (wr_req_ctx),
    .wr_data_valid      (wr_data_valid),
    .wr_data_ready      (wr_data_ready),
    .wr_data            (wr_data),
    .wr_strb            (wr_strb),
    .wr_idle            (wr_idle),
    .job_flush          (job_flush),
    .dma_wr_issue_block (issue_block | job_flush),
    .wr_ctx_idle        (wr_ctx_idle),
    .wr_bus_ctx         (wr_bus_ctx),
    .axi_awid           (axi_awid),
    .axi_awaddr         (axi_awaddr),
    .axi_awlen          (axi_awlen),
    .axi_awvalid        (axi_awvalid),
    .axi_awready        (axi_awready),
    .axi_wdata          (axi_wdata),
    .axi_wstrb          (axi_wstrb),
    .axi_wlast          (axi_wlast),
    .axi_wvalid         (axi_wvalid),
    .axi_wready         (axi_wready),
    .axi_bid            (axi_bid),
    .axi_bvalid         (axi_bvalid),
    .axi_bready         (axi_bready)
  );

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // Each request names its context in the top bit of its address, as in the
  // read harness, so every AW burst shows its context on the bus
  for (genvar id = 0; id < NUM_WR; id++) begin : g_request
    assign wr_req_addr[id] = {wr_req_ctx[id], (ADDR_W - 13)'(0), wr_req_page_offset[id]};

    always_comb begin
      assume (wr_req_page_offset[id][BEAT_SHIFT-1:0] == '0);
      assume (wr_req_page_offset[id][11:BEAT_SHIFT+3] == '1);
      assume (wr_req_beats[id] <= BEATS_W'(REQUEST_BEATS_MAX));
    end
  end

  logic aw_fire;
  logic w_end;
  logic b_fire;
  ctx_t aw_ctx;

  assign aw_fire = axi_awvalid && axi_awready;
  assign w_end   = axi_wvalid && axi_wready && axi_wlast;
  assign b_fire  = axi_bvalid && axi_bready;
  assign aw_ctx  = axi_awaddr[ADDR_W-1];

  always_comb begin
    if (!rst_n || !axi_bready) begin
      assume (!axi_bvalid);
    end
    if (axi_bvalid) begin
      assume (axi_bid < AXI_ID_W'(NUM_WR));
    end
  end

  // Clients and contexts of the W bursts in grant order, which the W channel
  // keeps; the context is the one in the granted burst's address
  localparam int unsigned ORDER_DEPTH = W_QUEUE_DEPTH + 1;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH + 1);

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    ctx_t                ctx;
  } w_burst_t;

  w_burst_t [ORDER_DEPTH-1:0] w_order_q;
  logic     [ORDER_W-1:0]     w_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_order_q <= '0;
      w_count_q <= '0;
    end else begin
      for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
        if (w_end) begin
          w_order_q[slot] <= (slot + 1 < ORDER_DEPTH) ? w_order_q[slot+1] : '0;
        end
        if (u_wr.grant_any && (ORDER_W'(slot) == w_count_q - ORDER_W'(w_end))) begin
          w_order_q[slot] <= '{client: CLIENT_W'(u_wr.grant_index),
                               ctx: u_wr.grant_burst.addr[ADDR_W-1]};
        end
      end
      w_count_q <= w_count_q + ORDER_W'(u_wr.grant_any) - ORDER_W'(w_end);
    end
  end

  // Clients and contexts that were given a request after a flush
  logic [NUM_WR-1:0][CONTEXTS-1:0] renewed;

  // Clients feed the beats of their requests in request order, two requests
  // at most with beats still owed, and mark each beat with its client and
  // context. A flush ends the context's requests, and a request taken in its
  // context's flush cycle is dropped, as the engine drops it.
  localparam int unsigned FEED_MAX = 2;
  localparam int unsigned FEED_W = $clog2(FEED_MAX + 1);

  for (genvar id = 0; id < NUM_WR; id++) begin : g_feed
    ctx_t [FEED_MAX-1:0]               feed_ctx_q;
    logic [FEED_MAX-1:0][BEATS_W-1:0]  feed_left_q;
    logic [FEED_W-1:0]                 feed_count_q;
    logic                              req_fire;
    logic                              req_kept;
    logic                              data_fire;
    logic                              feed_open;
    ctx_t                              feed_ctx;

    assign req_fire  = wr_req_valid[id] && wr_req_ready[id];
    assign req_kept  = req_fire && wr_req_beats[id] != '0 && !job_flush[wr_req_ctx[id]];
    assign data_fire = wr_data_valid[id] && wr_data_ready[id];
    assign feed_open = feed_count_q != '0 || req_kept;
    assign feed_ctx  = (feed_count_q != '0) ? feed_ctx_q[0] : wr_req_ctx[id];

    always_comb begin
      if (feed_count_q == FEED_W'(FEED_MAX)) begin
        assume (!wr_req_valid[id]);
      end
      if (!feed_open) begin
        assume (!wr_data_valid[id]);
      end
      assume (wr_data[id][1] == feed_ctx);
      assume (wr_data[id][2] == (id == WR_COMPLETION));
      assume (wr_data[id][3] == renewed[id][feed_ctx]);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        feed_ctx_q   <= '0;
        feed_left_q  <= '0;
        feed_count_q <= '0;
      end else begin
        ctx_t [FEED_MAX-1:0]              next_ctx;
        logic [FEED_MAX-1:0][BEATS_W-1:0] next_left;
        logic [FEED_W-1:0]                next_count;
        logic [FEED_W-1:0]                kept;

        next_ctx   = feed_ctx_q;
        next_left  = feed_left_q;
        next_count = feed_count_q;
        if (req_kept) begin
          next_ctx[next_count]  = wr_req_ctx[id];
          next_left[next_count] = wr_req_beats[id];
          next_count++;
        end
        if (data_fire) begin
          next_left[0]--;
          if (next_left[0] == '0) begin
            next_ctx[0]  = next_ctx[1];
            next_left[0] = next_left[1];
            next_count--;
          end
        end
        kept = '0;
        for (int slot = 0; slot < FEED_MAX; slot++) begin
          if (FEED_W'(slot) < next_count && !job_flush[next_ctx[slot]]) begin
            next_ctx[kept]  = next_ctx[slot];
            next_left[kept] = next_left[slot];
            kept++;
          end
        end
        feed_ctx_q   <= next_ctx;
        feed_left_q  <= next_left;
        feed_count_q <= kept;
      end
    end
  end

  // Every W beat belongs to the client and context of its burst
  always_comb begin
    if (rst_n && axi_wvalid) begin
      client_w_context : assert (axi_wdata[1] == w_order_q[0].ctx &&
                                 axi_wdata[2] == (w_order_q[0].client == CLIENT_W'(WR_COMPLETION)));
    end
  end

  // Response stage of the engine, as seen on the bus
  logic                s1_valid_q;
  logic [AXI_ID_W-1:0] s1_id_q;
  ctx_t                s1_ctx_q;

  logic [NUM_WR-1:0][OUT_COUNT_W+1:0] list_lengths;

  for (genvar id = 0; id < NUM_WR; id++) begin : g_id

    // Bursts whose address was taken, with their contexts, oldest first;
    // the memory answers the oldest once its last beat was taken too
    logic [OUTSTANDING_MAX-1:0] aw_ctx_q;
    logic [OUT_COUNT_W-1:0]     aw_count_q;
    logic [OUT_COUNT_W-1:0]     w_done_q;
    logic                       id_aw;
    logic                       id_b;

    assign id_aw = aw_fire && axi_awid == AXI_ID_W'(id);
    assign id_b  = b_fire && axi_bid == AXI_ID_W'(id);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aw_ctx_q   <= '0;
        aw_count_q <= '0;
        w_done_q   <= '0;
      end else begin
        for (int slot = 0; slot < OUTSTANDING_MAX; slot++) begin
          if (id_b) begin
            aw_ctx_q[slot] <= (slot + 1 < OUTSTANDING_MAX) && aw_ctx_q[slot+1];
          end
          if (id_aw && (OUT_COUNT_W'(slot) == aw_count_q - OUT_COUNT_W'(id_b))) begin
            aw_ctx_q[slot] <= aw_ctx;
          end
        end
        aw_count_q <= aw_count_q + OUT_COUNT_W'(id_aw) - OUT_COUNT_W'(id_b);
        w_done_q   <= w_done_q + OUT_COUNT_W'(w_end && w_order_q[0].client == CLIENT_W'(id))
                      - OUT_COUNT_W'(id_b);
      end
    end

    always_comb begin
      if (axi_bvalid && (axi_bid == AXI_ID_W'(id))) begin
        assume (aw_count_q != '0 && w_done_q != '0);
      end
    end

    // Response charged to the oldest burst of its ID
    always_comb begin
      if (rst_n && axi_bvalid && axi_bid == AXI_ID_W'(id)) begin
        error_charged_to_burst : assert (wr_bus_ctx == aw_ctx_q[0]);
      end
    end

    // Responses owed to each context: the burst in the AW register, those
    // whose address was taken and the one in the response stage
    for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
      logic [OUT_COUNT_W+1:0] owed;

      always_comb begin
        owed = (OUT_COUNT_W + 2)'(axi_awvalid && axi_awid == AXI_ID_W'(id) &&
                                  aw_ctx == ctx_t'(ctx))
            + (OUT_COUNT_W + 2)'(s1_valid_q && s1_id_q == AXI_ID_W'(id) &&
                                 s1_ctx_q == ctx_t'(ctx));
        for (int slot = 0; slot < OUTSTANDING_MAX; slot++) begin
          if (OUT_COUNT_W'(slot) < aw_count_q && aw_ctx_q[slot] == ctx_t'(ctx)) begin
            owed = owed + 1'b1;
          end
        end
      end

      // A flush that finds bursts of the context on the bus, a request of
      // the same context after it, and a W beat fed for that request
      logic flush_in_flight_q;
      logic renewed_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flush_in_flight_q <= 1'b0;
          renewed_q         <= 1'b0;
        end else begin
          if (job_flush[ctx] && owed != '0) begin
            flush_in_flight_q <= 1'b1;
          end
          if (flush_in_flight_q && wr_req_valid[id] && wr_req_ready[id] &&
              wr_req_ctx[id] == ctx_t'(ctx) && !job_flush[ctx]) begin
            renewed_q <= 1'b1;
          end
        end
      end

      assign renewed[id][ctx] = renewed_q;

      always_comb begin
        if (rst_n) begin
          cover_flush_then_request : cover (axi_wvalid && axi_wready && axi_wdata[3] &&
              axi_wdata[1] == ctx && w_order_q[0].client == CLIENT_W'(id));
        end
      end

      always_comb begin
        if (rst_n) begin
          ctx_count_exact : assert ((OUT_COUNT_W + 2)'(u_wr.resp_ctx_count[id][ctx]) == owed);
          if (wr_ctx_idle[ctx]) begin
            idle_nothing_owed : assert (owed == '0);
          end
        end
      end
    end

    // The engine's track of contexts against the bus, slot by slot: the
    // burst answered in the response stage, those whose address was taken
    // and the one in the AW register, oldest first
    localparam int unsigned LIST_MAX = OUTSTANDING_MAX + 2;

    logic [LIST_MAX-1:0] list_valid;
    ctx_t [LIST_MAX-1:0] list_ctx;
    logic                list_right;
    logic [OUT_COUNT_W+1:0] list_length;

    assign list_lengths[id] = list_length;

    always_comb begin
      int unsigned next;
      list_valid = '0;
      list_ctx   = '0;
      next       = 0;
      if (s1_valid_q && s1_id_q == AXI_ID_W'(id)) begin
        list_valid[next] = 1'b1;
        list_ctx[next]   = s1_ctx_q;
        next++;
      end
      for (int slot = 0; slot < OUTSTANDING_MAX; slot++) begin
        if (OUT_COUNT_W'(slot) < aw_count_q) begin
          list_valid[next] = 1'b1;
          list_ctx[next]   = aw_ctx_q[slot];
          next++;
        end
      end
      if (axi_awvalid && axi_awid == AXI_ID_W'(id)) begin
        list_valid[next] = 1'b1;
        list_ctx[next]   = aw_ctx;
      end
      list_right  = 1'b1;
      list_length = '0;
      for (int slot = 0; slot < LIST_MAX; slot++) begin
        list_length = list_length + (OUT_COUNT_W + 2)'(list_valid[slot]);
        if (list_valid[slot] != (slot < int'(u_wr.g_client[id].g_ctx.u_ctx_track.count_q))) begin
          list_right = 1'b0;
        end
        if (list_valid[slot] && slot < OUTSTANDING_MAX &&
            list_ctx[slot] != u_wr.g_client[id].g_ctx.u_ctx_track.ctx_q[slot]) begin
          list_right = 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        aw_bounded : assert (aw_count_q <= OUT_COUNT_W'(OUTSTANDING_MAX));
        invariant_track_list : assert (list_right);
        invariant_response_count : assert (u_wr.resp_pending_q[id] ==
                                           u_wr.g_client[id].g_ctx.u_ctx_track.count_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_id_q    <= '0;
      s1_ctx_q   <= '0;
    end else begin
      s1_valid_q <= b_fire;
      if (b_fire) begin
        s1_id_q  <= axi_bid;
        s1_ctx_q <= (axi_bid == AXI_ID_W'(WR_COMPLETION)) ? g_id[WR_COMPLETION].aw_ctx_q[0]
                                                          : g_id[WR_RESULT].aw_ctx_q[0];
      end
    end
  end

  // Requests and queued bursts keep the context bit of their address
  for (genvar id = 0; id < NUM_WR; id++) begin : g_label
    always_comb begin
      if (rst_n && u_wr.g_client[id].u_request.req_active_q) begin
        invariant_request_label : assert (
            u_wr.g_client[id].u_request.req_addr_q[ADDR_W-1] == u_wr.g_client[id].u_request.req_ctx_q &&
            u_wr.g_client[id].u_request.req_addr_q[ADDR_W-2:13] == '0 &&
            u_wr.g_client[id].u_request.req_beats_q != '0 &&
            u_wr.g_client[id].u_request.req_beats_q <= BEATS_W'(REQUEST_BEATS_MAX) &&
            BEATS_W'(u_wr.g_client[id].u_request.req_addr_q[12:BEAT_SHIFT]) +
                u_wr.g_client[id].u_request.req_beats_q <=
                BEATS_W'(4096 / BEAT_BYTES + REQUEST_BEATS_MAX));
      end
    end

    for (genvar slot = 0; slot < BURST_QUEUE_DEPTH; slot++) begin : g_slot
      logic [ADDR_W+LEN_W-1:0] entry;

      assign entry = u_wr.g_client[id].u_burst_queue.entry_q[slot];

      always_comb begin
        if (rst_n && slot < int'(u_wr.g_client[id].u_burst_queue.count_q)) begin
          invariant_queue_label : assert (
              entry[ADDR_W+LEN_W-1] == u_wr.g_client[id].u_burst_queue.g_ctx.ctx_q[slot] &&
              entry[ADDR_W+LEN_W-1-1:ADDR_W+LEN_W-1-ADDR_W+14] == '0);
        end
      end
    end
  end

  // Bursts the engine counts as outstanding, over every ID
  logic [OUT_COUNT_W+2:0] listed_total;

  always_comb begin
    listed_total = '0;
    for (int id = 0; id < NUM_WR; id++) begin
      listed_total = listed_total + (OUT_COUNT_W + 3)'(list_lengths[id]);
    end
  end

  always_comb begin
    if (rst_n) begin
      invariant_outstanding : assert ((OUT_COUNT_W + 3)'(u_wr.outstanding_q) == listed_total);
      if (axi_awvalid) begin
        aw_id_known : assert (axi_awid < AXI_ID_W'(NUM_WR));
      end
      if (s1_valid_q) begin
        s1_id_known : assert (s1_id_q < AXI_ID_W'(NUM_WR));
      end
    end
  end

endmodule
