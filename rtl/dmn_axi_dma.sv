// AXI4 master shared by the read and write clients. The read and write
// engines work independently. This level holds the sticky bus error of each
// context, which stops new bursts of that context on both engines from the
// cycle an error response to one of its bursts is seen, and drives the fixed
// burst attributes. An error on a completion write also stops every context.
module dmn_axi_dma
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  // Cut bursts each client queues for the arbiter. Cutting makes one burst a
  // cycle, so two of them keep up with a grant every cycle.
  parameter int unsigned BURST_QUEUE_DEPTH = 2,
  // Receive FIFO of each read client, in 16-beat bursts. It bounds the reads
  // one client keeps in flight, so raise it where memory latency is long.
  parameter int unsigned RX_BURSTS = 2
) (
  input  logic                           clk,
  input  logic                           rst_n,

  // Read clients
  input  logic [NUM_RD-1:0]              rd_req_valid,
  output logic [NUM_RD-1:0]              rd_req_ready,
  input  logic [NUM_RD-1:0][ADDR_W-1:0]  rd_req_addr,
  input  logic [NUM_RD-1:0][BEATS_W-1:0] rd_req_beats,
  input  ctx_t [NUM_RD-1:0]              rd_req_ctx,
  output logic [NUM_RD-1:0]              rd_data_valid,
  input  logic [NUM_RD-1:0]              rd_data_ready,
  output logic [NUM_RD-1:0][DATA_W-1:0]  rd_data,
  output logic [NUM_RD-1:0]              rd_data_last,

  // Write clients
  input  logic [NUM_WR-1:0]              wr_req_valid,
  output logic [NUM_WR-1:0]              wr_req_ready,
  input  logic [NUM_WR-1:0][ADDR_W-1:0]  wr_req_addr,
  input  logic [NUM_WR-1:0][BEATS_W-1:0] wr_req_beats,
  input  ctx_t [NUM_WR-1:0]              wr_req_ctx,
  input  logic [NUM_WR-1:0]              wr_data_valid,
  output logic [NUM_WR-1:0]              wr_data_ready,
  input  logic [NUM_WR-1:0][DATA_W-1:0]  wr_data,
  input  logic [NUM_WR-1:0][STRB_W-1:0]  wr_strb,
  output logic [NUM_WR-1:0]              wr_idle,

  // Job control
  input  logic [CONTEXTS-1:0]            job_flush,
  input  logic [CONTEXTS-1:0]            dma_error_clear,
  output logic [CONTEXTS-1:0]            dma_error,
  output logic                           cpl_error,
  output logic [CONTEXTS-1:0]            dma_idle,
  output logic [CONTEXTS-1:0]            ctx_wr_idle,

  // AXI4 master
  output logic [AXI_ID_W-1:0]            axi_awid,
  output logic [ADDR_W-1:0]              axi_awaddr,
  output logic [7:0]                     axi_awlen,
  output logic [2:0]                     axi_awsize,
  output logic [1:0]                     axi_awburst,
  output logic [3:0]                     axi_awcache,
  output logic [2:0]                     axi_awprot,
  output logic                           axi_awvalid,
  input  logic                           axi_awready,
  output logic [DATA_W-1:0]              axi_wdata,
  output logic [STRB_W-1:0]              axi_wstrb,
  output logic                           axi_wlast,
  output logic                           axi_wvalid,
  input  logic                           axi_wready,
  input  logic [AXI_ID_W-1:0]            axi_bid,
  input  logic [1:0]                     axi_bresp,
  input  logic                           axi_bvalid,
  output logic                           axi_bready,
  output logic [AXI_ID_W-1:0]            axi_arid,
  output logic [ADDR_W-1:0]              axi_araddr,
  output logic [7:0]                     axi_arlen,
  output logic [2:0]                     axi_arsize,
  output logic [1:0]                     axi_arburst,
  output logic [3:0]                     axi_arcache,
  output logic [2:0]                     axi_arprot,
  output logic                           axi_arvalid,
  input  logic                           axi_arready,
  input  logic [AXI_ID_W-1:0]            axi_rid,
  input  logic [DATA_W-1:0]              axi_rdata,
  input  logic [1:0]                     axi_rresp,
  input  logic                           axi_rlast,
  input  logic                           axi_rvalid,
  output logic                           axi_rready
);

  localparam int unsigned RD_OUTSTANDING_MAX = 8;
  localparam int unsigned WR_OUTSTANDING_MAX = 8;
  localparam int unsigned RX_DEPTH = RX_BURSTS * BURST_MAX;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  logic                rd_error_now;
  logic                wr_error_now;
  logic                rd_id_known;
  logic                wr_id_known;
  ctx_t                rd_bus_ctx;
  ctx_t                wr_bus_ctx;
  logic [CONTEXTS-1:0] bus_error_now;
  logic [CONTEXTS-1:0] dma_error_q;
  logic                cpl_error_q;
  logic [CONTEXTS-1:0] dma_issue_block;
  logic [CONTEXTS-1:0] rd_dma_idle;
  logic [CONTEXTS-1:0] wr_dma_idle;

  // Sticky bus error of each context; EXOKAY counts as good. A response
  // with an ID that no client uses cannot be placed, so it fails every
  // context.
  assign rd_error_now = axi_rvalid && axi_rready
                        && (axi_rresp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR});
  assign wr_error_now = axi_bvalid && axi_bready
                        && (axi_bresp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR});
  // With a client on every ID each response has its owner
  if (NUM_RD >= (1 << AXI_ID_W)) begin : g_rd_ids_full
    assign rd_id_known = 1'b1;
  end else begin : g_rd_ids_spare
    assign rd_id_known = (axi_rid < AXI_ID_W'(NUM_RD));
  end
  assign wr_id_known = (axi_bid < AXI_ID_W'(NUM_WR));

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_error
    assign bus_error_now[ctx] = (rd_error_now && (!rd_id_known || (rd_bus_ctx == ctx_t'(ctx))))
                                || (wr_error_now && (!wr_id_known || (wr_bus_ctx == ctx_t'(ctx))));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dma_error_q[ctx] <= 1'b0;
      end else begin
        dma_error_q[ctx] <= bus_error_now[ctx] || (dma_error_q[ctx] && !dma_error_clear[ctx]);
      end
    end
  end : g_error

  // Completion write error, cleared with the error of any context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_error_q <= 1'b0;
    end else begin
      cpl_error_q <= (wr_error_now && (axi_bid == AXI_ID_W'(WR_COMPLETION)))
                     || (cpl_error_q && !(|dma_error_clear));
    end
  end

  assign dma_error = dma_error_q;
  assign cpl_error = cpl_error_q;

  // No burst of a context is granted after its error response or in the
  // cycle of its flush. The registered error keeps the response pins out of
  // the arbiters.
  assign dma_issue_block = dma_error_q | job_flush | {CONTEXTS{cpl_error_q}};

  dmn_axi_dma_rd #(
      .CONTEXTS          (CONTEXTS),
      .OUTSTANDING_MAX   (RD_OUTSTANDING_MAX),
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
    .dma_rd_issue_block (dma_issue_block),
    .dma_rd_bus_error   (dma_error_q),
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

  dmn_axi_dma_wr #(
      .CONTEXTS          (CONTEXTS),
      .OUTSTANDING_MAX   (WR_OUTSTANDING_MAX),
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
    .dma_wr_issue_block (dma_issue_block),
    .wr_ctx_idle        (wr_dma_idle),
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

  assign dma_idle    = rd_dma_idle & wr_dma_idle;
  assign ctx_wr_idle = wr_dma_idle;

  // Fixed burst attributes
  assign axi_arsize  = AXI_SIZE_BEAT;
  assign axi_arburst = AXI_BURST_INCR;
  assign axi_arcache = AXI_CACHE_MODIFIABLE;
  assign axi_arprot  = 3'b000;
  assign axi_awsize  = AXI_SIZE_BEAT;
  assign axi_awburst = AXI_BURST_INCR;
  assign axi_awcache = AXI_CACHE_MODIFIABLE;
  assign axi_awprot  = 3'b000;

endmodule
