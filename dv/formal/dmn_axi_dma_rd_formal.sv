// Formal harness of the read engine: bursts inside 4 KB, RREADY held high,
// and every client gets the beats of its own request in order with the
// last one marked. The memory returns each ID's bursts in order, with IDs
// interleaved freely. One beat, chosen by its ID and number, carries a set
// data bit and every other beat a clear one, so that it must reach its own
// client at the same place in the client's count.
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
  localparam int unsigned LEN_W             = $clog2(BURST_MAX),
  localparam int unsigned SEQ_W             = 4,
  localparam int unsigned OUT_COUNT_W       = $clog2(OUTSTANDING_MAX + 1),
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
  input logic [AXI_ID_W-1:0]            track_id,
  input logic [SEQ_W-1:0]               track_seq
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

  dmn_axi_dma_rd #(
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
    .rd_data_valid      (rd_data_valid),
    .rd_data_ready      (rd_data_ready),
    .rd_data            (rd_data),
    .rd_data_last       (rd_data_last),
    .job_flush          (job_flush),
    .dma_rd_issue_block (issue_block),
    .dma_rd_bus_error   (error_q),
    .rd_dma_idle        (rd_dma_idle),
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
  assign issue_block = error_q || error_now || job_flush;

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

  // The tracked beat is chosen once
  logic [AXI_ID_W-1:0] track_id_q;
  logic [SEQ_W-1:0]    track_seq_q;

  always_ff @(posedge clk) begin
    track_id_q  <= track_id;
    track_seq_q <= track_seq;
  end

  always_comb begin
    if (u_start.started_q) begin
      assume ((track_id == track_id_q) && (track_seq == track_seq_q));
    end
  end

  // The memory holds no read data before its address, and answers only the
  // IDs in use
  always_comb begin
    if (!rst_n || !axi_rready) begin
      assume (!axi_rvalid);
    end
    if (axi_rvalid) begin
      assume (axi_rid < AXI_ID_W'(NUM_RD));
    end
  end

  logic [NUM_RD-1:0][OUT_COUNT_W-1:0] open_count;
  logic [OUT_COUNT_W+1:0]             outstanding_total;

  always_comb begin
    outstanding_total = '0;
    for (int id = 0; id < NUM_RD; id++) begin
      outstanding_total = outstanding_total + (OUT_COUNT_W + 2)'(open_count[id]);
    end
  end

  for (genvar id = 0; id < NUM_RD; id++) begin : g_id

    // Memory side: bursts of this ID in address order
    logic [OUTSTANDING_MAX-1:0][LEN_W-1:0] open_len_q;
    logic [OUT_COUNT_W-1:0]                open_count_q;
    logic [LEN_W-1:0]                      open_beat_q;
    logic [SEQ_W-1:0]                      sent_q;
    logic [SEQ_W-1:0]                      issued_q;
    logic                                  id_ar;
    logic                                  id_r;
    logic                                  id_r_done;

    // Only the page offset matters to the cut, so requests start in page 0
    assign rd_req_addr[id] = ADDR_W'(rd_req_page_offset[id]);
    assign open_count[id] = open_count_q;
    assign id_ar     = ar_fire && (axi_arid == AXI_ID_W'(id));
    assign id_r      = r_fire && (axi_rid == AXI_ID_W'(id));
    assign id_r_done = id_r && (open_beat_q == open_len_q[0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_len_q   <= '0;
        open_count_q <= '0;
        open_beat_q  <= '0;
        sent_q       <= '0;
        issued_q     <= '0;
      end else begin
        if (id_ar) begin
          issued_q <= issued_q + SEQ_W'(axi_arlen) + 1'b1;
        end
        if (id_r) begin
          sent_q      <= sent_q + 1'b1;
          open_beat_q <= id_r_done ? '0 : open_beat_q + 1'b1;
        end
        for (int slot = 0; slot < OUTSTANDING_MAX; slot++) begin
          if (id_r_done) begin
            open_len_q[slot] <= (slot + 1 < OUTSTANDING_MAX) ? open_len_q[slot+1] : '0;
          end
          if (id_ar && (OUT_COUNT_W'(slot) == open_count_q - OUT_COUNT_W'(id_r_done))) begin
            open_len_q[slot] <= LEN_W'(axi_arlen);
          end
        end
        open_count_q <= open_count_q + OUT_COUNT_W'(id_ar) - OUT_COUNT_W'(id_r_done);
      end
    end

    always_comb begin
      if (axi_rvalid && (axi_rid == AXI_ID_W'(id))) begin
        assume (open_count_q != '0);
        assume (axi_rlast == (open_beat_q == open_len_q[0]));
        assume (axi_rdata[0] == ((track_id == AXI_ID_W'(id)) && (track_seq == sent_q)));
      end
    end

    // Client side: one request at a time, beats counted down
    logic [BEATS_W-1:0] due_q;
    logic [SEQ_W-1:0]   received_q;
    logic               req_fire;
    logic               data_fire;

    assign req_fire  = rd_req_valid[id] && rd_req_ready[id];
    assign data_fire = rd_data_valid[id] && rd_data_ready[id];

    always_comb begin
      assume (rd_req_addr[id][BEAT_SHIFT-1:0] == '0);
      if (PAGE_END) begin
        assume (rd_req_page_offset[id][11:BEAT_SHIFT+3] == '1);
      end
      assume (rd_req_beats[id] <= BEATS_W'(REQUEST_BEATS_MAX));
      if (rd_req_valid[id]) begin
        assume (due_q == '0);
      end
    end

    // After a flush the next beat is the first of a burst granted later;
    // the one in the AR register was granted before it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        due_q      <= '0;
        received_q <= '0;
      end else if (job_flush) begin
        due_q      <= '0;
        received_q <= issued_q + ((axi_arvalid && (axi_arid == AXI_ID_W'(id)))
                                  ? SEQ_W'(axi_arlen) + 1'b1 : '0);
      end else if (req_fire) begin
        due_q <= rd_req_beats[id];
      end else if (data_fire) begin
        due_q      <= due_q - 1'b1;
        received_q <= received_q + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        open_bounded : assert (open_count_q <= OUT_COUNT_W'(OUTSTANDING_MAX));
        if (!suspend_q && rd_data_valid[id]) begin
          client_beat_owed : assert (due_q != '0);
          client_beat_in_order : assert (rd_data[id][0]
                                         == ((track_id == AXI_ID_W'(id)) && (track_seq == received_q)));
          client_last_on_last : assert (rd_data_last[id] == (due_q == BEATS_W'(1)));
        end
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
      outstanding_matches : assert ((OUT_COUNT_W + 2)'(u_rd.outstanding_q)
                                    == outstanding_total + (OUT_COUNT_W + 2)'(axi_arvalid)
                                       + (OUT_COUNT_W + 2)'(u_rd.r_valid_s1_q
                                                            && u_rd.r_tag_s1_q.last));
      if (ready_due_q) begin
        rready_high : assert (axi_rready);
      end
      if (axi_arvalid) begin
        ar_in_page : assert (in_page(axi_araddr, LEN_W'(axi_arlen)));
        ar_id_known : assert (axi_arid < AXI_ID_W'(NUM_RD));
        ar_length : assert (axi_arlen < 8'(BURST_MAX));
      end
    end
  end

endmodule
