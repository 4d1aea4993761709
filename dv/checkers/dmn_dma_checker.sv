// Checkers of the DMA units: request cut, burst queue, round-robin pick,
// client delivery, write order and the sticky bus error. Each property is
// also proved under dv/formal.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dmn_dma_request_checker
  import dmn_pkg::*;
#(
  localparam int unsigned LEN_W = $clog2(BURST_MAX),
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               req_valid,
  input logic               req_ready,
  input logic [ADDR_W-1:0]  req_addr,
  input logic [BEATS_W-1:0] req_beats,
  input logic               req_hold,
  input logic               burst_valid,
  input logic               burst_ready,
  input logic [ADDR_W-1:0]  burst_addr,
  input logic [LEN_W-1:0]   burst_len,
  input logic               burst_last,
  input logic               job_flush
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // Our account of the request: next address and beats left
  logic              open_q;
  logic [ADDR_W-1:0] next_addr_q;
  int unsigned       left_q;
  int unsigned       burst_beats;

  assign burst_beats = int'(burst_len) + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      next_addr_q <= '0;
      left_q      <= 0;
    end else if (job_flush) begin
      open_q <= 1'b0;
    end else if (burst_valid && burst_ready) begin
      open_q      <= !burst_last;
      next_addr_q <= next_addr_q + ADDR_W'(burst_beats << BEAT_SHIFT);
      left_q      <= left_q - burst_beats;
    end else if (req_valid && req_ready) begin
      open_q      <= (req_beats != '0);
      next_addr_q <= req_addr;
      left_q      <= int'(req_beats);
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

  // Cover points: a burst cut short at a 4 KB boundary, with beats left over
  cover_page_split : cover property (@(posedge clk) disable iff (!rst_n)
    burst_valid && burst_ready && !burst_last && (burst_beats < BURST_MAX)
    && (int'(burst_addr[11:BEAT_SHIFT]) + burst_beats == 4096 / BEAT_BYTES));

endmodule

module dmn_dma_burst_queue_checker #(
  parameter int unsigned DEPTH = 2,
  parameter int unsigned WIDTH = 8
) (
  input logic             clk,
  input logic             rst_n,
  input logic             push,
  input logic [WIDTH-1:0] push_data,
  input logic             full,
  input logic             pop,
  input logic [WIDTH-1:0] head,
  input logic             head_valid,
  input logic             job_flush
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // Entries in order, with the head and level kept for the assertions
  logic [WIDTH-1:0] entries[$];
  logic [WIDTH-1:0] model_head;
  int unsigned      model_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries.delete();
    end else if (job_flush) begin
      entries.delete();
    end else begin
      if (pop && entries.size() != 0) begin
        void'(entries.pop_front());
      end
      if (push) begin
        entries.push_back(push_data);
      end
    end
    model_level = entries.size();
    model_head  = (entries.size() != 0) ? entries[0] : '0;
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
    && (head_valid == (model_level != 0)))
    else begin
      failures++;
      $error("dmn_dma_burst_queue_checker: %0d entries, full %0d, head valid %0d at %m",
             model_level, full, head_valid);
    end

  queue_order: assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> (head == model_head))
    else begin
      failures++;
      $error("dmn_dma_burst_queue_checker: head %h, expected %h at %m", head, model_head);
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
// order with the last one marked, the sticky error follows the responses,
// and nothing is granted in an error or flush cycle
module dmn_axi_dma_checker
  import dmn_pkg::*;
(
  input logic                           clk,
  input logic                           rst_n,
  input logic [NUM_RD-1:0]              rd_req_valid,
  input logic [NUM_RD-1:0]              rd_req_ready,
  input logic [NUM_RD-1:0][BEATS_W-1:0] rd_req_beats,
  input logic [NUM_RD-1:0]              rd_data_valid,
  input logic [NUM_RD-1:0]              rd_data_ready,
  input logic [NUM_RD-1:0][DATA_W-1:0]  rd_data,
  input logic [NUM_RD-1:0]              rd_data_last,
  input logic                           job_flush,
  input logic                           dma_error_clear,
  input logic                           dma_error,
  input logic                           rd_grant,
  input logic                           wr_grant,
  input logic [AXI_ID_W-1:0]            axi_awid,
  input logic                           axi_awvalid,
  input logic [AXI_ID_W-1:0]            axi_arid,
  input logic [7:0]                     axi_arlen,
  input logic                           axi_arvalid,
  input logic                           axi_arready,
  input logic [AXI_ID_W-1:0]            axi_rid,
  input logic [DATA_W-1:0]              axi_rdata,
  input logic [1:0]                     axi_rresp,
  input logic                           axi_rvalid,
  input logic                           axi_rready,
  input logic [1:0]                     axi_bresp,
  input logic                           axi_bvalid,
  input logic                           axi_bready
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  logic error_response;
  logic error_expected_q;

  assign error_response = (axi_rvalid && axi_rready && axi_rresp[1])
                          || (axi_bvalid && axi_bready && axi_bresp[1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_expected_q <= 1'b0;
    end else begin
      error_expected_q <= error_response || (error_expected_q && !dma_error_clear);
    end
  end

  // Per ID: beats still due from bursts issued before the last flush, beats
  // taken from the bus in order, and the requests each client waits for.
  // Beats are not compared from an error until the next flush, because the
  // error drops them.
  logic [DATA_W-1:0] expected[NUM_RD][$];
  int unsigned       requests[NUM_RD][$];
  longint            issued[NUM_RD];
  longint            taken[NUM_RD];
  longint            skip[NUM_RD];
  logic              suspend;
  logic [DATA_W-1:0] expected_data[NUM_RD];
  logic              expected_valid[NUM_RD];
  int unsigned       due[NUM_RD];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_RD; id++) begin
        expected[id].delete();
        requests[id].delete();
        issued[id] = 0;
        taken[id]  = 0;
        skip[id]   = 0;
      end
      suspend = 1'b0;
    end else begin
      if (error_response) begin
        suspend = 1'b1;
      end else if (job_flush) begin
        suspend = 1'b0;
      end
      for (int id = 0; id < NUM_RD; id++) begin
        if (job_flush) begin
          skip[id] = issued[id] - taken[id]
                     + ((axi_arvalid && axi_arid == AXI_ID_W'(id)) ? int'(axi_arlen) + 1 : 0);
          expected[id].delete();
          requests[id].delete();
        end
        if (rd_data_valid[id] && rd_data_ready[id]) begin
          if (expected[id].size() != 0) begin
            void'(expected[id].pop_front());
          end
          if (requests[id].size() != 0) begin
            requests[id][0]--;
            if (requests[id][0] == 0) begin
              void'(requests[id].pop_front());
            end
          end
        end
        if (rd_req_valid[id] && rd_req_ready[id] && rd_req_beats[id] != '0 && !job_flush) begin
          requests[id].push_back(int'(rd_req_beats[id]));
        end
        if (axi_arvalid && axi_arready && axi_arid == AXI_ID_W'(id)) begin
          issued[id] += int'(axi_arlen) + 1;
        end
        if (axi_rvalid && axi_rready && axi_rid == AXI_ID_W'(id)) begin
          taken[id]++;
          if (skip[id] > 0) begin
            skip[id]--;
          end else begin
            expected[id].push_back(axi_rdata);
          end
        end
        expected_valid[id] = (expected[id].size() != 0);
        expected_data[id]  = expected_valid[id] ? expected[id][0] : '0;
        due[id]            = (requests[id].size() != 0) ? requests[id][0] : 0;
      end
    end
  end

  // Proved properties
  error_flag: assert property (@(posedge clk) disable iff (!rst_n)
    dma_error == error_expected_q)
    else begin
      failures++;
      $error("dmn_axi_dma_checker: bus error flag %0d, expected %0d", dma_error,
             error_expected_q);
    end

  no_grant_on_error: assert property (@(posedge clk) disable iff (!rst_n)
    (dma_error || job_flush) |-> !rd_grant && !wr_grant)
    else begin
      failures++;
      $error("dmn_axi_dma_checker: burst granted after an error response or in a flush cycle");
    end

  ids_in_use: assert property (@(posedge clk) disable iff (!rst_n)
    (!axi_arvalid || axi_arid < AXI_ID_W'(NUM_RD)) && (!axi_awvalid || axi_awid < AXI_ID_W'(NUM_WR)))
    else begin
      failures++;
      $error("dmn_axi_dma_checker: AR ID %0d or AW ID %0d names no client", axi_arid, axi_awid);
    end

  for (genvar id = 0; id < NUM_RD; id++) begin : g_client
    client_beat: assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid[id] && !suspend
      |-> (due[id] != 0) && expected_valid[id] && (rd_data[id] == expected_data[id])
          && (rd_data_last[id] == (due[id] == 1)))
      else begin
        failures++;
        $error("dmn_axi_dma_checker: client %0d beat %h last %0d; expected %h (%0d), %0d due",
               id, rd_data[id], rd_data_last[id], expected_data[id], expected_valid[id], due[id]);
      end
  end

endmodule

// Bound to dmn_axi_dma_wr: AW and W bursts in grant order, responses counted
// against their own ID, and each client's beats sent in the order pushed
module dmn_axi_dma_wr_checker
  import dmn_pkg::*;
#(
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
  input logic [NUM_WR-1:0]                  wr_data_valid,
  input logic [NUM_WR-1:0]                  wr_data_ready,
  input logic [NUM_WR-1:0][DATA_W-1:0]      wr_data,
  input logic [NUM_WR-1:0][STRB_W-1:0]      wr_strb,
  input logic [NUM_WR-1:0]                  wr_idle,
  input logic                               job_flush,
  input logic [NUM_WR-1:0]                  drain,
  input logic [NUM_WR-1:0]                  tx_empty,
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

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [LEN_W-1:0]    len;
  } burst_t;

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  burst_t      aw_order[$];
  burst_t      w_order[$];
  beat_t       pushed[NUM_WR][$];
  int unsigned granted[NUM_WR];
  logic        b_stage[NUM_WR];
  int unsigned w_beat;
  beat_t       w_loaded;
  burst_t      aw_head;
  burst_t      w_head;
  logic        aw_known;
  logic        w_known;
  beat_t       take_expected[NUM_WR];
  logic        take_known[NUM_WR];
  int unsigned granted_total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_order.delete();
      w_order.delete();
      w_beat = 0;
      for (int client = 0; client < NUM_WR; client++) begin
        pushed[client].delete();
        granted[client] = 0;
        b_stage[client] = 1'b0;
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
        aw_order.push_back('{client: grant_client, len: grant_len});
        w_order.push_back('{client: grant_client, len: grant_len});
      end
      for (int client = 0; client < NUM_WR; client++) begin
        // Responses leave the count one cycle after BVALID
        if (b_stage[client]) begin
          granted[client]--;
        end
        b_stage[client] = axi_bvalid && axi_bready && (axi_bid == AXI_ID_W'(client));
        if (grant && grant_client == CLIENT_W'(client)) begin
          granted[client]++;
        end
        // Beats left behind by a flush are dropped unseen
        if (drain[client] && tx_empty[client] && !job_flush) begin
          pushed[client].delete();
        end else if (w_take[client] && pushed[client].size() != 0) begin
          void'(pushed[client].pop_front());
        end
        if (wr_data_valid[client] && wr_data_ready[client]) begin
          pushed[client].push_back('{data: wr_data[client], strb: wr_strb[client]});
        end
      end
    end
    aw_known = (aw_order.size() != 0);
    aw_head  = aw_known ? aw_order[0] : '0;
    w_known  = (w_order.size() != 0);
    w_head   = w_known ? w_order[0] : '0;
    granted_total = 0;
    for (int client = 0; client < NUM_WR; client++) begin
      take_known[client]    = (pushed[client].size() != 0);
      take_expected[client] = take_known[client] ? pushed[client][0] : '0;
      granted_total += granted[client];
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

  outstanding_counted: assert property (@(posedge clk) disable iff (!rst_n)
    (int'(outstanding) == granted_total) && (outstanding <= OUT_COUNT_W'(OUTSTANDING_MAX)))
    else begin
      failures++;
      $error("dmn_axi_dma_wr_checker: %0d bursts outstanding, %0d granted and unanswered",
             outstanding, granted_total);
    end

  for (genvar client = 0; client < NUM_WR; client++) begin : g_client
    response_counted: assert property (@(posedge clk) disable iff (!rst_n)
      (int'(resp_pending[client]) == granted[client]) && (!wr_idle[client] || granted[client] == 0))
      else begin
        failures++;
        $error("dmn_axi_dma_wr_checker: client %0d has %0d responses pending, %0d granted", client,
               resp_pending[client], granted[client]);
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
