// Formal harness of the read engine at two contexts
module dmn_axi_dma_rd_contexts_formal
  import dmn_pkg::*;
#(
  parameter  int unsigned OUTSTANDING_MAX   = 2,
  parameter  int unsigned RX_DEPTH          = 16,
  parameter  int unsigned BURST_QUEUE_DEPTH = 2,
  parameter  int unsigned REQUEST_BEATS_MAX = 4,
  localparam int unsigned CONTEXTS          = 2,
  localparam int unsigned LEN_W             = $clog2(BURST_MAX),
  localparam int unsigned SEQ_W             = $clog2(RX_DEPTH + (BURST_QUEUE_DEPTH + 2) * REQUEST_BEATS_MAX + 1) + 1,
  localparam int unsigned OUT_COUNT_W       = $clog2(OUTSTANDING_MAX + 1),
  localparam int unsigned BEAT_SHIFT        = $clog2(BEAT_BYTES)
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic [NUM_RD-1:0]              rd_req_valid,
  input logic [NUM_RD-1:0][11:0]        rd_req_page_offset,
  input logic [NUM_RD-1:0][BEATS_W-1:0] rd_req_beats,
  input ctx_t [NUM_RD-1:0]              rd_req_ctx,
  input logic [NUM_RD-1:0]              rd_data_ready,
  input logic [CONTEXTS-1:0]            job_flush,
  input logic [CONTEXTS-1:0]            error_other,
  input logic [CONTEXTS-1:0]            error_clear,
  input logic                           axi_arready,
  input logic [AXI_ID_W-1:0]            axi_rid,
  input logic [DATA_W-1:0]              axi_rdata,
  input logic [1:0]                     axi_rresp,
  input logic                           axi_rlast,
  input logic                           axi_rvalid,
  input logic                           track_beat_pick
);

  logic [NUM_RD-1:0][ADDR_W-1:0] rd_req_addr;
  logic [NUM_RD-1:0]             rd_req_ready;
  logic [NUM_RD-1:0]             rd_data_valid;
  logic [NUM_RD-1:0][DATA_W-1:0] rd_data;
  logic [NUM_RD-1:0]             rd_data_last;
  logic [CONTEXTS-1:0]           rd_dma_idle;
  ctx_t                          rd_bus_ctx;
  logic [AXI_ID_W-1:0]           axi_arid;
  logic [ADDR_W-1:0]             axi_araddr;
  logic [7:0]                    axi_arlen;
  logic                          axi_arvalid;
  logic                          axi_rready;
  logic [CONTEXTS-1:0]           error_q;
  logic [CONTEXTS-1:0]           issue_block;

  dmn_axi_dma_rd #(
      .CONTEXTS          (CONTEXTS),
      .OUTSTANDING_MAX   (OUTSTANDING_MAX),
      .RX_DEPTH          (RX_DEPTH),
      .BURST_QUEUE_DEPTH (BURST_QUEUE_DEPTH)
  ) u_rd (
    .clk                (clk),
    .rst_n              (rst_n),
    .rd_req_valid       (rd_req_valid),
    .rd_req_ready       (rd_req_ready),
    .rd_req_addr        (rd_req_addr),
    .rd_req_beats       (rd_req_beats),
    .rd_req_ctx         (rd_req_ctx),
    .rd_data_valid      (rd_data_valid),
    .rd_data_ready      (rd_data_ready),
    .rd_data            (rd_data),
    .rd_data_last       (rd_data_last),
    .job_flush          (job_flush),
    .dma_rd_issue_block (issue_block),
    .dma_rd_bus_error   (error_q),
    .rd_dma_idle        (rd_dma_idle),
    .rd_bus_ctx         (rd_bus_ctx),
    .axi_arid           (axi_arid),
    .axi_araddr         (axi_araddr),
    .axi_arlen          (axi_arlen),
    .axi_arvalid        (axi_arvalid),
    .axi_arready        (axi_arready),
    .axi_rid            (axi_rid),
    .axi_rdata          (axi_rdata),
    .axi_rlast          (axi_rlast),
    .axi_rvalid         (axi_rvalid),
    .axi_rready         (axi_rready)
  );

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // Each request names its context in the top bit of its address, which no
  // cut at a page end can reach and the engine never reads. So the bus tells
  // us which context every burst and beat belongs to without asking the
  // engine.
  for (genvar id = 0; id < NUM_RD; id++) begin : g_request
    assign rd_req_addr[id] = {rd_req_ctx[id], (ADDR_W - 13)'(0), rd_req_page_offset[id]};

    always_comb begin
      assume (rd_req_page_offset[id][BEAT_SHIFT-1:0] == '0);
      assume (rd_req_page_offset[id][11:BEAT_SHIFT+3] == '1);
      assume (rd_req_beats[id] <= BEATS_W'(REQUEST_BEATS_MAX));
    end
  end

  logic r_fire;
  logic ar_fire;
  ctx_t ar_ctx;

  assign r_fire  = axi_rvalid && axi_rready;
  assign ar_fire = axi_arvalid && axi_arready;
  assign ar_ctx  = axi_araddr[ADDR_W-1];

  // Memory: bursts of each ID in address order, each with its context and
  // whether a flush of that context came after its grant
  logic [NUM_RD-1:0][OUTSTANDING_MAX-1:0][LEN_W-1:0] open_len;
  logic [NUM_RD-1:0][OUTSTANDING_MAX-1:0]            open_ctx;
  logic [NUM_RD-1:0][OUTSTANDING_MAX-1:0]            open_flushed;
  logic [NUM_RD-1:0][OUT_COUNT_W-1:0]                open_count;
  logic [NUM_RD-1:0][LEN_W-1:0]                      open_beat;
  logic [NUM_RD-1:0]                                 beat_kept;
  ctx_t                                              bus_ctx;

  logic ar_flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_flushed_q <= 1'b0;
    end else if (ar_fire) begin
      ar_flushed_q <= 1'b0;
    end else if (axi_arvalid && job_flush[ar_ctx]) begin
      ar_flushed_q <= 1'b1;
    end
  end

  assign bus_ctx = open_ctx[axi_rid][0];

  // Sticky bus error of each context, set by a response of its own burst,
  // and the checks of a context paused from its error until its flush
  logic [CONTEXTS-1:0] error_now;
  logic [CONTEXTS-1:0] suspend_q;

  always_comb begin
    error_now = error_other;
    if (r_fire && axi_rresp[1]) begin
      error_now[bus_ctx] = 1'b1;
    end
  end

  assign issue_block = error_q | job_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q   <= '0;
      suspend_q <= '0;
    end else begin
      error_q <= error_now | (error_q & ~error_clear);
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (error_now[ctx]) begin
          suspend_q[ctx] <= 1'b1;
        end else if (job_flush[ctx]) begin
          suspend_q[ctx] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!rst_n || !axi_rready) begin
      assume (!axi_rvalid);
    end
    if (axi_rvalid) begin
      assume (int'(axi_rid) < NUM_RD);
    end
  end

  // The tracked beat: picked as it arrives, with its client, context and
  // number among the kept beats of that client and context
  logic                [NUM_RD-1:0][CONTEXTS-1:0][SEQ_W-1:0] kept;
  logic                                                      track_beat_q;
  logic [AXI_ID_W-1:0]                                       track_id_q;
  ctx_t                                                      track_ctx_q;
  logic [SEQ_W-1:0]                                          track_seq_q;
  logic                                                      track_beat_tag;
  logic [NUM_RD-1:0]                                         track_done;

  assign track_beat_tag = r_fire && !track_beat_q && track_beat_pick && beat_kept[axi_rid];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_beat_q <= 1'b0;
      track_id_q   <= '0;
      track_ctx_q  <= '0;
      track_seq_q  <= '0;
    end else if ((track_beat_q && job_flush[track_ctx_q]) || (|track_done)) begin
      track_beat_q <= 1'b0;
    end else if (track_beat_tag) begin
      track_beat_q <= 1'b1;
      track_id_q   <= axi_rid;
      track_ctx_q  <= bus_ctx;
      track_seq_q  <= kept[axi_rid][bus_ctx];
    end
  end

  // Beat in the engine's read data stage, as seen on the bus
  logic                s1_valid_q;
  logic [AXI_ID_W-1:0] s1_id_q;
  ctx_t                s1_ctx_q;
  logic                s1_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_id_q    <= '0;
      s1_ctx_q   <= '0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= r_fire;
      if (r_fire) begin
        s1_id_q   <= axi_rid;
        s1_ctx_q  <= bus_ctx;
        s1_last_q <= axi_rlast;
      end
    end
  end

  logic [NUM_RD-1:0][OUT_COUNT_W+1:0] list_lengths;

  for (genvar id = 0; id < NUM_RD; id++) begin : g_id

    logic [OUTSTANDING_MAX-1:0][LEN_W-1:0] open_len_q;
    logic [OUTSTANDING_MAX-1:0]            open_ctx_q;
    logic [OUTSTANDING_MAX-1:0]            open_flushed_q;
    logic [OUT_COUNT_W-1:0]                open_count_q;
    logic [LEN_W-1:0]                      open_beat_q;
    logic                                  id_ar;
    logic                                  id_r;
    logic                                  id_r_done;

    assign open_len[id]     = open_len_q;
    assign open_ctx[id]     = open_ctx_q;
    assign open_flushed[id] = open_flushed_q;
    assign open_count[id]   = open_count_q;
    assign open_beat[id]    = open_beat_q;
    assign id_ar     = ar_fire && (axi_arid == AXI_ID_W'(id));
    assign id_r      = r_fire && (axi_rid == AXI_ID_W'(id));
    assign id_r_done = id_r && (open_beat_q == open_len_q[0]);
    assign beat_kept[id] = !job_flush[open_ctx_q[0]] && !open_flushed_q[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_len_q     <= '0;
        open_ctx_q     <= '0;
        open_flushed_q <= '0;
        open_count_q   <= '0;
        open_beat_q    <= '0;
      end else begin
        if (id_r) begin
          open_beat_q <= id_r_done ? '0 : open_beat_q + 1'b1;
        end
        for (int slot = 0; slot < OUTSTANDING_MAX; slot++) begin
          if (id_r_done) begin
            open_len_q[slot]     <= (slot + 1 < OUTSTANDING_MAX) ? open_len_q[slot+1] : '0;
            open_ctx_q[slot]     <= (slot + 1 < OUTSTANDING_MAX) && open_ctx_q[slot+1];
            open_flushed_q[slot] <= (slot + 1 < OUTSTANDING_MAX) && open_flushed_q[slot+1];
          end
          if (id_r_done ? ((slot + 1 < OUTSTANDING_MAX) && job_flush[open_ctx_q[slot+1]])
                        : job_flush[open_ctx_q[slot]]) begin
            open_flushed_q[slot] <= 1'b1;
          end
          if (id_ar && (OUT_COUNT_W'(slot) == open_count_q - OUT_COUNT_W'(id_r_done))) begin
            open_len_q[slot]     <= LEN_W'(axi_arlen);
            open_ctx_q[slot]     <= ar_ctx;
            open_flushed_q[slot] <= ar_flushed_q || job_flush[ar_ctx];
          end
        end
        open_count_q <= open_count_q + OUT_COUNT_W'(id_ar) - OUT_COUNT_W'(id_r_done);
      end
    end

    always_comb begin
      if (axi_rvalid && (axi_rid == AXI_ID_W'(id))) begin
        assume (open_count_q != '0);
        assume (axi_rlast == (open_beat_q == open_len_q[0]));
        assume (axi_rdata[0] == track_beat_tag);
        assume (axi_rdata[1] == open_ctx_q[0]);
      end
    end

    logic [CONTEXTS-1:0][SEQ_W-1:0] received;

    assign track_done[id] = rd_data_valid[id] && rd_data_ready[id] && track_beat_q &&
        track_id_q == AXI_ID_W'(id) && track_ctx_q == rd_data[id][1] &&
        track_seq_q == received[rd_data[id][1]];

    // Client side, per context and numbered from that context's flush:
    // beats kept from the bus, requested and delivered
    for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
      logic [SEQ_W-1:0] kept_q;
      logic [SEQ_W-1:0] requested_q;
      logic [SEQ_W-1:0] received_q;
      logic             req_fire;
      logic             data_fire;

      assign kept[id][ctx] = kept_q;
      assign received[ctx] = received_q;
      assign req_fire  = rd_req_valid[id] && rd_req_ready[id] && rd_req_ctx[id] == ctx_t'(ctx);
      assign data_fire = rd_data_valid[id] && rd_data_ready[id] && rd_data[id][1] == ctx_t'(ctx);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          kept_q      <= '0;
          requested_q <= '0;
          received_q  <= '0;
        end else begin
          if (id_r && beat_kept[id] && open_ctx_q[0] == ctx_t'(ctx)) begin
            kept_q <= kept_q + 1'b1;
          end
          if (job_flush[ctx]) begin
            requested_q <= kept_q;
            received_q  <= kept_q;
          end else begin
            if (req_fire) begin
              requested_q <= requested_q + SEQ_W'(rd_req_beats[id]);
            end
            if (data_fire) begin
              received_q <= received_q + 1'b1;
            end
          end
        end
      end

      // Bursts of this ID and context that the engine still counts: in the
      // AR register, on the bus and in the read data stage with their last beat
      logic [OUT_COUNT_W+1:0] listed;

      // A flush that finds bursts of the context in flight, a request of
      // the same context after it, and a beat delivered to that request,
      // also after a beat of the flushed bursts was dropped behind it
      logic flush_in_flight_q;
      logic renewed_q;
      logic stale_dropped_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flush_in_flight_q <= 1'b0;
          renewed_q         <= 1'b0;
          stale_dropped_q   <= 1'b0;
        end else begin
          if (job_flush[ctx] && listed != '0) begin
            flush_in_flight_q <= 1'b1;
          end
          if (flush_in_flight_q && req_fire && !job_flush[ctx]) begin
            renewed_q <= 1'b1;
          end
          if (renewed_q && id_r && !beat_kept[id] && open_ctx_q[0] == ctx_t'(ctx)) begin
            stale_dropped_q <= 1'b1;
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          cover_flush_then_request : cover (renewed_q && data_fire);
          cover_stale_beat_dropped : cover (stale_dropped_q && data_fire);
        end
      end

      always_comb begin
        listed = (OUT_COUNT_W + 2)'(axi_arvalid && axi_arid == AXI_ID_W'(id) && ar_ctx == ctx_t'(ctx))
            + (OUT_COUNT_W + 2)'(s1_valid_q && s1_last_q && s1_id_q == AXI_ID_W'(id) &&
                                  s1_ctx_q == ctx_t'(ctx));
        for (int slot = 0; slot < OUTSTANDING_MAX; slot++) begin
          if (OUT_COUNT_W'(slot) < open_count_q && open_ctx_q[slot] == ctx_t'(ctx)) begin
            listed = listed + 1'b1;
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          ctx_count_exact : assert ((OUT_COUNT_W + 2)'(u_rd.track_ctx_count[id][ctx]) == listed);
          if (rd_dma_idle[ctx]) begin
            idle_nothing_outstanding : assert (listed == '0);
          end
          if (!suspend_q[ctx] && rd_data_valid[id] && rd_data[id][1] == ctx_t'(ctx)) begin
            client_beat_owed : assert (requested_q != received_q);
            client_beat_in_order : assert (rd_data[id][0] ==
                (track_beat_q && track_id_q == AXI_ID_W'(id) && track_ctx_q == ctx_t'(ctx) &&
                 track_seq_q == received_q));
          end
        end
      end
    end

    // The engine's track of contexts against the bus, slot by slot: the
    // burst whose last beat is in the read data stage, the bursts on the bus
    // and the one in the AR register, oldest first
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
      if (s1_valid_q && s1_last_q && s1_id_q == AXI_ID_W'(id)) begin
        list_valid[next] = 1'b1;
        list_ctx[next]   = s1_ctx_q;
        next++;
      end
      for (int slot = 0; slot < OUTSTANDING_MAX; slot++) begin
        if (OUT_COUNT_W'(slot) < open_count_q) begin
          list_valid[next] = 1'b1;
          list_ctx[next]   = open_ctx_q[slot];
          next++;
        end
      end
      if (axi_arvalid && axi_arid == AXI_ID_W'(id)) begin
        list_valid[next] = 1'b1;
        list_ctx[next]   = ar_ctx;
      end
      list_right  = 1'b1;
      list_length = '0;
      for (int slot = 0; slot < LIST_MAX; slot++) begin
        list_length = list_length + (OUT_COUNT_W + 2)'(list_valid[slot]);
        if (list_valid[slot] != (slot < int'(u_rd.g_receive[id].g_ctx.u_ctx_track.count_q))) begin
          list_right = 1'b0;
        end
        if (list_valid[slot] && slot < OUTSTANDING_MAX &&
            list_ctx[slot] != u_rd.g_receive[id].g_ctx.u_ctx_track.ctx_q[slot]) begin
          list_right = 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        invariant_track_list : assert (list_right);
        invariant_track_fifo : assert (u_rd.g_receive[id].u_track_fifo.fifo_count_q ==
                                       u_rd.g_receive[id].g_ctx.u_ctx_track.count_q);
        open_bounded : assert (open_count_q <= OUT_COUNT_W'(OUTSTANDING_MAX));
        if (axi_rvalid && axi_rid == AXI_ID_W'(id)) begin
          error_charged_to_burst : assert (rd_bus_ctx == open_ctx_q[0]);
        end
      end
    end
  end

  // Requests and queued bursts keep the context bit of their address
  for (genvar id = 0; id < NUM_RD; id++) begin : g_label
    always_comb begin
      if (rst_n && u_rd.g_client[id].u_request.req_active_q) begin
        invariant_request_label : assert (
            u_rd.g_client[id].u_request.req_addr_q[ADDR_W-1] == u_rd.g_client[id].u_request.req_ctx_q &&
            u_rd.g_client[id].u_request.req_addr_q[ADDR_W-2:13] == '0 &&
            u_rd.g_client[id].u_request.req_beats_q != '0 &&
            u_rd.g_client[id].u_request.req_beats_q <= BEATS_W'(REQUEST_BEATS_MAX) &&
            BEATS_W'(u_rd.g_client[id].u_request.req_addr_q[12:BEAT_SHIFT]) +
                u_rd.g_client[id].u_request.req_beats_q <=
                BEATS_W'(4096 / BEAT_BYTES + REQUEST_BEATS_MAX));
      end
    end

    for (genvar slot = 0; slot < BURST_QUEUE_DEPTH; slot++) begin : g_slot
      logic [ADDR_W+LEN_W:0] entry;

      assign entry = u_rd.g_client[id].u_burst_queue.entry_q[slot];

      always_comb begin
        if (rst_n && slot < int'(u_rd.g_client[id].u_burst_queue.count_q)) begin
          invariant_queue_label : assert (
              entry[ADDR_W+LEN_W] == u_rd.g_client[id].u_burst_queue.g_ctx.ctx_q[slot] &&
              entry[ADDR_W+LEN_W-1:ADDR_W+LEN_W-ADDR_W+14] == '0);
        end
      end
    end
  end

  // Bursts the engine counts as outstanding, over every ID
  logic [OUT_COUNT_W+2:0] listed_total;

  always_comb begin
    listed_total = '0;
    for (int id = 0; id < NUM_RD; id++) begin
      listed_total = listed_total + (OUT_COUNT_W + 3)'(list_lengths[id]);
    end
  end

  always_comb begin
    if (rst_n) begin
      invariant_outstanding : assert ((OUT_COUNT_W + 3)'(u_rd.outstanding_q) == listed_total);
      if (axi_arvalid) begin
        ar_id_known : assert (int'(axi_arid) < NUM_RD);
      end
      if (s1_valid_q) begin
        s1_id_known : assert (int'(s1_id_q) < NUM_RD);
      end
    end
  end

endmodule
