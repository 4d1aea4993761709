// Write engine of the AXI4 master. Each client's request is cut into bursts
// like the reads, and a burst takes part in the round-robin only once all of
// its beats wait in the client's data FIFO. A granted burst loads the AW
// register and queues its client and length for the W side, which streams
// the beats on its own, so the next address never waits for earlier data.
module dmn_axi_dma_wr
  import dmn_pkg::*;
#(
  parameter int unsigned OUTSTANDING_MAX = 8,
  parameter int unsigned TX_DEPTH = 2 * BURST_MAX,
  parameter int unsigned W_QUEUE_DEPTH = 4
) (
  input  logic                           clk,
  input  logic                           rst_n,

  // Clients
  input  logic [NUM_WR-1:0]              wr_req_valid,
  output logic [NUM_WR-1:0]              wr_req_ready,
  input  logic [NUM_WR-1:0][ADDR_W-1:0]  wr_req_addr,
  input  logic [NUM_WR-1:0][BEATS_W-1:0] wr_req_beats,
  input  logic [NUM_WR-1:0]              wr_data_valid,
  output logic [NUM_WR-1:0]              wr_data_ready,
  input  logic [NUM_WR-1:0][DATA_W-1:0]  wr_data,
  input  logic [NUM_WR-1:0][STRB_W-1:0]  wr_strb,
  output logic [NUM_WR-1:0]              wr_idle,

  // Job control
  input  logic                           job_flush,
  input  logic                           dma_wr_issue_block,
  output logic                           wr_dma_idle,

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
  localparam int unsigned CUT_W = LEN_W + 1;
  localparam int unsigned PAGE_BEATS_W = 12 - $clog2(BEAT_BYTES) + 1;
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

  // Per-client state
  logic [NUM_WR-1:0]                   req_active_q;
  logic [NUM_WR-1:0][ADDR_W-1:0]       req_addr_q;
  logic [NUM_WR-1:0][BEATS_W-1:0]      req_beats_q;
  logic [NUM_WR-1:0][1:0]              burst_count_q;
  burst_t [NUM_WR-1:0]                 burst_q;
  burst_t [NUM_WR-1:0]                 burst_next_q;
  logic [NUM_WR-1:0]                   burst_valid;
  logic [NUM_WR-1:0][TX_COUNT_W-1:0]   claimed_q;
  logic [NUM_WR-1:0][OUT_COUNT_W-1:0]  resp_pending_q;
  logic [NUM_WR-1:0]                   drain_q;

  logic [NUM_WR-1:0]                   req_fire;
  logic [NUM_WR-1:0]                   burst_push;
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
  logic [CLIENT_W-1:0]                 rr_last_q;
  logic [CLIENT_W-1:0]                 grant_index;
  logic [NUM_WR-1:0]                   grant_pick;
  burst_t                              grant_burst;
  logic                                grant_any;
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

    logic [PAGE_BEATS_W-1:0] page_left;
    logic [CUT_W-1:0]        cut;
    burst_t                  burst_new;
    logic [TX_COUNT_W-1:0]   unclaimed;
    logic [FIFO_COUNT_W-1:0] count;
    logic                    strb_full_unused;
    logic                    strb_empty_unused;
    logic [FIFO_COUNT_W-1:0] strb_count_unused;

    assign wr_req_ready[client] = !req_active_q[client] && !drain_q[client];
    assign req_fire[client] = wr_req_valid[client] && wr_req_ready[client];

    // Beats to the next 4 KB boundary, 1 to 256
    assign page_left = PAGE_BEATS_W'(1 << (PAGE_BEATS_W - 1))
                       - PAGE_BEATS_W'(req_addr_q[client][11:$clog2(BEAT_BYTES)]);

    always_comb begin
      cut = CUT_W'(BURST_MAX);
      if (req_beats_q[client] < BEATS_W'(BURST_MAX)) begin
        cut = CUT_W'(req_beats_q[client]);
      end
      if (page_left < PAGE_BEATS_W'(cut)) begin
        cut = CUT_W'(page_left);
      end
    end

    assign burst_new.addr = req_addr_q[client];
    assign burst_new.len  = LEN_W'(cut - 1'b1);

    // Two cut bursts wait per client, so that cutting never waits on a grant
    assign burst_push[client] = req_active_q[client] && (burst_count_q[client] != 2'd2);
    assign burst_valid[client] = (burst_count_q[client] != '0);

    // A burst competes once every one of its beats is buffered
    assign unclaimed = tx_count[client] - claimed_q[client];
    assign eligible[client] = burst_valid[client]
                              && (unclaimed > TX_COUNT_W'(burst_q[client].len));

    // The request registers take no flush: a flush only clears the valid bits
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_addr_q[client]  <= '0;
        req_beats_q[client] <= '0;
      end else if (burst_push[client]) begin
        req_addr_q[client]  <= req_addr_q[client] + (ADDR_W'(cut) << $clog2(BEAT_BYTES));
        req_beats_q[client] <= req_beats_q[client] - BEATS_W'(cut);
      end else if (req_fire[client]) begin
        req_addr_q[client]  <= wr_req_addr[client];
        req_beats_q[client] <= wr_req_beats[client];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_active_q[client]  <= 1'b0;
        burst_count_q[client] <= '0;
        burst_q[client]       <= '0;
        burst_next_q[client]  <= '0;
      end else if (job_flush) begin
        req_active_q[client]  <= 1'b0;
        burst_count_q[client] <= '0;
      end else begin
        if (burst_push[client]) begin
          req_active_q[client] <= (req_beats_q[client] != BEATS_W'(cut));
        end else if (req_fire[client]) begin
          req_active_q[client] <= (wr_req_beats[client] != '0);
        end

        // Head moves up on a grant; the second slot takes every new burst
        if (grant[client] || burst_count_q[client] == '0) begin
          burst_q[client] <= (burst_count_q[client] == 2'd2) ? burst_next_q[client] : burst_new;
        end
        if (burst_push[client]) begin
          burst_next_q[client] <= burst_new;
        end
        if (burst_push[client] != grant[client]) begin
          burst_count_q[client] <= burst_push[client] ? burst_count_q[client] + 1'b1
                                                      : burst_count_q[client] - 1'b1;
        end
      end
    end

    // Data FIFOs; unclaimed beats are popped unseen after a flush
    assign wr_data_ready[client] = !tx_full[client] && !drain_q[client];
    assign tx_push[client] = wr_data_valid[client] && wr_data_ready[client];
    assign tx_pop[client] = w_take[client]
                            || (drain_q[client] && (claimed_q[client] == '0) && !tx_empty[client]);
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
        drain_q[client]        <= 1'b0;
      end else begin
        claimed_q[client] <= claimed_q[client]
                             + (grant[client] ? TX_COUNT_W'(burst_q[client].len) + 1'b1 : '0)
                             - TX_COUNT_W'(w_take[client]);

        if (grant[client] != b_hit[client]) begin
          resp_pending_q[client] <= grant[client] ? resp_pending_q[client] + 1'b1
                                                  : resp_pending_q[client] - 1'b1;
        end

        if (job_flush) begin
          drain_q[client] <= 1'b1;
        end else if (tx_empty[client]) begin
          drain_q[client] <= 1'b0;
        end
      end
    end

    assign wr_idle[client] = !req_active_q[client] && !burst_valid[client] && tx_empty[client]
                             && !drain_q[client] && (resp_pending_q[client] == '0);

  end : g_client

  // Round-robin pick, starting after the last client served
  assign aw_free = !aw_valid_q || axi_awready;

  always_comb begin
    logic found_after;
    logic found_first;
    logic [NUM_WR-1:0] pick_after;
    logic [NUM_WR-1:0] pick_first;
    found_after = 1'b0;
    found_first = 1'b0;
    pick_after = '0;
    pick_first = '0;
    for (int client = 0; client < NUM_WR; client++) begin
      if (eligible[client] && !found_after && (CLIENT_W'(client) > rr_last_q)) begin
        found_after = 1'b1;
        pick_after[client] = 1'b1;
      end
      if (eligible[client] && !found_first) begin
        found_first = 1'b1;
        pick_first[client] = 1'b1;
      end
    end
    grant_pick = found_after ? pick_after : pick_first;
    grant_any = found_first && aw_free && !wq_full && !dma_wr_issue_block
                && (outstanding_q < OUT_COUNT_W'(OUTSTANDING_MAX));
    grant = grant_any ? grant_pick : '0;
  end

  // Selected burst, as an AND-OR of the clients
  always_comb begin
    grant_index = '0;
    grant_burst = '0;
    for (int client = 0; client < NUM_WR; client++) begin
      if (grant_pick[client]) begin
        grant_index = grant_index | CLIENT_W'(client);
        grant_burst = grant_burst | burst_q[client];
      end
    end
  end

  // AW register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_last_q  <= '0;
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
      aw_burst_q <= '0;
    end else begin
      if (grant_any) begin
        rr_last_q  <= grant_index;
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
  assign w_load = !wq_empty && (!w_valid_q || axi_wready);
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

  assign wr_dma_idle = &wr_idle;

endmodule
