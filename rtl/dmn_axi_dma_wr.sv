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
  logic [NUM_WR-1:0]                   req_active;
  burst_t [NUM_WR-1:0]                 burst_head;
  logic [NUM_WR-1:0]                   burst_valid;
  logic [NUM_WR-1:0][TX_COUNT_W-1:0]   claimed_q;
  logic [NUM_WR-1:0][OUT_COUNT_W-1:0]  resp_pending_q;
  logic [NUM_WR-1:0]                   drain_q;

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
    burst_t                  burst_new;
    logic                    burst_last_unused;
    logic [TX_COUNT_W-1:0]   unclaimed;
    logic [FIFO_COUNT_W-1:0] count;
    logic                    strb_full_unused;
    logic                    strb_empty_unused;
    logic [FIFO_COUNT_W-1:0] strb_count_unused;

    dmn_dma_request u_request (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (wr_req_valid[client]),
      .req_ready   (wr_req_ready[client]),
      .req_addr    (wr_req_addr[client]),
      .req_beats   (wr_req_beats[client]),
      .req_hold    (drain_q[client]),
      .burst_valid (req_active[client]),
      .burst_ready (burst_ready),
      .burst_addr  (burst_new.addr),
      .burst_len   (burst_new.len),
      .burst_last  (burst_last_unused),
      .job_flush   (job_flush)
    );

    assign burst_ready = !queue_full;
    assign burst_push  = req_active[client] && burst_ready;

    dmn_dma_burst_queue #(
        .DEPTH (BURST_QUEUE_DEPTH),
        .WIDTH ($bits(burst_t))
    ) u_burst_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (burst_push),
      .push_data  (burst_new),
      .full       (queue_full),
      .pop        (grant[client]),
      .head       (burst_head[client]),
      .head_valid (burst_valid[client]),
      .job_flush  (job_flush)
    );

    // A burst competes once every one of its beats is buffered
    assign unclaimed = tx_count[client] - claimed_q[client];
    assign eligible[client] = burst_valid[client]
                              && (unclaimed > TX_COUNT_W'(burst_head[client].len));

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
                             + (grant[client] ? TX_COUNT_W'(burst_head[client].len) + 1'b1 : '0)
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

    assign wr_idle[client] = !req_active[client] && !burst_valid[client] && tx_empty[client]
                             && !drain_q[client] && (resp_pending_q[client] == '0);

  end : g_client

  // Round-robin pick, starting after the last client served. A burst is
  // granted only into an empty AW register, so that AWREADY never reaches the
  // arbiter; AW then issues at most every other cycle.
  assign aw_free = !aw_valid_q;
  assign grant_enable = aw_free && !wq_full && !dma_wr_issue_block
                        && (outstanding_q < OUT_COUNT_W'(OUTSTANDING_MAX));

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
