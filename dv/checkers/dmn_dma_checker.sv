// Checkers of the DMA units: request cut, burst queue, round-robin pick,
// client delivery, write order and the sticky bus error. Each property is
// also proved under dv/formal.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dmn_dma_request_checker
  import dmn_pkg::*;
#(
  parameter  int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  localparam int unsigned LEN_W = $clog2(BURST_MAX),
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES)
) (
  input logic                clk,
  input logic                rst_n,
  input logic                req_valid,
  input logic                req_ready,
  input logic [ADDR_W-1:0]   req_addr,
  input logic [BEATS_W-1:0]  req_beats,
  input ctx_t                req_ctx,
  input logic                req_hold,
  input logic                burst_valid,
  input logic                burst_ready,
  input logic [ADDR_W-1:0]   burst_addr,
  input logic [LEN_W-1:0]    burst_len,
  input logic                burst_last,
  input ctx_t                burst_ctx,
  input logic [CONTEXTS-1:0] job_flush
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // Our account of the request: next address, beats left and context
  logic              open_q;
  logic [ADDR_W-1:0] next_addr_q;
  int unsigned       left_q;
  int unsigned       burst_beats;
  ctx_t              ctx_q;
  ctx_t              req_ctx_in;

  assign burst_beats = int'(burst_len) + 1;
  assign req_ctx_in  = (CONTEXTS > 1) ? req_ctx : '0;

  // A flush of the open request's context drops it, and so does a flush of
  // the context of a request taken in the flush cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      next_addr_q <= '0;
      left_q      <= 0;
      ctx_q       <= '0;
    end else if (open_q && job_flush[ctx_q]) begin
      open_q <= 1'b0;
    end else if (burst_valid && burst_ready) begin
      open_q      <= !burst_last;
      next_addr_q <= next_addr_q + ADDR_W'(burst_beats << BEAT_SHIFT);
      left_q      <= left_q - burst_beats;
    end else if (req_valid && req_ready) begin
      open_q      <= (req_beats != '0) && !job_flush[req_ctx_in];
      next_addr_q <= req_addr;
      left_q      <= int'(req_beats);
      ctx_q       <= req_ctx_in;
    end
  end

  // Proved properties
  request_aligned: assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (req_addr[BEAT_SHIFT-1:0] == '0))
    else begin
      failures++;
      $error("dmn_dma_request_checker: request address %h not beat-aligned at %m", req_addr);
    end

  cut_state: assert property (@(posedge clk) disable iff (!rst_n)
    (burst_valid == open_q) && (req_ready == (!open_q && !req_hold)))
    else begin
      failures++;
      $error("dmn_dma_request_checker: burst valid %0d, ready %0d with the request open %0d at %m",
             burst_valid, req_ready, open_q);
    end

  burst_shape: assert property (@(posedge clk) disable iff (!rst_n)
    burst_valid |-> (int'(burst_addr[11:BEAT_SHIFT]) + burst_beats <= 4096 / BEAT_BYTES)
                    && (burst_addr == next_addr_q) && (burst_beats <= left_q)
                    && (burst_last == (burst_beats == left_q)))
    else begin
      failures++;
      $error("dmn_dma_request_checker: burst %h + %0d beats, last %0d; expected %h with %0d left at %m",
             burst_addr, burst_beats, burst_last, next_addr_q, left_q);
    end

  burst_context: assert property (@(posedge clk) disable iff (!rst_n)
    burst_valid |-> (burst_ctx == ctx_q))
    else begin
      failures++;
      $error("dmn_dma_request_checker: burst of context %0d from a request of context %0d at %m",
             burst_ctx, ctx_q);
    end

  // Cover points: a burst cut short at a 4 KB boundary, with beats left over
  cover_page_split : cover property (@(posedge clk) disable iff (!rst_n)
    burst_valid && burst_ready && !burst_last && (burst_beats < BURST_MAX)
    && (int'(burst_addr[11:BEAT_SHIFT]) + burst_beats == 4096 / BEAT_BYTES));

endmodule

module dmn_dma_burst_queue_checker
  import dmn_pkg::*;
#(
  parameter int unsigned DEPTH    = 2,
  parameter int unsigned WIDTH    = 8,
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input logic                clk,
  input logic                rst_n,
  input logic                push,
  input logic [WIDTH-1:0]    push_data,
  input ctx_t                push_ctx,
  input logic                full,
  input logic                pop,
  input logic [WIDTH-1:0]    head,
  input ctx_t                head_ctx,
  input logic                head_valid,
  input logic [CONTEXTS-1:0] holds_ctx,
  input logic                shift,
  input logic [CONTEXTS-1:0] job_flush
);

  typedef struct {
    logic [WIDTH-1:0] data;
    ctx_t             ctx;
    logic             live;
  } entry_t;

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // Entries in order. With one context a flush empties the queue. With two,
  // a flush kills the entries of its context, which stay in place until
  // they reach the head and leave there, one a cycle.
  entry_t              entries[$];
  entry_t              model_head;
  int unsigned         model_level;
  logic [CONTEXTS-1:0] model_holds;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries.delete();
    end else if ((CONTEXTS == 1) && job_flush[0]) begin
      entries.delete();
    end else begin
      if ((pop || (entries.size() != 0 && !entries[0].live)) && entries.size() != 0) begin
        void'(entries.pop_front());
      end
      if (push) begin
        entries.push_back('{data: push_data, ctx: (CONTEXTS > 1) ? push_ctx : '0, live: 1'b1});
      end
      foreach (entries[index]) begin
        if (job_flush[entries[index].ctx]) begin
          entries[index].live = 1'b0;
        end
      end
    end
    model_level = entries.size();
    model_head  = (entries.size() != 0) ? entries[0] : '{data: '0, ctx: '0, live: 1'b0};
    model_holds = '0;
    foreach (entries[index]) begin
      if (entries[index].live) begin
        model_holds[entries[index].ctx] = 1'b1;
      end
    end
  end

  // Proved properties
  queue_usage: assert property (@(posedge clk) disable iff (!rst_n)
    (!push || !full) && (!pop || head_valid))
    else begin
      failures++;
      $error("dmn_dma_burst_queue_checker: push %0d when full or pop %0d when empty at %m", push,
             pop);
    end

  queue_level: assert property (@(posedge clk) disable iff (!rst_n)
    (model_level <= DEPTH) && (full == (model_level == DEPTH))
    && (head_valid == model_head.live) && (holds_ctx == model_holds)
    && (shift == (pop || (model_level != 0 && !model_head.live))))
    else begin
      failures++;
      $error("dmn_dma_burst_queue_checker: %0d entries, full %0d, head valid %0d, holds %b at %m",
             model_level, full, head_valid, holds_ctx);
    end

  queue_order: assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> (head == model_head.data) && (head_ctx == model_head.ctx))
    else begin
      failures++;
      $error("dmn_dma_burst_queue_checker: head %h of context %0d, expected %h of %0d at %m",
             head, head_ctx, model_head.data, model_head.ctx);
    end

endmodule

module dmn_rr_arbiter_checker #(
  parameter  int unsigned CLIENTS = 2,
  parameter  int unsigned WIDTH   = 8,
  localparam int unsigned INDEX_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic [CLIENTS-1:0]            request,
  input logic [CLIENTS-1:0][WIDTH-1:0] request_data,
  input logic                          grant_enable,
  input logic [CLIENTS-1:0]            grant,
  input logic                          grant_valid,
  input logic [INDEX_W-1:0]            grant_index,
  input logic [WIDTH-1:0]              grant_data
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // Proved properties
  grant_rules: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(grant) && ((grant & ~request) == '0)
    && (grant_valid == (grant_enable && (request != '0)))
    && (grant == (grant_valid ? CLIENTS'(1) << grant_index : '0)))
    else begin
      failures++;
      $error("dmn_rr_arbiter_checker: grant %b for requests %b, enable %0d at %m", grant, request,
             grant_enable);
    end

  grant_data_of_winner: assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |-> (grant_data == request_data[grant_index]))
    else begin
      failures++;
      $error("dmn_rr_arbiter_checker: data of client %0d not passed on at %m", grant_index);
    end

  // Grants to other clients while a client asks
  for (genvar client = 0; client < CLIENTS; client++) begin : g_wait
    int unsigned waited_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited_q <= 0;
      end else if (!request[client] || grant[client]) begin
        waited_q <= 0;
      end else if (grant_valid) begin
        waited_q <= waited_q + 1;
      end
    end

    wait_bounded: assert property (@(posedge clk) disable iff (!rst_n) waited_q < CLIENTS)
      else begin
        failures++;
        $error("dmn_rr_arbiter_checker: client %0d passed over %0d times at %m", client,
               waited_q);
      end
  end

endmodule

// Bound to dmn_axi_dma: every client gets the beats of its own requests in
// order with the last one marked, each response counts against the context
// of its burst, the sticky errors follow the responses, and no burst of a
// context is granted in its error or flush cycles
module dmn_axi_dma_checker
  import dmn_pkg::*;
#(
  parameter  int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  parameter  int unsigned RD_OUTSTANDING_MAX = 8,
  parameter  int unsigned WR_OUTSTANDING_MAX = 8,
  localparam int unsigned RD_COUNT_W = $clog2(RD_OUTSTANDING_MAX + 1),
  localparam int unsigned WR_COUNT_W = $clog2(WR_OUTSTANDING_MAX + 1),
  localparam int unsigned RD_CLIENT_W = $clog2(NUM_RD),
  localparam int unsigned WR_CLIENT_W = (NUM_WR > 1) ? $clog2(NUM_WR) : 1,
  localparam int unsigned LEN_W = $clog2(BURST_MAX)
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic [NUM_RD-1:0]              rd_req_valid,
  input logic [NUM_RD-1:0]              rd_req_ready,
  input logic [NUM_RD-1:0][BEATS_W-1:0] rd_req_beats,
  input ctx_t [NUM_RD-1:0]              rd_req_ctx,
  input logic [NUM_RD-1:0]              rd_data_valid,
  input logic [NUM_RD-1:0]              rd_data_ready,
  input logic [NUM_RD-1:0][DATA_W-1:0]  rd_data,
  input logic [NUM_RD-1:0]              rd_data_last,
  input logic [CONTEXTS-1:0]            job_flush,
  input logic [CONTEXTS-1:0]            dma_error_clear,
  input logic [CONTEXTS-1:0]            dma_error,
  input logic                           cpl_error,
  input logic [CONTEXTS-1:0]            dma_idle,
  input logic                           rd_grant,
  input logic [RD_CLIENT_W-1:0]         rd_grant_client,
  input logic [LEN_W-1:0]               rd_grant_len,
  input ctx_t                           rd_grant_ctx,
  input logic                           wr_grant,
  input logic [WR_CLIENT_W-1:0]         wr_grant_client,
  input ctx_t                           wr_grant_ctx,
  input logic [AXI_ID_W-1:0]            axi_awid,
  input logic                           axi_awvalid,
  input logic [AXI_ID_W-1:0]            axi_arid,
  input logic                           axi_arvalid,
  input logic [AXI_ID_W-1:0]            axi_rid,
  input logic [DATA_W-1:0]              axi_rdata,
  input logic [1:0]                     axi_rresp,
  input logic                           axi_rvalid,
  input logic                           axi_rready,
  input logic [AXI_ID_W-1:0]            axi_bid,
  input logic [1:0]                     axi_bresp,
  input logic                           axi_bvalid,
  input logic                           axi_bready,
  input ctx_t                           rd_bus_ctx,
  input ctx_t                           wr_bus_ctx,
  input logic [NUM_RD-1:0][CONTEXTS-1:0][RD_COUNT_W-1:0] rd_track_ctx_count,
  input logic [NUM_WR-1:0][CONTEXTS-1:0][WR_COUNT_W-1:0] wr_resp_ctx_count
);

  typedef struct {
    ctx_t        ctx;
    int unsigned left;
    bit          discard;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    ctx_t              ctx;
  } beat_t;

  typedef struct {
    ctx_t        ctx;
    int unsigned left;
  } request_t;

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  function automatic ctx_t known_ctx(ctx_t ctx);
    return (CONTEXTS > 1) ? ctx : '0;
  endfunction

  // Bursts granted and not yet answered, per ID and in grant order. The
  // response on the bus belongs to the oldest one of its ID; a response
  // with no burst to answer fails every context.
  burst_t              rd_bursts[NUM_RD][$];
  ctx_t                wr_bursts[NUM_WR][$];
  logic [CONTEXTS-1:0] error_now;
  logic [CONTEXTS-1:0] error_expected_q;
  logic                cpl_expected_q;
  logic [CONTEXTS-1:0] ctx_outstanding;

  // Per client: beats taken from the bus and due to it, with their context,
  // and the requests it waits for
  beat_t               expected[NUM_RD][$];
  request_t            requests[NUM_RD][$];
  beat_t               expected_head[NUM_RD];

  // Oldest burst of each ID, bursts of each ID and context still counted by
  // the engine, and those answered in the last cycle, which the engine
  // counts until its response stage lets them go
  ctx_t                rd_head_ctx[NUM_RD];
  logic                rd_head_valid[NUM_RD];
  ctx_t                wr_head_ctx[NUM_WR];
  logic                wr_head_valid[NUM_WR];
  int unsigned         rd_counted[NUM_RD][CONTEXTS];
  int unsigned         wr_counted[NUM_WR][CONTEXTS];
  logic [CONTEXTS-1:0] rd_answered[NUM_RD];
  logic [CONTEXTS-1:0] wr_answered[NUM_WR];
  logic                expected_valid[NUM_RD];
  int unsigned         due[NUM_RD];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_expected_q <= '0;
      cpl_expected_q   <= 1'b0;
      for (int id = 0; id < NUM_RD; id++) begin
        rd_bursts[id].delete();
        expected[id].delete();
        requests[id].delete();
      end
      for (int id = 0; id < NUM_WR; id++) begin
        wr_bursts[id].delete();
        wr_answered[id] = '0;
      end
      for (int id = 0; id < NUM_RD; id++) begin
        rd_answered[id] = '0;
      end
    end else begin
      for (int id = 0; id < NUM_RD; id++) begin
        rd_answered[id] = '0;
      end
      for (int id = 0; id < NUM_WR; id++) begin
        wr_answered[id] = '0;
      end
      error_now = '0;
      for (int id = 0; id < NUM_RD; id++) begin
        if (axi_rvalid && axi_rready && axi_rresp[1] && axi_rid == AXI_ID_W'(id)) begin
          if (rd_bursts[id].size() != 0) begin
            error_now[rd_bursts[id][0].ctx] = 1'b1;
          end else begin
            error_now = '1;
          end
        end
      end
      if (axi_rvalid && axi_rready && axi_rresp[1] && int'(axi_rid) >= NUM_RD) begin
        error_now = '1;
      end
      for (int id = 0; id < NUM_WR; id++) begin
        if (axi_bvalid && axi_bready && axi_bresp[1] && axi_bid == AXI_ID_W'(id)) begin
          if (wr_bursts[id].size() != 0) begin
            error_now[wr_bursts[id][0]] = 1'b1;
          end else begin
            error_now = '1;
          end
        end
      end
      if (axi_bvalid && axi_bready && axi_bresp[1] && axi_bid >= AXI_ID_W'(NUM_WR)) begin
        error_now = '1;
      end
      error_expected_q <= error_now | (error_expected_q & ~dma_error_clear);
      cpl_expected_q   <= (axi_bvalid && axi_bready && axi_bresp[1]
                           && axi_bid == AXI_ID_W'(WR_COMPLETION))
                          || (cpl_expected_q && !(|dma_error_clear));

      // A flush drops the context's buffered beats, the rest of its bursts
      // and the requests it still waits for
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (job_flush[ctx]) begin
          for (int id = 0; id < NUM_RD; id++) begin
            for (int index = 0; index < rd_bursts[id].size(); index++) begin
              if (rd_bursts[id][index].ctx == ctx_t'(ctx)) begin
                rd_bursts[id][index].discard = 1'b1;
              end
            end
            for (int index = expected[id].size() - 1; index >= 0; index--) begin
              if (expected[id][index].ctx == ctx_t'(ctx)) begin
                expected[id].delete(index);
              end
            end
            for (int index = requests[id].size() - 1; index >= 0; index--) begin
              if (requests[id][index].ctx == ctx_t'(ctx)) begin
                requests[id].delete(index);
              end
            end
          end
        end
      end

      for (int id = 0; id < NUM_RD; id++) begin
        // Delivery to the client, against the oldest request of its context
        if (rd_data_valid[id] && rd_data_ready[id] && expected[id].size() != 0) begin
          ctx_t ctx;
          ctx = expected[id][0].ctx;
          void'(expected[id].pop_front());
          for (int index = 0; index < requests[id].size(); index++) begin
            if (requests[id][index].ctx == ctx) begin
              requests[id][index].left--;
              if (requests[id][index].left == 0) begin
                requests[id].delete(index);
              end
              break;
            end
          end
        end
        if (rd_req_valid[id] && rd_req_ready[id] && rd_req_beats[id] != '0
            && !job_flush[known_ctx(rd_req_ctx[id])]) begin
          requests[id].push_back('{ctx: known_ctx(rd_req_ctx[id]), left: int'(rd_req_beats[id])});
        end

        // Beats from the bus. A beat is dropped from the cycle its context
        // sees an error response until the error is cleared.
        if (axi_rvalid && axi_rready && axi_rid == AXI_ID_W'(id) && rd_bursts[id].size() != 0) begin
          burst_t burst;
          burst = rd_bursts[id][0];
          if (!burst.discard && !error_now[burst.ctx]
              && !(error_expected_q[burst.ctx] && !dma_error_clear[burst.ctx])) begin
            expected[id].push_back('{data: axi_rdata, ctx: burst.ctx});
          end
          rd_bursts[id][0].left--;
          if (rd_bursts[id][0].left == 0) begin
            rd_answered[id][burst.ctx] = 1'b1;
            void'(rd_bursts[id].pop_front());
          end
        end
        if (rd_grant && rd_grant_client == RD_CLIENT_W'(id)) begin
          rd_bursts[id].push_back('{ctx: known_ctx(rd_grant_ctx), left: int'(rd_grant_len) + 1,
                                    discard: 1'b0});
        end
      end

      for (int id = 0; id < NUM_WR; id++) begin
        if (axi_bvalid && axi_bready && axi_bid == AXI_ID_W'(id) && wr_bursts[id].size() != 0) begin
          wr_answered[id][wr_bursts[id][0]] = 1'b1;
          void'(wr_bursts[id].pop_front());
        end
        if (wr_grant && wr_grant_client == WR_CLIENT_W'(id)) begin
          wr_bursts[id].push_back(known_ctx(wr_grant_ctx));
        end
      end
    end

    ctx_outstanding = '0;
    for (int id = 0; id < NUM_RD; id++) begin
      rd_head_valid[id] = (rd_bursts[id].size() != 0);
      rd_head_ctx[id]   = rd_head_valid[id] ? rd_bursts[id][0].ctx : '0;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        rd_counted[id][ctx] = int'(rd_answered[id][ctx]);
      end
      for (int index = 0; index < rd_bursts[id].size(); index++) begin
        rd_counted[id][rd_bursts[id][index].ctx]++;
      end
    end
    for (int id = 0; id < NUM_WR; id++) begin
      wr_head_valid[id] = (wr_bursts[id].size() != 0);
      wr_head_ctx[id]   = wr_head_valid[id] ? wr_bursts[id][0] : '0;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        wr_counted[id][ctx] = int'(wr_answered[id][ctx]);
      end
      for (int index = 0; index < wr_bursts[id].size(); index++) begin
        wr_counted[id][wr_bursts[id][index]]++;
      end
    end
    for (int id = 0; id < NUM_RD; id++) begin
      for (int index = 0; index < rd_bursts[id].size(); index++) begin
        ctx_outstanding[rd_bursts[id][index].ctx] = 1'b1;
      end
      expected_valid[id] = (expected[id].size() != 0);
      expected_head[id]  = expected_valid[id] ? expected[id][0] : '{data: '0, ctx: '0};
      due[id] = 0;
      for (int index = 0; index < requests[id].size(); index++) begin
        if (expected_valid[id] && requests[id][index].ctx == expected_head[id].ctx) begin
          due[id] = requests[id][index].left;
          break;
        end
      end
    end
    for (int id = 0; id < NUM_WR; id++) begin
      for (int index = 0; index < wr_bursts[id].size(); index++) begin
        ctx_outstanding[wr_bursts[id][index]] = 1'b1;
      end
    end
  end

  // Proved properties
  error_flag: assert property (@(posedge clk) disable iff (!rst_n)
    (dma_error == error_expected_q) && (cpl_error == cpl_expected_q))
    else begin
      failures++;
      $error("dmn_axi_dma_checker: bus error flags %b, completion %0d; expected %b, %0d",
             dma_error, cpl_error, error_expected_q, cpl_expected_q);
    end

  no_grant_on_error: assert property (@(posedge clk) disable iff (!rst_n)
    !(rd_grant && (dma_error[known_ctx(rd_grant_ctx)] || job_flush[known_ctx(rd_grant_ctx)]
                   || cpl_error))
    && !(wr_grant && (dma_error[known_ctx(wr_grant_ctx)] || job_flush[known_ctx(wr_grant_ctx)]
                      || cpl_error)))
    else begin
      failures++;
      $error("dmn_axi_dma_checker: burst granted after an error response or in a flush cycle");
    end

  idle_means_nothing_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
    (dma_idle & ctx_outstanding) == '0)
    else begin
      failures++;
      $error("dmn_axi_dma_checker: contexts %b idle with bursts outstanding %b", dma_idle,
             ctx_outstanding);
    end

  ids_in_use: assert property (@(posedge clk) disable iff (!rst_n)
    (!axi_arvalid || int'(axi_arid) < NUM_RD) && (!axi_awvalid || axi_awid < AXI_ID_W'(NUM_WR)))
    else begin
      failures++;
      $error("dmn_axi_dma_checker: AR ID %0d or AW ID %0d names no client", axi_arid, axi_awid);
    end

  // A response is charged to the context of the oldest burst of its ID, and
  // each context's count of bursts awaiting data or a response holds
  // exactly its own
  rd_error_charged_to_burst: assert property (@(posedge clk) disable iff (!rst_n)
    (axi_rvalid && int'(axi_rid) < NUM_RD && rd_head_valid[axi_rid])
    |-> (rd_bus_ctx == rd_head_ctx[axi_rid]))
    else begin
      failures++;
      $error("dmn_axi_dma_checker: read response of ID %0d charged to context %0d", axi_rid,
             rd_bus_ctx);
    end

  wr_error_charged_to_burst: assert property (@(posedge clk) disable iff (!rst_n)
    (axi_bvalid && axi_bid < AXI_ID_W'(NUM_WR) && wr_head_valid[axi_bid])
    |-> (wr_bus_ctx == wr_head_ctx[axi_bid]))
    else begin
      failures++;
      $error("dmn_axi_dma_checker: write response of ID %0d charged to context %0d", axi_bid,
             wr_bus_ctx);
    end

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_count
    for (genvar id = 0; id < NUM_RD; id++) begin : g_rd
      rd_ctx_count_exact: assert property (@(posedge clk) disable iff (!rst_n)
        int'(rd_track_ctx_count[id][ctx]) == rd_counted[id][ctx])
        else begin
          failures++;
          $error("dmn_axi_dma_checker: read ID %0d counts %0d bursts of context %0d, not %0d",
                 id, rd_track_ctx_count[id][ctx], ctx, rd_counted[id][ctx]);
        end
    end

    for (genvar id = 0; id < NUM_WR; id++) begin : g_wr
      wr_ctx_count_exact: assert property (@(posedge clk) disable iff (!rst_n)
        int'(wr_resp_ctx_count[id][ctx]) == wr_counted[id][ctx])
        else begin
          failures++;
          $error("dmn_axi_dma_checker: write ID %0d counts %0d bursts of context %0d, not %0d",
                 id, wr_resp_ctx_count[id][ctx], ctx, wr_counted[id][ctx]);
        end
    end
  end

  for (genvar id = 0; id < NUM_RD; id++) begin : g_client
    client_beat: assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid[id]
      |-> (due[id] != 0) && expected_valid[id] && (rd_data[id] == expected_head[id].data)
          && (rd_data_last[id] == (due[id] == 1)))
      else begin
        failures++;
        $error("dmn_axi_dma_checker: client %0d beat %h last %0d; expected %h (%0d), %0d due",
               id, rd_data[id], rd_data_last[id], expected_head[id].data, expected_valid[id],
               due[id]);
      end
  end

endmodule

// Bound to dmn_axi_dma_wr: AW and W bursts in grant order, responses counted
// against their own ID, each client's beats sent in the order pushed, and
// the beats of a flushed context that no burst has claimed never sent
module dmn_axi_dma_wr_checker
  import dmn_pkg::*;
#(
  parameter  int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  parameter  int unsigned OUTSTANDING_MAX = 8,
  localparam int unsigned LEN_W = $clog2(BURST_MAX),
  localparam int unsigned CLIENT_W = (NUM_WR > 1) ? $clog2(NUM_WR) : 1,
  localparam int unsigned OUT_COUNT_W = $clog2(OUTSTANDING_MAX + 1)
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic                               grant,
  input logic [CLIENT_W-1:0]                grant_client,
  input logic [LEN_W-1:0]                   grant_len,
  input ctx_t                               grant_ctx,
  input logic [NUM_WR-1:0]                  wr_req_valid,
  input logic [NUM_WR-1:0]                  wr_req_ready,
  input logic [NUM_WR-1:0][BEATS_W-1:0]     wr_req_beats,
  input ctx_t [NUM_WR-1:0]                  wr_req_ctx,
  input logic [NUM_WR-1:0]                  wr_data_valid,
  input logic [NUM_WR-1:0]                  wr_data_ready,
  input logic [NUM_WR-1:0][DATA_W-1:0]      wr_data,
  input logic [NUM_WR-1:0][STRB_W-1:0]      wr_strb,
  input logic [NUM_WR-1:0]                  wr_idle,
  input logic [CONTEXTS-1:0]                wr_ctx_idle,
  input logic [CONTEXTS-1:0]                job_flush,
  input logic [NUM_WR-1:0]                  w_take,
  input logic [NUM_WR-1:0][DATA_W-1:0]      tx_data,
  input logic [NUM_WR-1:0][STRB_W-1:0]      tx_strb,
  input logic [NUM_WR-1:0][OUT_COUNT_W-1:0] resp_pending,
  input logic [OUT_COUNT_W-1:0]             outstanding,
  input logic [AXI_ID_W-1:0]                axi_awid,
  input logic [7:0]                         axi_awlen,
  input logic                               axi_awvalid,
  input logic                               axi_awready,
  input logic [DATA_W-1:0]                  axi_wdata,
  input logic [STRB_W-1:0]                  axi_wstrb,
  input logic                               axi_wlast,
  input logic                               axi_wvalid,
  input logic                               axi_wready,
  input logic [AXI_ID_W-1:0]                axi_bid,
  input logic                               axi_bvalid,
  input logic                               axi_bready
);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
  } beat_t;

  typedef struct {
    beat_t data;
    ctx_t  ctx;
  } tagged_beat_t;

  typedef struct {
    ctx_t        ctx;
    int unsigned left;
  } owed_t;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [LEN_W-1:0]    len;
    ctx_t                ctx;
  } burst_t;

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  function automatic ctx_t known_ctx(ctx_t ctx);
    return (CONTEXTS > 1) ? ctx : '0;
  endfunction

  burst_t              aw_order[$];
  burst_t              w_order[$];
  tagged_beat_t        pushed[NUM_WR][$];
  owed_t               owed[NUM_WR][$];
  int unsigned         claimed[NUM_WR][CONTEXTS];
  ctx_t                answers[NUM_WR][$];
  logic                b_stage[NUM_WR];
  int unsigned         w_beat;
  beat_t               w_loaded;
  ctx_t                w_loaded_ctx;
  burst_t              aw_head;
  burst_t              w_head;
  logic                aw_known;
  logic                w_known;
  beat_t               take_expected[NUM_WR];
  logic                take_known[NUM_WR];
  int unsigned         granted_total;
  logic [CONTEXTS-1:0] ctx_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_order.delete();
      w_order.delete();
      w_beat = 0;
      for (int client = 0; client < NUM_WR; client++) begin
        pushed[client].delete();
        owed[client].delete();
        answers[client].delete();
        b_stage[client] = 1'b0;
        for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
          claimed[client][ctx] = 0;
        end
      end
    end else begin
      if (axi_awvalid && axi_awready && aw_order.size() != 0) begin
        void'(aw_order.pop_front());
      end
      if (axi_wvalid && axi_wready) begin
        w_beat++;
        if (axi_wlast) begin
          w_beat = 0;
          if (w_order.size() != 0) begin
            void'(w_order.pop_front());
          end
        end
      end
      if (grant) begin
        aw_order.push_back('{client: grant_client, len: grant_len, ctx: known_ctx(grant_ctx)});
        w_order.push_back('{client: grant_client, len: grant_len, ctx: known_ctx(grant_ctx)});
      end
      for (int client = 0; client < NUM_WR; client++) begin
        logic req_fire;
        ctx_t req_ctx;
        int   req_left;

        // Responses leave the count one cycle after BVALID
        if (b_stage[client] && answers[client].size() != 0) begin
          void'(answers[client].pop_front());
        end
        b_stage[client] = axi_bvalid && axi_bready && (axi_bid == AXI_ID_W'(client));
        if (grant && grant_client == CLIENT_W'(client)) begin
          answers[client].push_back(known_ctx(grant_ctx));
          claimed[client][known_ctx(grant_ctx)] += int'(grant_len) + 1;
        end

        if (w_take[client] && pushed[client].size() != 0) begin
          w_loaded_ctx = pushed[client][0].ctx;
          claimed[client][pushed[client][0].ctx]--;
          void'(pushed[client].pop_front());
        end

        // A beat belongs to the oldest request with beats owed, or to the
        // request taken in its own cycle
        req_fire = wr_req_valid[client] && wr_req_ready[client];
        req_ctx  = known_ctx(wr_req_ctx[client]);
        req_left = req_fire ? int'(wr_req_beats[client]) : 0;
        if (wr_data_valid[client] && wr_data_ready[client]) begin
          ctx_t ctx;
          if (owed[client].size() != 0) begin
            ctx = owed[client][0].ctx;
            owed[client][0].left--;
            if (owed[client][0].left == 0) begin
              void'(owed[client].pop_front());
            end
          end else begin
            ctx = req_ctx;
            req_left--;
          end
          pushed[client].push_back('{data: '{data: wr_data[client], strb: wr_strb[client]},
                                     ctx: ctx});
        end
        if (req_left > 0) begin
          owed[client].push_back('{ctx: req_ctx, left: req_left});
        end

        // A flush drops the context's beats that no granted burst claims,
        // and the client owes no more beats of it
        for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
          if (job_flush[ctx]) begin
            tagged_beat_t kept[$];
            int unsigned  keep;
            kept.delete();
            keep = claimed[client][ctx];
            for (int index = 0; index < pushed[client].size(); index++) begin
              if (pushed[client][index].ctx != ctx_t'(ctx)) begin
                kept.push_back(pushed[client][index]);
              end else if (keep > 0) begin
                kept.push_back(pushed[client][index]);
                keep--;
              end
            end
            pushed[client] = kept;
            for (int index = owed[client].size() - 1; index >= 0; index--) begin
              if (owed[client][index].ctx == ctx_t'(ctx)) begin
                owed[client].delete(index);
              end
            end
          end
        end
      end
    end
    aw_known = (aw_order.size() != 0);
    aw_head  = aw_known ? aw_order[0] : '0;
    w_known  = (w_order.size() != 0);
    w_head   = w_known ? w_order[0] : '0;
    granted_total = 0;
    ctx_busy = '0;
    for (int client = 0; client < NUM_WR; client++) begin
      take_known[client]    = (pushed[client].size() != 0);
      take_expected[client] = take_known[client] ? pushed[client][0].data : '0;
      granted_total += answers[client].size();
      for (int index = 0; index < pushed[client].size(); index++) begin
        ctx_busy[pushed[client][index].ctx] = 1'b1;
      end
      for (int index = 0; index < answers[client].size(); index++) begin
        ctx_busy[answers[client][index]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (int client = 0; client < NUM_WR; client++) begin
      if (w_take[client]) begin
        w_loaded <= '{data: tx_data[client], strb: tx_strb[client]};
      end
    end
  end

  // Proved properties
  aw_granted: assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> aw_known && (axi_awid == AXI_ID_W'(aw_head.client))
                    && (axi_awlen == 8'(aw_head.len)))
    else begin
      failures++;
      $error("dmn_axi_dma_wr_checker: AW ID %0d len %0d, granted %0d len %0d (%0d)", axi_awid,
             axi_awlen, aw_head.client, aw_head.len, aw_known);
    end

  w_granted: assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid |-> w_known && (axi_wlast == (w_beat == int'(w_head.len)))
                   && (axi_wdata == w_loaded.data) && (axi_wstrb == w_loaded.strb))
    else begin
      failures++;
      $error("dmn_axi_dma_wr_checker: W beat %0d last %0d of a burst of %0d (%0d), or data changed",
             w_beat, axi_wlast, int'(w_head.len) + 1, w_known);
    end

  // Every beat on W belongs to the context of its burst
  w_context: assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid |-> w_known && (w_loaded_ctx == w_head.ctx))
    else begin
      failures++;
      $error("dmn_axi_dma_wr_checker: W beat of context %0d in a burst of context %0d",
             w_loaded_ctx, w_head.ctx);
    end

  outstanding_counted: assert property (@(posedge clk) disable iff (!rst_n)
    (int'(outstanding) == granted_total) && (outstanding <= OUT_COUNT_W'(OUTSTANDING_MAX)))
    else begin
      failures++;
      $error("dmn_axi_dma_wr_checker: %0d bursts outstanding, %0d granted and unanswered",
             outstanding, granted_total);
    end

  ctx_idle_means_done: assert property (@(posedge clk) disable iff (!rst_n)
    (wr_ctx_idle & ctx_busy) == '0)
    else begin
      failures++;
      $error("dmn_axi_dma_wr_checker: contexts %b idle with beats or responses due %b",
             wr_ctx_idle, ctx_busy);
    end

  for (genvar client = 0; client < NUM_WR; client++) begin : g_client
    response_counted: assert property (@(posedge clk) disable iff (!rst_n)
      (int'(resp_pending[client]) == answers[client].size())
      && (!wr_idle[client] || answers[client].size() == 0))
      else begin
        failures++;
        $error("dmn_axi_dma_wr_checker: client %0d has %0d responses pending, %0d granted", client,
               resp_pending[client], answers[client].size());
      end

    client_beat_in_order: assert property (@(posedge clk) disable iff (!rst_n)
      w_take[client] |-> take_known[client] && (tx_data[client] == take_expected[client].data)
                         && (tx_strb[client] == take_expected[client].strb))
      else begin
        failures++;
        $error("dmn_axi_dma_wr_checker: client %0d beat %h taken out of order", client,
               tx_data[client]);
      end
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
