// Formal harness of the read engine: bursts inside 4 KB, RREADY held high,
// and every client gets the beats of its own requests in order with the
// last one of each request marked. A client may make its next request as
// soon as the engine takes it. The memory returns each ID's bursts in order,
// with IDs interleaved freely. Beats are numbered per client as the client
// will see them; one beat, picked freely as it arrives, carries a set data
// bit and every other beat a clear one, so that it must reach its own client
// at its own number. One request, picked freely as it is taken, has its
// last beat checked.
module dmn_axi_dma_rd_formal
  import dmn_pkg::*;
#(
  parameter  int unsigned OUTSTANDING_MAX   = 2,
  parameter  int unsigned RX_DEPTH          = 16,
  parameter  int unsigned BURST_QUEUE_DEPTH = 2,
  // Longest request the clients make here
  parameter  int unsigned REQUEST_BEATS_MAX = 6,
  // Requests start in the last beats of a page, where short ones are cut
  parameter  bit          PAGE_END          = 1'b0,
  // Client whose beats and requests are tracked, and whose invariants are
  // stated; NUM_RD tracks every client and states none
  parameter  int unsigned OBSERVED          = 0,
  localparam int unsigned LEN_W             = $clog2(BURST_MAX),
  localparam int unsigned SEQ_W             = $clog2(RX_DEPTH + (BURST_QUEUE_DEPTH + 2) * REQUEST_BEATS_MAX + 1),
  localparam int unsigned OUT_COUNT_W       = $clog2(OUTSTANDING_MAX + 1),
  localparam int unsigned RX_COUNT_W        = $clog2(RX_DEPTH + 1),
  localparam int unsigned RX_PTR_W          = $clog2(RX_DEPTH),
  localparam int unsigned BEAT_SHIFT        = $clog2(BEAT_BYTES)
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic [NUM_RD-1:0]              rd_req_valid,
  input logic [NUM_RD-1:0][11:0]        rd_req_page_offset,
  input logic [NUM_RD-1:0][BEATS_W-1:0] rd_req_beats,
  input logic [NUM_RD-1:0]              rd_data_ready,
  input logic                           job_flush,
  input logic                           error_other,
  input logic                           error_clear,
  input logic                           axi_arready,
  input logic [AXI_ID_W-1:0]            axi_rid,
  input logic [DATA_W-1:0]              axi_rdata,
  input logic [1:0]                     axi_rresp,
  input logic                           axi_rlast,
  input logic                           axi_rvalid,
  input logic                           track_beat_pick,
  input logic                           track_request_pick
);

  logic [NUM_RD-1:0][ADDR_W-1:0] rd_req_addr;
  logic [NUM_RD-1:0]             rd_req_ready;
  logic [NUM_RD-1:0]             rd_data_valid;
  logic [NUM_RD-1:0][DATA_W-1:0] rd_data;
  logic [NUM_RD-1:0]             rd_data_last;
  logic                          rd_dma_idle;
  logic [AXI_ID_W-1:0]           axi_arid;
  logic [ADDR_W-1:0]             axi_araddr;
  logic [7:0]                    axi_arlen;
  logic                          axi_arvalid;
  logic                          axi_rready;

  // Sticky bus error as the master's top level keeps it
  logic error_now;
  logic error_q;
  logic issue_block;

  // One context: the proofs here are those of the single-job engine
  ctx_t [NUM_RD-1:0] rd_req_ctx;
  ctx_t              rd_bus_ctx_unused;

  assign rd_req_ctx = '0;

  dmn_axi_dma_rd #(
      .CONTEXTS          (1),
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
    .rd_bus_ctx         (rd_bus_ctx_unused),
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

  // True when a burst of len + 1 beats from this address stays in its page
  function automatic logic in_page(logic [ADDR_W-1:0] addr, logic [LEN_W-1:0] len);
    return ({1'b0, addr[11:BEAT_SHIFT]} + 9'(len) + 1'b1) <= 9'(4096 / BEAT_BYTES);
  endfunction

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  logic r_fire;
  logic ar_fire;

  assign r_fire  = axi_rvalid && axi_rready;
  assign ar_fire = axi_arvalid && axi_arready;

  assign error_now = (r_fire && axi_rresp[1]) || error_other;
  assign issue_block = error_q || job_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
    end else begin
      error_q <= error_now || (error_q && !error_clear);
    end
  end

  // Client data is checked from reset, and again from each flush after a
  // bus error, because an error drops beats until the job is flushed
  logic suspend_q;
  logic ready_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      suspend_q   <= 1'b0;
      ready_due_q <= 1'b0;
    end else begin
      ready_due_q <= 1'b1;
      if (error_now) begin
        suspend_q <= 1'b1;
      end else if (job_flush) begin
        suspend_q <= 1'b0;
      end
    end
  end

  // The memory holds no read data before its address, and answers only the
  // IDs in use
  always_comb begin
    if (!rst_n || !axi_rready) begin
      assume (!axi_rvalid);
    end
    if (axi_rvalid) begin
      assume (int'(axi_rid) < NUM_RD);
    end
  end

  // A burst granted before a flush is flushed: its beats are owed to nobody.
  // The one in the AR register at a flush is marked until it is taken.
  logic ar_flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_flushed_q <= 1'b0;
    end else if (ar_fire) begin
      ar_flushed_q <= 1'b0;
    end else if (job_flush && axi_arvalid) begin
      ar_flushed_q <= 1'b1;
    end
  end

  // The beat in the read data stage, as the harness saw it on the bus
  logic             s1_kept_q;
  logic             s1_tracked_q;
  logic [LEN_W-1:0] s1_len_q;

  // The tracked beat: picked as it arrives, forgotten when delivered or at
  // a flush
  logic                track_beat_q;
  logic [AXI_ID_W-1:0] track_beat_id_q;
  logic [SEQ_W-1:0]    track_beat_seq_q;
  logic                track_beat_tag;
  logic [NUM_RD-1:0]   track_beat_done;

  // The tracked request, with the number after its last beat
  logic                track_request_q;
  logic [AXI_ID_W-1:0] track_request_id_q;
  logic [SEQ_W-1:0]    track_request_end_q;
  logic [LEN_W:0]      track_request_beats_q;
  logic [NUM_RD-1:0]   track_request_take;
  logic [NUM_RD-1:0]   track_request_done;

  logic [NUM_RD-1:0][OUT_COUNT_W-1:0] open_count;
  logic [OUT_COUNT_W+1:0]             outstanding_total;
  logic [NUM_RD-1:0]                  beat_kept;
  logic [NUM_RD-1:0][SEQ_W-1:0]       kept_seq;
  logic [NUM_RD-1:0][SEQ_W-1:0]       requested_seq;
  logic [NUM_RD-1:0][LEN_W-1:0]       open_head_len;

  always_comb begin
    outstanding_total = '0;
    for (int id = 0; id < NUM_RD; id++) begin
      outstanding_total = outstanding_total + (OUT_COUNT_W + 2)'(open_count[id]);
    end
  end

  assign track_beat_tag = r_fire && !track_beat_q && track_beat_pick
                          && ((OBSERVED == NUM_RD) || (axi_rid == AXI_ID_W'(OBSERVED)))
                          && beat_kept[axi_rid];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_kept_q        <= 1'b0;
      s1_tracked_q     <= 1'b0;
      s1_len_q         <= '0;
      track_beat_q     <= 1'b0;
      track_beat_id_q  <= '0;
      track_beat_seq_q <= '0;
    end else begin
      s1_kept_q    <= r_fire && beat_kept[axi_rid];
      s1_tracked_q <= track_beat_tag;
      if (r_fire) begin
        s1_len_q <= open_head_len[axi_rid];
      end
      if (job_flush || (|track_beat_done)) begin
        track_beat_q <= 1'b0;
      end else if (track_beat_tag) begin
        track_beat_q     <= 1'b1;
        track_beat_id_q  <= axi_rid;
        track_beat_seq_q <= kept_seq[axi_rid];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_request_q       <= 1'b0;
      track_request_id_q    <= '0;
      track_request_end_q   <= '0;
      track_request_beats_q <= '0;
    end else if (job_flush || (|track_request_done)) begin
      track_request_q <= 1'b0;
    end else begin
      for (int id = 0; id < NUM_RD; id++) begin
        if (track_request_take[id]) begin
          track_request_q       <= 1'b1;
          track_request_id_q    <= AXI_ID_W'(id);
          track_request_end_q   <= requested_seq[id] + SEQ_W'(rd_req_beats[id]);
          track_request_beats_q <= (LEN_W + 1)'(rd_req_beats[id]);
        end
      end
    end
  end

  for (genvar id = 0; id < NUM_RD; id++) begin : g_id

    // Memory side: bursts of this ID in address order
    logic [OUTSTANDING_MAX-1:0][LEN_W-1:0] open_len_q;
    logic [OUTSTANDING_MAX-1:0]            open_flushed_q;
    logic [OUT_COUNT_W-1:0]                open_count_q;
    logic [LEN_W-1:0]                      open_beat_q;
    logic                                  id_ar;
    logic                                  id_r;
    logic                                  id_r_done;

    // Only the page offset matters to the cut, so requests start in page 0
    assign rd_req_addr[id] = ADDR_W'(rd_req_page_offset[id]);
    assign open_count[id] = open_count_q;
    assign open_head_len[id] = open_len_q[0];
    assign id_ar     = ar_fire && (axi_arid == AXI_ID_W'(id));
    assign id_r      = r_fire && (axi_rid == AXI_ID_W'(id));
    assign id_r_done = id_r && (open_beat_q == open_len_q[0]);
    assign beat_kept[id] = !job_flush && !open_flushed_q[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_len_q     <= '0;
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
            open_flushed_q[slot] <= (slot + 1 < OUTSTANDING_MAX) && open_flushed_q[slot+1];
          end
          if (job_flush) begin
            open_flushed_q[slot] <= 1'b1;
          end
          if (id_ar && (OUT_COUNT_W'(slot) == open_count_q - OUT_COUNT_W'(id_r_done))) begin
            open_len_q[slot]     <= LEN_W'(axi_arlen);
            open_flushed_q[slot] <= ar_flushed_q || job_flush;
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
      end
    end

    // Client side, numbered from the flush: beats kept from the bus,
    // requested and delivered. A flush drops the request taken with it.
    logic [SEQ_W-1:0] kept_q;
    logic [SEQ_W-1:0] requested_q;
    logic [SEQ_W-1:0] received_q;
    logic             req_fire;
    logic             data_fire;

    localparam bit observed = (OBSERVED == NUM_RD) || (id == OBSERVED);

    assign kept_seq[id] = kept_q;
    assign requested_seq[id] = requested_q;
    assign req_fire  = rd_req_valid[id] && rd_req_ready[id];
    assign data_fire = rd_data_valid[id] && rd_data_ready[id];
    assign track_request_take[id] = observed && req_fire && !track_request_q
                                    && track_request_pick && (rd_req_beats[id] != '0);
    assign track_beat_done[id] = data_fire && track_beat_q
                                 && (track_beat_id_q == AXI_ID_W'(id))
                                 && (track_beat_seq_q == received_q);
    assign track_request_done[id] = data_fire && track_request_q
                                    && (track_request_id_q == AXI_ID_W'(id))
                                    && (track_request_end_q == received_q + 1'b1);

    always_comb begin
      assume (rd_req_addr[id][BEAT_SHIFT-1:0] == '0);
      if (PAGE_END) begin
        assume (rd_req_page_offset[id][11:BEAT_SHIFT+3] == '1);
      end
      assume (rd_req_beats[id] <= BEATS_W'(REQUEST_BEATS_MAX));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kept_q      <= '0;
        requested_q <= '0;
        received_q  <= '0;
      end else begin
        if (id_r && beat_kept[id]) begin
          kept_q <= kept_q + 1'b1;
        end
        if (job_flush) begin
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

    // Beat numbers as offsets from the client's next beat, moved up by the
    // longest request so that a tracked request begun earlier stays positive
    localparam int unsigned BACK = REQUEST_BEATS_MAX;

    function automatic logic [SEQ_W-1:0] offset(logic [SEQ_W-1:0] seq);
      return seq - received_q + SEQ_W'(BACK);
    endfunction

    logic tracking_request;
    logic [SEQ_W-1:0] request_start;
    logic [SEQ_W-1:0] request_end;

    assign tracking_request = track_request_q && (track_request_id_q == AXI_ID_W'(id));
    assign request_end = offset(track_request_end_q);
    assign request_start = request_end - SEQ_W'(track_request_beats_q);

    logic in_request;
    logic drain;
    logic s1_here;
    logic ar_here;

    assign in_request = tracking_request && (offset(received_q) >= request_start)
                        && (offset(received_q) < request_end);
    assign drain   = u_rd.drain_q[id][0];
    assign s1_here = u_rd.r_valid_s1_q && (u_rd.r_tag_s1_q.id == AXI_ID_W'(id));
    assign ar_here = axi_arvalid && (axi_arid == AXI_ID_W'(id));

    always_comb begin
      if (rst_n) begin
        open_bounded : assert (open_count_q <= OUT_COUNT_W'(OUTSTANDING_MAX));
        if (observed && !suspend_q && rd_data_valid[id]) begin
          client_beat_owed : assert (requested_q != received_q);
          client_beat_in_order : assert (rd_data[id][0]
                                         == (track_beat_q && (track_beat_id_q == AXI_ID_W'(id))
                                             && (track_beat_seq_q == received_q)));
          if (in_request) begin
            client_last_on_last : assert (rd_data_last[id]
                                          == (offset(received_q) + 1'b1 == request_end));
          end
        end
      end
    end

    // A flush that meets bursts of this ID on the bus, a request after it,
    // and the last beat of that request delivered
    logic flush_in_flight_q;
    logic renewed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_in_flight_q <= 1'b0;
        renewed_q         <= 1'b0;
      end else begin
        if (job_flush && open_count[id] != '0) begin
          flush_in_flight_q <= 1'b1;
        end
        if (flush_in_flight_q && req_fire && !job_flush) begin
          renewed_q <= 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        cover_flush_then_last : cover (renewed_q && in_request && data_fire &&
                                       rd_data_last[id]);
      end
    end

    // Strengthening invariants: every granted burst of this ID in the
    // order of the engine's track FIFO, and the beats still owed
    localparam int unsigned LIST_MAX = OUTSTANDING_MAX + 2;

    logic [LIST_MAX-1:0]            list_valid;
    logic [LIST_MAX-1:0]            list_kept;
    logic [LIST_MAX-1:0][SEQ_W-1:0] list_beats;
    logic [SEQ_W-1:0]               granted_end;
    logic [SEQ_W-1:0]               kept_owed;
    logic [RX_COUNT_W+1:0]          pending;
    logic [OUT_COUNT_W+1:0]         flushed_bursts;
    logic [OUT_COUNT_W+1:0]         listed;

    always_comb begin
      list_valid     = '0;
      list_kept      = '0;
      list_beats     = '0;
      granted_end    = kept_q;
      kept_owed      = '0;
      pending        = '0;
      flushed_bursts = '0;
      listed         = '0;

      list_valid[0] = s1_here && u_rd.r_tag_s1_q.last;
      list_kept[0]  = s1_kept_q;
      list_beats[0] = SEQ_W'(s1_len_q) + 1'b1;
      pending       = (RX_COUNT_W + 2)'(s1_here);

      for (int slot = 0; slot < OUTSTANDING_MAX; slot++) begin
        list_valid[slot+1] = OUT_COUNT_W'(slot) < open_count_q;
        list_kept[slot+1]  = !open_flushed_q[slot];
        list_beats[slot+1] = SEQ_W'(open_len_q[slot]) + 1'b1;
        if (list_valid[slot+1]) begin
          pending = pending + (RX_COUNT_W + 2)'(open_len_q[slot]) + 1'b1
                    - ((slot == 0) ? (RX_COUNT_W + 2)'(open_beat_q) : '0);
          if (list_kept[slot+1]) begin
            granted_end = granted_end + list_beats[slot+1]
                          - ((slot == 0) ? SEQ_W'(open_beat_q) : '0);
          end
        end
      end

      list_valid[LIST_MAX-1] = ar_here;
      list_kept[LIST_MAX-1]  = !ar_flushed_q;
      list_beats[LIST_MAX-1] = SEQ_W'(axi_arlen[LEN_W-1:0]) + 1'b1;
      if (ar_here) begin
        pending = pending + (RX_COUNT_W + 2)'(axi_arlen[LEN_W-1:0]) + 1'b1;
        if (!ar_flushed_q) begin
          granted_end = granted_end + list_beats[LIST_MAX-1];
        end
      end
      kept_owed = granted_end - kept_q;

      for (int entry = 0; entry < LIST_MAX; entry++) begin
        listed = listed + (OUT_COUNT_W + 2)'(list_valid[entry]);
        if (list_valid[entry] && !list_kept[entry]) begin
          flushed_bursts = flushed_bursts + 1'b1;
        end
      end
    end

    // Queued and unqueued beats of the request being cut
    logic [BURST_QUEUE_DEPTH-1:0][SEQ_W-1:0] queue_beats;
    logic [BURST_QUEUE_DEPTH-1:0]            queue_valid;
    logic [SEQ_W-1:0]                        queued_end;
    logic                                    cutting;

    assign cutting = u_rd.g_client[id].u_request.req_active_q;

    always_comb begin
      logic [ADDR_W+LEN_W:0] entry;
      queued_end = granted_end;
      for (int slot = 0; slot < BURST_QUEUE_DEPTH; slot++) begin
        entry = u_rd.g_client[id].u_burst_queue.entry_q[slot];
        queue_valid[slot] = slot < int'(u_rd.g_client[id].u_burst_queue.count_q);
        queue_beats[slot] = SEQ_W'(entry[LEN_W:1]) + 1'b1;
        if (queue_valid[slot]) begin
          queued_end = queued_end + queue_beats[slot];
        end
      end
    end

    logic [RX_COUNT_W-1:0] rx_count;
    logic [RX_PTR_W-1:0]   rx_read;
    logic                  s1_kept_here;

    assign rx_count = u_rd.g_receive[id].g_rx_slice[0].u_rx_data_fifo.fifo_count_q;
    assign rx_read  = u_rd.g_receive[id].g_rx_slice[0].u_rx_data_fifo.fifo_rd_ptr_q;
    assign s1_kept_here = s1_here && s1_kept_q;

    // The tracked beat as a count of beats ahead of the client's next beat
    logic             tracking_beat;
    logic [SEQ_W-1:0] beat_ahead;

    assign tracking_beat = track_beat_q && (track_beat_id_q == AXI_ID_W'(id));
    assign beat_ahead    = track_beat_seq_q - received_q;

    // Slot of the tracked beat in the receive FIFO
    logic                beat_held_q;
    logic [RX_PTR_W-1:0] beat_slot_q;
    logic [RX_PTR_W-1:0] rx_write;
    logic                push_here;
    logic                pop_here;

    assign rx_write  = u_rd.g_receive[id].g_rx_slice[0].u_rx_data_fifo.fifo_wr_ptr_q;
    assign push_here = u_rd.rx_push[id];
    assign pop_here  = u_rd.rx_pop[id] && (rx_count != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_held_q <= 1'b0;
        beat_slot_q <= '0;
      end else if (job_flush || (|track_beat_done)) begin
        beat_held_q <= 1'b0;
      end else if (push_here && s1_here && s1_tracked_q) begin
        beat_held_q <= 1'b1;
        beat_slot_q <= rx_write;
      end else if (pop_here && (rx_read == beat_slot_q)) begin
        beat_held_q <= 1'b0;
      end
    end

    // Checks over the listed bursts, the queue and the FIFO slots
    logic flushed_first;
    logic lengths_bounded;
    logic rx_data_right;

    always_comb begin
      logic                kept_seen;
      logic [RX_PTR_W-1:0] ahead;
      flushed_first   = 1'b1;
      lengths_bounded = 1'b1;
      rx_data_right   = 1'b1;
      kept_seen       = 1'b0;
      for (int entry = 0; entry < LIST_MAX; entry++) begin
        if (list_valid[entry]) begin
          if (!list_kept[entry] && kept_seen) begin
            flushed_first = 1'b0;
          end
          kept_seen = kept_seen || list_kept[entry];
          if (list_beats[entry] > SEQ_W'(REQUEST_BEATS_MAX)) begin
            lengths_bounded = 1'b0;
          end
        end
      end
      for (int slot = 0; slot < BURST_QUEUE_DEPTH; slot++) begin
        if (queue_valid[slot] && (queue_beats[slot] > SEQ_W'(REQUEST_BEATS_MAX))) begin
          lengths_bounded = 1'b0;
        end
      end
      for (int slot = 0; slot < RX_DEPTH; slot++) begin
        ahead = RX_PTR_W'(slot) - rx_read;
        if (((ahead < RX_PTR_W'(rx_count)) || (rx_count == RX_COUNT_W'(RX_DEPTH)))
            && (u_rd.g_receive[id].g_rx_slice[0].u_rx_data_fifo.fifo_mem_q[slot][0]
                != (beat_held_q && (beat_slot_q == RX_PTR_W'(slot))))) begin
          rx_data_right = 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        // Bookkeeping of the engine against the bus
        invariant_track_count : assert ((OUT_COUNT_W + 2)'(u_rd.g_receive[id].u_track_fifo.fifo_count_q)
                                        == listed);
        invariant_discard : assert ((OUT_COUNT_W + 2)'(u_rd.discard_q[id][0]) == flushed_bursts);
        invariant_room : assert ((RX_COUNT_W + 2)'(u_rd.room_q[id]) + (RX_COUNT_W + 2)'(rx_count)
                                 + pending == (RX_COUNT_W + 2)'(RX_DEPTH));
        invariant_open_beat : assert ((open_count_q == '0) ? (open_beat_q == '0)
                                                           : (open_beat_q <= open_len_q[0]));
        if (s1_here) begin
          invariant_s1_burst : assert (u_rd.r_tag_s1_q.last ? (open_beat_q == '0)
                                       : ((open_count_q != '0) && (open_beat_q != '0)
                                          && (open_flushed_q[0] == !s1_kept_q)));
        end
        if (ar_flushed_q) begin
          invariant_ar_flushed : assert (axi_arvalid);
        end
        invariant_flushed_first : assert (flushed_first);
        invariant_burst_length : assert (lengths_bounded);
        if (cutting) begin
          invariant_cut_length : assert ((u_rd.g_client[id].u_request.req_beats_q != '0)
                                         && (u_rd.g_client[id].u_request.req_beats_q
                                             <= BEATS_W'(REQUEST_BEATS_MAX)));
        end
      end
      if (rst_n && (id == OBSERVED)) begin
        // Every requested beat is granted, queued or still being cut
        invariant_requested : assert (requested_q == queued_end
                                      + (cutting ? SEQ_W'(u_rd.g_client[id].u_request.req_beats_q)
                                                 : '0));
        // Nothing new while the receive FIFO is drained
        if (drain) begin
          invariant_drain : assert ((requested_q == received_q) && (kept_q == received_q)
                                    && !s1_kept_here);
        end
        // With the error still set after a flush, nothing is granted
        if (error_q && !suspend_q) begin
          invariant_error_kept : assert ((kept_owed == '0) && !s1_kept_here && (kept_q == received_q));
        end
        // FIFO pointers
        invariant_rx_pointers : assert (
            (u_rd.g_receive[id].g_rx_slice[0].u_rx_data_fifo.fifo_wr_ptr_q
             == rx_read + RX_PTR_W'(rx_count))
            && (rx_count <= RX_COUNT_W'(RX_DEPTH))
            && (u_rd.g_receive[id].u_rx_last_fifo.fifo_rd_ptr_q == rx_read)
            && (u_rd.g_receive[id].u_rx_last_fifo.fifo_wr_ptr_q
                == u_rd.g_receive[id].g_rx_slice[0].u_rx_data_fifo.fifo_wr_ptr_q)
            && (u_rd.g_receive[id].u_rx_last_fifo.fifo_count_q == rx_count));
        invariant_track_pointers : assert (
            int'(u_rd.g_receive[id].u_track_fifo.fifo_wr_ptr_q)
            == (int'(u_rd.g_receive[id].u_track_fifo.fifo_rd_ptr_q)
                + int'(u_rd.g_receive[id].u_track_fifo.fifo_count_q)) % OUTSTANDING_MAX);
        if (!suspend_q && !drain) begin
          // Beats in the FIFO and the data stage carry the next numbers
          invariant_kept : assert (received_q + SEQ_W'(rx_count) + SEQ_W'(s1_kept_here) == kept_q);
          if (s1_kept_here) begin
            invariant_s1_data : assert (u_rd.r_data_s1_q[0]
                                        == (track_beat_q && (track_beat_id_q == AXI_ID_W'(id))
                                            && (track_beat_seq_q == kept_q - 1'b1)));
          end
          invariant_rx_data : assert (rx_data_right);
          // The tracked beat is in the data stage or in its slot
          invariant_track_beat : assert (
              beat_held_q ? (tracking_beat && !(s1_here && s1_tracked_q)
                             && ((RX_PTR_W'(beat_slot_q - rx_read) < RX_PTR_W'(rx_count))
                                 || (rx_count == RX_COUNT_W'(RX_DEPTH)))
                             && (SEQ_W'(RX_PTR_W'(beat_slot_q - rx_read)) == beat_ahead))
                          : (tracking_beat == (s1_kept_here && s1_tracked_q)));
          if (s1_here && s1_tracked_q) begin
            invariant_s1_tracked : assert (s1_kept_q && tracking_beat
                                           && (track_beat_seq_q == kept_q - 1'b1));
          end
        end
        if (tracking_beat) begin
          invariant_track_beat_drain : assert (!drain);
        end
        invariant_held_tracked : assert (!beat_held_q || tracking_beat);
      end
    end

    // Queued bursts are already inside their page
    for (genvar slot = 0; slot < BURST_QUEUE_DEPTH; slot++) begin : g_slot
      logic [ADDR_W+LEN_W:0] entry;

      assign entry = u_rd.g_client[id].u_burst_queue.entry_q[slot];

      always_comb begin
        if (rst_n && (slot < int'(u_rd.g_client[id].u_burst_queue.count_q))) begin
          queued_in_page : assert (in_page(entry[LEN_W+ADDR_W:LEN_W+1], entry[LEN_W:1]));
        end
      end
    end : g_slot

  end : g_id

  // Bus rules
  always_comb begin
    if (rst_n) begin
      outstanding_bounded : assert (outstanding_total <= (OUT_COUNT_W + 2)'(OUTSTANDING_MAX));
      invariant_outstanding : assert (u_rd.outstanding_q <= OUT_COUNT_W'(OUTSTANDING_MAX));
      if (u_rd.r_valid_s1_q) begin
        invariant_s1_id : assert (int'(u_rd.r_tag_s1_q.id) < NUM_RD);
      end
      invariant_tracked_id : assert (
          ((OBSERVED == NUM_RD)
           || ((!track_beat_q || (track_beat_id_q == AXI_ID_W'(OBSERVED)))
               && (!track_request_q || (track_request_id_q == AXI_ID_W'(OBSERVED)))))
          && (!s1_tracked_q
              || (track_beat_q && s1_kept_q && u_rd.r_valid_s1_q
                  && (u_rd.r_tag_s1_q.id == track_beat_id_q))));
      outstanding_matches : assert ((OUT_COUNT_W + 2)'(u_rd.outstanding_q)
                                    == outstanding_total + (OUT_COUNT_W + 2)'(axi_arvalid)
                                       + (OUT_COUNT_W + 2)'(u_rd.r_valid_s1_q
                                                            && u_rd.r_tag_s1_q.last));
      if (ready_due_q) begin
        rready_high : assert (axi_rready);
      end
      if (axi_arvalid) begin
        ar_in_page : assert (in_page(axi_araddr, LEN_W'(axi_arlen)));
        ar_id_known : assert (int'(axi_arid) < NUM_RD);
        ar_length : assert (axi_arlen < 8'(BURST_MAX));
      end
    end
  end

endmodule
