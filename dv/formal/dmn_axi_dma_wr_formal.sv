// Formal harness of the write engine: bursts inside 4 KB, AW and W bursts
// in grant order with the granted length, WLAST on the last beat, BREADY
// held high and every response counted once against its own ID. One data
// beat, chosen by client and number, carries a set data bit, so it must
// leave in its place in the client's order.
module dmn_axi_dma_wr_formal
  import dmn_pkg::*;
#(
  parameter  int unsigned OUTSTANDING_MAX   = 2,
  parameter  int unsigned TX_DEPTH          = 16,
  parameter  int unsigned W_QUEUE_DEPTH     = 2,
  parameter  int unsigned BURST_QUEUE_DEPTH = 2,
  parameter  int unsigned REQUEST_BEATS_MAX = 6,
  localparam int unsigned LEN_W             = $clog2(BURST_MAX),
  localparam int unsigned CLIENT_W          = (NUM_WR > 1) ? $clog2(NUM_WR) : 1,
  localparam int unsigned SEQ_W             = 5,
  localparam int unsigned OUT_COUNT_W       = $clog2(OUTSTANDING_MAX + 1),
  localparam int unsigned BEAT_SHIFT        = $clog2(BEAT_BYTES)
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic [NUM_WR-1:0]              wr_req_valid,
  input logic [NUM_WR-1:0][11:0]        wr_req_page_offset,
  input logic [NUM_WR-1:0][BEATS_W-1:0] wr_req_beats,
  input logic [NUM_WR-1:0]              wr_data_valid,
  input logic [NUM_WR-1:0][DATA_W-1:0]  wr_data,
  input logic [NUM_WR-1:0][STRB_W-1:0]  wr_strb,
  input logic                           job_flush,
  input logic                           issue_block,
  input logic                           axi_awready,
  input logic                           axi_wready,
  input logic [AXI_ID_W-1:0]            axi_bid,
  input logic                           axi_bvalid,
  input logic [CLIENT_W-1:0]            track_client,
  input logic [SEQ_W-1:0]               track_seq
);

  logic [NUM_WR-1:0][ADDR_W-1:0] wr_req_addr;
  logic [NUM_WR-1:0]             wr_req_ready;
  logic [NUM_WR-1:0]             wr_data_ready;
  logic [NUM_WR-1:0]             wr_idle;
  logic                          wr_dma_idle;
  logic [AXI_ID_W-1:0]           axi_awid;
  logic [ADDR_W-1:0]             axi_awaddr;
  logic [7:0]                    axi_awlen;
  logic                          axi_awvalid;
  logic [DATA_W-1:0]             axi_wdata;
  logic [STRB_W-1:0]             axi_wstrb;
  logic                          axi_wlast;
  logic                          axi_wvalid;
  logic                          axi_bready;

  // One context: the proofs here are those of the single-job engine
  ctx_t [NUM_WR-1:0] wr_req_ctx;
  ctx_t              wr_bus_ctx_unused;

  assign wr_req_ctx = '0;

  dmn_axi_dma_wr #(
      .CONTEXTS          (1),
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
    .dma_wr_issue_block (issue_block || job_flush),
    .wr_ctx_idle        (wr_dma_idle),
    .wr_bus_ctx         (wr_bus_ctx_unused),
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

  // True when a burst of len + 1 beats from this address stays in its page
  function automatic logic in_page(logic [ADDR_W-1:0] addr, logic [LEN_W-1:0] len);
    return ({1'b0, addr[11:BEAT_SHIFT]} + 9'(len) + 1'b1) <= 9'(4096 / BEAT_BYTES);
  endfunction

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [LEN_W-1:0]    len;
  } burst_t;

  logic   aw_fire;
  logic   w_fire;
  logic   b_fire;
  logic   grant;
  burst_t grant_burst;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [LEN_W-1:0]    len;
  } w_entry_t;

  localparam int unsigned TX_COUNT_W_MAX = $clog2(TX_DEPTH + BURST_MAX + 1);

  assign aw_fire = axi_awvalid && axi_awready;
  assign w_fire  = axi_wvalid && axi_wready;
  assign b_fire  = axi_bvalid && axi_bready;
  assign grant   = u_wr.grant_any;
  assign grant_burst = '{client: u_wr.grant_index, len: u_wr.grant_burst.len};

  // The tracked beat is chosen once
  logic [CLIENT_W-1:0] track_client_q;
  logic [SEQ_W-1:0]    track_seq_q;
  logic                ready_due_q;

  always_ff @(posedge clk) begin
    track_client_q <= track_client;
    track_seq_q    <= track_seq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_due_q <= 1'b0;
    end else begin
      ready_due_q <= 1'b1;
    end
  end

  always_comb begin
    if (u_start.started_q) begin
      assume ((track_client == track_client_q) && (track_seq == track_seq_q));
    end
    if (!rst_n || !axi_bready) begin
      assume (!axi_bvalid);
    end
    if (axi_bvalid) begin
      assume (axi_bid < AXI_ID_W'(NUM_WR));
    end
  end

  // Granted bursts in order, once for the AW channel and once for W
  localparam int unsigned ORDER_DEPTH = OUTSTANDING_MAX + 1;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH + 1);

  burst_t [ORDER_DEPTH-1:0] aw_order_q;
  logic   [ORDER_W-1:0]     aw_count_q;
  burst_t [ORDER_DEPTH-1:0] w_order_q;
  logic   [ORDER_W-1:0]     w_count_q;
  logic   [LEN_W-1:0]       w_beat_q;
  logic                     w_burst_end;

  assign w_burst_end = w_fire && axi_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_order_q <= '0;
      aw_count_q <= '0;
      w_order_q  <= '0;
      w_count_q  <= '0;
      w_beat_q   <= '0;
    end else begin
      for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
        if (aw_fire) begin
          aw_order_q[slot] <= (slot + 1 < ORDER_DEPTH) ? aw_order_q[slot+1] : '0;
        end
        if (grant && (ORDER_W'(slot) == aw_count_q - ORDER_W'(aw_fire))) begin
          aw_order_q[slot] <= grant_burst;
        end
        if (w_burst_end) begin
          w_order_q[slot] <= (slot + 1 < ORDER_DEPTH) ? w_order_q[slot+1] : '0;
        end
        if (grant && (ORDER_W'(slot) == w_count_q - ORDER_W'(w_burst_end))) begin
          w_order_q[slot] <= grant_burst;
        end
      end
      aw_count_q <= aw_count_q + ORDER_W'(grant) - ORDER_W'(aw_fire);
      w_count_q  <= w_count_q + ORDER_W'(grant) - ORDER_W'(w_burst_end);
      if (w_fire) begin
        w_beat_q <= axi_wlast ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  // Responses: the memory answers a burst once its address and last beat
  // have both been taken
  logic [NUM_WR-1:0][OUT_COUNT_W-1:0] granted_open;

  for (genvar id = 0; id < NUM_WR; id++) begin : g_id

    logic [OUT_COUNT_W-1:0] aw_done_q;
    logic [OUT_COUNT_W-1:0] w_done_q;
    logic [OUT_COUNT_W-1:0] granted_q;
    logic                   id_b;
    logic                   id_b_stage_q;

    assign id_b = b_fire && (axi_bid == AXI_ID_W'(id));

    // Counts of bursts not yet answered: granted, address taken, data taken
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aw_done_q    <= '0;
        w_done_q     <= '0;
        granted_q    <= '0;
        id_b_stage_q <= 1'b0;
      end else begin
        id_b_stage_q <= id_b;
        aw_done_q <= aw_done_q + OUT_COUNT_W'(aw_fire && (axi_awid == AXI_ID_W'(id)))
                     - OUT_COUNT_W'(id_b);
        w_done_q  <= w_done_q + OUT_COUNT_W'(w_burst_end && (w_order_q[0].client == CLIENT_W'(id)))
                     - OUT_COUNT_W'(id_b);
        granted_q <= granted_q + OUT_COUNT_W'(grant && (grant_burst.client == CLIENT_W'(id)))
                     - OUT_COUNT_W'(id_b_stage_q);
      end
    end

    assign granted_open[id] = granted_q;

    always_comb begin
      if (axi_bvalid && (axi_bid == AXI_ID_W'(id))) begin
        assume ((aw_done_q != '0) && (w_done_q != '0));
      end
    end

    always_comb begin
      if (rst_n) begin
        response_counted : assert (u_wr.resp_pending_q[id] == granted_q);
        if (wr_idle[id]) begin
          idle_means_answered : assert (granted_q == '0);
        end
      end
    end

    // Client data: beats numbered as they are pushed and as they leave
    logic [SEQ_W-1:0] pushed_q;
    logic [SEQ_W-1:0] taken_q;
    logic             drain_end;
    logic             tracked_beat;

    assign drain_end = u_wr.drain_q[id][0] && u_wr.tx_empty[id] && !job_flush;
    assign tracked_beat = (track_client == CLIENT_W'(id)) && (track_seq == pushed_q);

    always_comb begin
      assume (wr_req_page_offset[id][BEAT_SHIFT-1:0] == '0);
      assume (wr_req_beats[id] <= BEATS_W'(REQUEST_BEATS_MAX));
      assume (wr_data[id][0] == tracked_beat);
      assume (wr_strb[id][0] == tracked_beat);
    end

    // Only the page offset matters to the cut, so requests start in page 0
    assign wr_req_addr[id] = ADDR_W'(wr_req_page_offset[id]);

    // Beats left behind by a flush are dropped unseen, so numbering goes on
    // from the first beat pushed after the drain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pushed_q <= '0;
        taken_q  <= '0;
      end else begin
        if (wr_data_valid[id] && wr_data_ready[id]) begin
          pushed_q <= pushed_q + 1'b1;
        end
        if (drain_end) begin
          taken_q <= pushed_q;
        end else if (u_wr.w_take[id]) begin
          taken_q <= taken_q + 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n && u_wr.w_take[id]) begin
        client_beat_in_order : assert (u_wr.tx_data[id][0]
                                       == ((track_client == CLIENT_W'(id))
                                           && (track_seq == taken_q)));
        client_strobe_in_order : assert (u_wr.tx_strb[id][0] == u_wr.tx_data[id][0]);
      end
    end

    // Strengthening invariants: the data FIFO holds the last beats pushed,
    // and the beats claimed by granted bursts are the first of them
    localparam int unsigned DEPTH = (id == WR_COMPLETION) ? BURST_MAX : TX_DEPTH;
    localparam int unsigned PTR_W = $clog2(DEPTH);
    localparam int unsigned FIFO_COUNT_W = $clog2(DEPTH + 1);
    localparam int unsigned W_COUNT_W = $clog2(W_QUEUE_DEPTH + 1);

    logic [FIFO_COUNT_W-1:0] tx_count;
    logic [PTR_W-1:0]        tx_read;
    logic [TX_COUNT_W_MAX:0] claimed_beats;
    logic                    tx_data_right;

    logic [SEQ_W-1:0] track_ahead;

    // Slot of the tracked beat while this FIFO holds it
    logic             held;
    logic             held_q;
    logic [PTR_W-1:0] held_slot_q;

    assign held = held_q && (track_client == CLIENT_W'(id));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q      <= 1'b0;
        held_slot_q <= '0;
      end else begin
        if (u_wr.tx_pop[id] && (tx_read == held_slot_q)) begin
          held_q <= 1'b0;
        end
        if (wr_data_valid[id] && wr_data_ready[id] && tracked_beat) begin
          held_q      <= 1'b1;
          held_slot_q <= u_wr.g_client[id].u_tx_data_fifo.fifo_wr_ptr_q;
        end
      end
    end

    assign tx_count = u_wr.g_client[id].u_tx_data_fifo.fifo_count_q;
    assign track_ahead = track_seq - (pushed_q - SEQ_W'(tx_count));
    assign tx_read  = u_wr.g_client[id].u_tx_data_fifo.fifo_rd_ptr_q;

    always_comb begin
      logic [PTR_W-1:0] ahead;
      w_entry_t         entry;
      logic [W_COUNT_W-1:0] queued;
      tx_data_right = 1'b1;
      for (int slot = 0; slot < DEPTH; slot++) begin
        ahead = PTR_W'(slot) - tx_read;
        if ((ahead < PTR_W'(tx_count)) || (tx_count == FIFO_COUNT_W'(DEPTH))) begin
          if ((u_wr.g_client[id].u_tx_data_fifo.fifo_mem_q[slot][0]
               != (held && (held_slot_q == PTR_W'(slot))))
              || (u_wr.g_client[id].u_tx_strb_fifo.fifo_mem_q[slot][0]
                  != u_wr.g_client[id].u_tx_data_fifo.fifo_mem_q[slot][0])) begin
            tx_data_right = 1'b0;
          end
        end
      end
      claimed_beats = '0;
      queued = u_wr.u_w_queue.fifo_count_q;
      for (int slot = 0; slot < W_QUEUE_DEPTH; slot++) begin
        entry = u_wr.u_w_queue.fifo_mem_q[(int'(u_wr.u_w_queue.fifo_rd_ptr_q) + slot) % W_QUEUE_DEPTH];
        if ((W_COUNT_W'(slot) < queued) && (entry.client == CLIENT_W'(id))) begin
          claimed_beats = claimed_beats + (TX_COUNT_W_MAX + 1)'(entry.len) + 1'b1
                          - ((slot == 0) ? (TX_COUNT_W_MAX + 1)'(u_wr.w_beat_q) : '0);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        invariant_tx_pointers : assert (
            (int'(u_wr.g_client[id].u_tx_data_fifo.fifo_wr_ptr_q)
             == (int'(tx_read) + int'(tx_count)) % DEPTH)
            && (tx_count <= FIFO_COUNT_W'(DEPTH))
            && (u_wr.g_client[id].u_tx_strb_fifo.fifo_rd_ptr_q == tx_read)
            && (u_wr.g_client[id].u_tx_strb_fifo.fifo_wr_ptr_q
                == u_wr.g_client[id].u_tx_data_fifo.fifo_wr_ptr_q)
            && (u_wr.g_client[id].u_tx_strb_fifo.fifo_count_q == tx_count));
        invariant_tx_data : assert (tx_data_right);
        if (track_client == CLIENT_W'(id)) begin
          invariant_held : assert (held ? ((PTR_W'(held_slot_q - tx_read) < PTR_W'(tx_count)
                                            || (tx_count == FIFO_COUNT_W'(DEPTH)))
                                           && (SEQ_W'(PTR_W'(held_slot_q - tx_read)) == track_ahead))
                                        : (track_ahead >= SEQ_W'(tx_count)));
        end
        invariant_claimed : assert (((TX_COUNT_W_MAX + 1)'(u_wr.claimed_q[id]) == claimed_beats)
                                    && (claimed_beats <= (TX_COUNT_W_MAX + 1)'(tx_count)));
        if (!u_wr.drain_q[id][0] || (u_wr.claimed_q[id] != '0)) begin
          invariant_taken : assert (taken_q + SEQ_W'(tx_count) == pushed_q);
        end
        if (u_wr.drain_q[id][0]) begin
          invariant_drain : assert (!u_wr.g_client[id].u_request.req_active_q
                                    && (u_wr.g_client[id].u_burst_queue.count_q == '0));
        end
      end
    end

    // Queued bursts are already inside their page
    for (genvar slot = 0; slot < BURST_QUEUE_DEPTH; slot++) begin : g_slot
      logic [ADDR_W+LEN_W-1:0] entry;

      assign entry = u_wr.g_client[id].u_burst_queue.entry_q[slot];

      always_comb begin
        if (rst_n && (slot < int'(u_wr.g_client[id].u_burst_queue.count_q))) begin
          queued_in_page : assert (in_page(entry[LEN_W+ADDR_W-1:LEN_W], entry[LEN_W-1:0]));
        end
      end
    end : g_slot

  end : g_id

  // The W register holds the beat it loaded
  logic w_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_data_q <= 1'b0;
    end else if (u_wr.w_load) begin
      w_data_q <= u_wr.tx_data[u_wr.wq_head.client][0];
    end
  end

  // The W queue
  always_comb begin
    if (rst_n) begin
      invariant_w_queue : assert (
          (int'(u_wr.u_w_queue.fifo_wr_ptr_q)
           == (int'(u_wr.u_w_queue.fifo_rd_ptr_q) + int'(u_wr.u_w_queue.fifo_count_q))
              % W_QUEUE_DEPTH)
          && (u_wr.u_w_queue.fifo_count_q <= ($clog2(W_QUEUE_DEPTH + 1))'(W_QUEUE_DEPTH))
          && (u_wr.wq_empty ? (u_wr.w_beat_q == '0) : (u_wr.w_beat_q <= u_wr.wq_head.len)));
    end
  end

  // Bus rules
  always_comb begin
    if (rst_n) begin
      order_bounded : assert ((aw_count_q <= ORDER_W'(ORDER_DEPTH))
                              && (w_count_q <= ORDER_W'(ORDER_DEPTH)));
      outstanding_counted : assert (u_wr.outstanding_q
                                    == OUT_COUNT_W'(granted_open[0]) + OUT_COUNT_W'(granted_open[1]));
      outstanding_bounded : assert (u_wr.outstanding_q <= OUT_COUNT_W'(OUTSTANDING_MAX));
      aw_pending : assert (aw_count_q == ORDER_W'(axi_awvalid));
      w_pending : assert (w_count_q == ORDER_W'(u_wr.u_w_queue.fifo_count_q)
                                       + ORDER_W'(axi_wvalid && axi_wlast));
      if (ready_due_q) begin
        bready_high : assert (axi_bready);
      end
      if (axi_awvalid) begin
        aw_id_known : assert (axi_awid < AXI_ID_W'(NUM_WR));
        aw_in_page : assert (in_page(axi_awaddr, LEN_W'(axi_awlen)));
        aw_granted : assert ((aw_count_q != '0) && (axi_awid == AXI_ID_W'(aw_order_q[0].client))
                             && (axi_awlen == 8'(aw_order_q[0].len)));
      end
      if (axi_wvalid) begin
        w_granted : assert (w_count_q != '0);
        wlast_on_last : assert (axi_wlast == (w_beat_q == w_order_q[0].len));
        client_w_data : assert ((axi_wdata[0] == w_data_q) && (axi_wstrb[0] == w_data_q));
      end
    end
  end

endmodule
