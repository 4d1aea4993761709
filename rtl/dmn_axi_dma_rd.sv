// Read engine of the AXI4 master. Each client's request is cut into bursts
// of at most BURST_MAX beats that stay inside a 4 KB page, and a round-robin
// arbiter sends one burst a cycle to the AR register once the client's
// receive FIFO has room for the whole burst. Read data is registered once,
// then pushed into the FIFO of its ID, so RREADY never drops. Every burst
// keeps its request's context, and a flush drops only that context's
// queued bursts, its data still to come and its beats already buffered.
module dmn_axi_dma_rd
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  parameter int unsigned OUTSTANDING_MAX = 8,
  parameter int unsigned RX_DEPTH = 32,
  parameter int unsigned BURST_QUEUE_DEPTH = 2
) (
  input  logic                           clk,
  input  logic                           rst_n,

  // Clients
  input  logic [NUM_RD-1:0]              rd_req_valid,
  output logic [NUM_RD-1:0]              rd_req_ready,
  input  logic [NUM_RD-1:0][ADDR_W-1:0]  rd_req_addr,
  input  logic [NUM_RD-1:0][BEATS_W-1:0] rd_req_beats,
  input  ctx_t [NUM_RD-1:0]              rd_req_ctx,
  output logic [NUM_RD-1:0]              rd_data_valid,
  input  logic [NUM_RD-1:0]              rd_data_ready,
  output logic [NUM_RD-1:0][DATA_W-1:0]  rd_data,
  output logic [NUM_RD-1:0]              rd_data_last,

  // Job control
  input  logic [CONTEXTS-1:0]            job_flush,
  input  logic [CONTEXTS-1:0]            dma_rd_issue_block,
  input  logic [CONTEXTS-1:0]            dma_rd_bus_error,
  output logic [CONTEXTS-1:0]            rd_dma_idle,
  output ctx_t                           rd_bus_ctx,

  // AXI4 read channels
  output logic [AXI_ID_W-1:0]            axi_arid,
  output logic [ADDR_W-1:0]              axi_araddr,
  output logic [7:0]                     axi_arlen,
  output logic                           axi_arvalid,
  input  logic                           axi_arready,
  input  logic [AXI_ID_W-1:0]            axi_rid,
  input  logic [DATA_W-1:0]              axi_rdata,
  input  logic                           axi_rlast,
  input  logic                           axi_rvalid,
  output logic                           axi_rready
);

  localparam int unsigned LEN_W = $clog2(BURST_MAX);
  localparam int unsigned RX_COUNT_W = $clog2(RX_DEPTH + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int unsigned CLIENT_W = $clog2(NUM_RD);

  // The receive data FIFO is split by bit slices, so that each slice stays
  // within the flop limit of dmn_fifo
  localparam int unsigned RX_FLOP_MAX_BITS = 4096;
  localparam int unsigned RX_SLICES = 1 << $clog2(
      (RX_DEPTH * DATA_W + RX_FLOP_MAX_BITS - 1) / RX_FLOP_MAX_BITS
  );
  localparam int unsigned RX_SLICE_W = DATA_W / RX_SLICES;

  if (RX_DEPTH < BURST_MAX) begin : g_bad_rx_depth
    $error(
        "dmn_axi_dma_rd: a receive FIFO of %0d beats cannot take a %0d-beat burst",
        RX_DEPTH,
        BURST_MAX
    );
  end

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    logic              last;
  } burst_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
  } ar_burst_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic                last;
  } beat_tag_t;

  // Per-client state
  logic [NUM_RD-1:0]                   req_active;
  ctx_t [NUM_RD-1:0]                   req_ctx;
  ctx_t [NUM_RD-1:0]                   req_ctx_in;
  burst_t [NUM_RD-1:0]                 burst_head;
  ctx_t [NUM_RD-1:0]                   burst_head_ctx;
  logic [NUM_RD-1:0][CONTEXTS-1:0]     burst_holds_ctx;
  ar_burst_t [NUM_RD-1:0]              ar_request;
  logic [NUM_RD-1:0]                   burst_valid;
  logic [NUM_RD-1:0][RX_COUNT_W-1:0]   room_q;
  logic [NUM_RD-1:0][CONTEXTS-1:0][OUT_COUNT_W-1:0] discard_q;
  logic [NUM_RD-1:0][CONTEXTS-1:0]     drain_q;
  logic [NUM_RD-1:0]                   draining;

  logic [NUM_RD-1:0]                   eligible;
  logic [NUM_RD-1:0]                   grant;

  logic [NUM_RD-1:0]                   rx_push;
  logic [NUM_RD-1:0]                   rx_pop;
  logic [NUM_RD-1:0]                   rx_empty;
  logic [NUM_RD-1:0]                   track_pop;
  logic [NUM_RD-1:0]                   track_last;
  logic [NUM_RD-1:0][OUT_COUNT_W-1:0]  track_count;
  logic [NUM_RD-1:0][CONTEXTS-1:0][OUT_COUNT_W-1:0] track_ctx_count;
  ctx_t [NUM_RD-1:0]                   track_bus_ctx;
  ctx_t [NUM_RD-1:0]                   beat_ctx;
  ctx_t [NUM_RD-1:0]                   rx_head_ctx;
  logic [NUM_RD-1:0][CONTEXTS-1:0]     rx_ctx_empty;
  logic [NUM_RD-1:0]                   rx_head_dead;
  logic [NUM_RD-1:0]                   beat_hit;

  // Arbiter and AR register
  logic [CLIENT_W-1:0]                 grant_index;
  ar_burst_t                           grant_burst;
  logic                                grant_any;
  logic                                grant_enable;
  logic                                ar_free;
  logic [OUT_COUNT_W-1:0]              outstanding_q;
  logic                                ar_valid_q;
  logic [AXI_ID_W-1:0]                 ar_id_q;
  logic [ADDR_W-1:0]                   ar_addr_q;
  logic [LEN_W-1:0]                    ar_len_q;

  // Read data stage
  logic                                rready_q;
  logic                                r_fire;
  logic                                r_valid_s1_q;
  beat_tag_t                           r_tag_s1_q;
  logic [DATA_W-1:0]                   r_data_s1_q;
  logic                                r_done_s1;

  // Burst cutting and client handshakes
  for (genvar client = 0; client < NUM_RD; client++) begin : g_client

    logic   burst_ready;
    logic   burst_push;
    logic   queue_full;
    burst_t burst_new;
    logic [$clog2(BURST_QUEUE_DEPTH + 1)-1:0] queue_count_unused;
    logic   queue_shift_unused;

    assign req_ctx_in[client] = (CONTEXTS > 1) ? rd_req_ctx[client] : '0;

    // New requests of a context wait until its drain has emptied the FIFO,
    // or the drain would take their data unseen
    dmn_dma_request #(
        .CONTEXTS(CONTEXTS)
    ) u_request (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (rd_req_valid[client]),
      .req_ready   (rd_req_ready[client]),
      .req_addr    (rd_req_addr[client]),
      .req_beats   (rd_req_beats[client]),
      .req_ctx     (rd_req_ctx[client]),
      .req_hold    (drain_q[client][req_ctx_in[client]]),
      .burst_valid (req_active[client]),
      .burst_ready (burst_ready),
      .burst_addr  (burst_new.addr),
      .burst_len   (burst_new.len),
      .burst_last  (burst_new.last),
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

    assign ar_request[client].addr = burst_head[client].addr;
    assign ar_request[client].len  = burst_head[client].len;

    // Free FIFO entries not yet promised to a granted burst, and no error or
    // flush in the burst's context
    assign eligible[client] = burst_valid[client]
                              && (room_q[client] > RX_COUNT_W'(burst_head[client].len))
                              && !dma_rd_issue_block[burst_head_ctx[client]];

  end : g_client

  // Round-robin pick, starting after the last client served. A burst is
  // granted only into an empty AR register, so that ARREADY never reaches the
  // arbiter; AR then issues at most every other cycle.
  assign ar_free = !ar_valid_q;
  assign grant_enable = ar_free && (outstanding_q < OUT_COUNT_W'(OUTSTANDING_MAX));

  dmn_rr_arbiter #(
      .CLIENTS (NUM_RD),
      .WIDTH   ($bits(ar_burst_t))
  ) u_arbiter (
    .clk          (clk),
    .rst_n        (rst_n),
    .request      (eligible),
    .request_data (ar_request),
    .grant_enable (grant_enable),
    .grant        (grant),
    .grant_valid  (grant_any),
    .grant_index  (grant_index),
    .grant_data   (grant_burst)
  );

  // AR register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= '0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
    end else begin
      if (grant_any) begin
        ar_valid_q <= 1'b1;
        ar_id_q    <= AXI_ID_W'(grant_index);
        ar_addr_q  <= grant_burst.addr;
        ar_len_q   <= grant_burst.len;
      end else if (axi_arready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign axi_arvalid = ar_valid_q;
  assign axi_arid    = ar_id_q;
  assign axi_araddr  = ar_addr_q;
  assign axi_arlen   = 8'(ar_len_q);

  // Read data, registered before it is steered
  assign axi_rready = rready_q;
  assign r_fire = axi_rvalid && rready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q     <= 1'b0;
      r_valid_s1_q <= 1'b0;
      r_tag_s1_q   <= '0;
    end else begin
      rready_q     <= 1'b1;
      r_valid_s1_q <= r_fire;
      if (r_fire) begin
        r_tag_s1_q.id   <= axi_rid;
        r_tag_s1_q.last <= axi_rlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      r_data_s1_q <= axi_rdata;
    end
  end

  if (NUM_RD >= (1 << AXI_ID_W)) begin : g_ids_full
    assign r_done_s1 = r_valid_s1_q && r_tag_s1_q.last;
  end else begin : g_ids_spare
    assign r_done_s1 = r_valid_s1_q && r_tag_s1_q.last && (r_tag_s1_q.id < AXI_ID_W'(NUM_RD));
  end

  // Outstanding bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (grant_any != r_done_s1) begin
      outstanding_q <= grant_any ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // Receive side of each client
  for (genvar client = 0; client < NUM_RD; client++) begin : g_receive

    logic                   rx_last_push;
    logic                   track_full_unused;
    logic                   track_empty_unused;
    logic                   last_full_unused;
    logic                   last_empty_unused;
    logic [RX_COUNT_W-1:0]  last_count_unused;

    assign beat_hit[client] = r_valid_s1_q && (r_tag_s1_q.id == AXI_ID_W'(client));
    assign track_pop[client] = beat_hit[client] && r_tag_s1_q.last;

    // Beats of a context are kept only until its first error or flush. An
    // error beat needs no test of its own, because the error flag is set
    // from the bus in the cycle the beat arrives, one cycle before it
    // reaches this stage.
    assign rx_push[client] = beat_hit[client] && !dma_rd_bus_error[beat_ctx[client]]
                             && !job_flush[beat_ctx[client]]
                             && (discard_q[client][beat_ctx[client]] == '0);
    assign rx_last_push = r_tag_s1_q.last && track_last[client];

    // Buffered beats of a draining context are popped unseen at the head
    assign rx_head_dead[client] = drain_q[client][rx_head_ctx[client]] && !rx_empty[client];
    assign rx_pop[client] = rx_head_dead[client]
                            || (rd_data_valid[client] && rd_data_ready[client]);
    assign rd_data_valid[client] = !rx_empty[client] && !drain_q[client][rx_head_ctx[client]];

    // One entry per granted burst: set on the last burst of a request
    dmn_fifo #(
        .DEPTH (OUTSTANDING_MAX),
        .WIDTH (1)
    ) u_track_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (grant[client]),
      .push_data (burst_head[client].last),
      .full      (track_full_unused),
      .pop       (track_pop[client]),
      .pop_data  (track_last[client]),
      .empty     (track_empty_unused),
      .count     (track_count[client])
    );

    for (genvar slice = 0; slice < RX_SLICES; slice++) begin : g_rx_slice

      logic                  data_full_unused;
      logic                  data_empty;
      logic [RX_COUNT_W-1:0] data_count_unused;

      dmn_fifo #(
          .DEPTH (RX_DEPTH),
          .WIDTH (RX_SLICE_W)
      ) u_rx_data_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (rx_push[client]),
        .push_data (r_data_s1_q[slice*RX_SLICE_W+:RX_SLICE_W]),
        .full      (data_full_unused),
        .pop       (rx_pop[client]),
        .pop_data  (rd_data[client][slice*RX_SLICE_W+:RX_SLICE_W]),
        .empty     (data_empty),
        .count     (data_count_unused)
      );

      // The slices move together, so the first one speaks for all
      if (slice == 0) begin : g_first
        assign rx_empty[client] = data_empty;
      end else begin : g_other
        logic empty_unused;
        assign empty_unused = data_empty;
      end

    end : g_rx_slice

    // Kept apart from the data so that each FIFO stays within the flop limit
    dmn_fifo #(
        .DEPTH (RX_DEPTH),
        .WIDTH (1)
    ) u_rx_last_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rx_push[client]),
      .push_data (rx_last_push),
      .full      (last_full_unused),
      .pop       (rx_pop[client]),
      .pop_data  (rd_data_last[client]),
      .empty     (last_empty_unused),
      .count     (last_count_unused)
    );

    // Contexts of the outstanding bursts and of the buffered beats
    if (CONTEXTS > 1) begin : g_ctx
      logic                  tag_full_unused;
      logic                  tag_empty_unused;
      logic [RX_COUNT_W-1:0] tag_count_unused;
      logic [CONTEXTS-1:0][RX_COUNT_W-1:0] rx_ctx_count_q;
      ctx_t                  rx_push_ctx;

      dmn_dma_ctx_track #(
          .DEPTH    (OUTSTANDING_MAX),
          .CONTEXTS (CONTEXTS)
      ) u_ctx_track (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (grant[client]),
        .push_ctx  (burst_head_ctx[client]),
        .pop       (track_pop[client]),
        .head_ctx  (beat_ctx[client]),
        .bus_ctx   (track_bus_ctx[client]),
        .ctx_count (track_ctx_count[client])
      );

      assign rx_push_ctx = beat_ctx[client];

      dmn_fifo #(
          .DEPTH (RX_DEPTH),
          .WIDTH (CTX_W)
      ) u_rx_ctx_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (rx_push[client]),
        .push_data (rx_push_ctx),
        .full      (tag_full_unused),
        .pop       (rx_pop[client]),
        .pop_data  (rx_head_ctx[client]),
        .empty     (tag_empty_unused),
        .count     (tag_count_unused)
      );

      for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_count
        logic push_hit;
        logic pop_hit;

        assign push_hit = rx_push[client] && (rx_push_ctx == ctx_t'(ctx));
        assign pop_hit  = rx_pop[client] && (rx_head_ctx[client] == ctx_t'(ctx));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rx_ctx_count_q[ctx] <= '0;
          end else if (push_hit != pop_hit) begin
            rx_ctx_count_q[ctx] <= push_hit ? rx_ctx_count_q[ctx] + 1'b1
                                            : rx_ctx_count_q[ctx] - 1'b1;
          end
        end

        assign rx_ctx_empty[client][ctx] = (rx_ctx_count_q[ctx] == '0);
      end : g_count
    end else begin : g_one_ctx
      logic holds_unused;

      assign holds_unused               = burst_holds_ctx[client][0];
      assign beat_ctx[client]           = '0;
      assign track_bus_ctx[client]      = '0;
      assign rx_head_ctx[client]        = '0;
      assign track_ctx_count[client][0] = track_count[client];
      assign rx_ctx_empty[client][0]    = rx_empty[client];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        room_q[client] <= RX_COUNT_W'(RX_DEPTH);
      end else begin
        // Space is taken at the grant and given back as beats leave the
        // FIFO or are dropped on arrival
        room_q[client] <= room_q[client]
                          - (grant[client] ? RX_COUNT_W'(burst_head[client].len) + 1'b1 : '0)
                          + RX_COUNT_W'(rx_pop[client])
                          + RX_COUNT_W'(beat_hit[client] && !rx_push[client]);
      end
    end

    for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_flush
      logic ctx_pop;

      assign ctx_pop = track_pop[client] && (beat_ctx[client] == ctx_t'(ctx));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          discard_q[client][ctx] <= '0;
          drain_q[client][ctx]   <= 1'b0;
        end else begin
          // Data of every burst of the context still outstanding at its
          // flush is dropped
          if (job_flush[ctx]) begin
            discard_q[client][ctx] <= track_ctx_count[client][ctx] - OUT_COUNT_W'(ctx_pop);
          end else if (ctx_pop && discard_q[client][ctx] != '0) begin
            discard_q[client][ctx] <= discard_q[client][ctx] - 1'b1;
          end

          // Its buffered beats are popped unseen, one a cycle
          if (job_flush[ctx]) begin
            drain_q[client][ctx] <= 1'b1;
          end else if (rx_ctx_empty[client][ctx]) begin
            drain_q[client][ctx] <= 1'b0;
          end
        end
      end
    end : g_flush

    assign draining[client] = |drain_q[client];

  end : g_receive

  // Context of the beat on the bus, for the error flags
  always_comb begin
    rd_bus_ctx = '0;
    for (int client = 0; client < NUM_RD; client++) begin
      if (axi_rid == AXI_ID_W'(client)) begin
        rd_bus_ctx = track_bus_ctx[client];
      end
    end
  end

  // Idle per context
  if (CONTEXTS > 1) begin : g_ctx_idle
    for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_idle
      logic [NUM_RD-1:0] client_busy;

      for (genvar client = 0; client < NUM_RD; client++) begin : g_client_busy
        assign client_busy[client] = (req_active[client] && (req_ctx[client] == ctx_t'(ctx)))
                                     || burst_holds_ctx[client][ctx] || drain_q[client][ctx]
                                     || (track_ctx_count[client][ctx] != '0);
      end

      assign rd_dma_idle[ctx] = !(|client_busy);
    end : g_idle

    logic [NUM_RD-1:0][OUT_COUNT_W-1:0] track_count_unused;
    logic [NUM_RD-1:0]                  draining_unused;

    assign track_count_unused = track_count;
    assign draining_unused    = draining;
  end else begin : g_one_idle
    assign rd_dma_idle[0] = !(|req_active) && !(|burst_valid) && !(|draining)
                            && (outstanding_q == '0);
  end

endmodule
