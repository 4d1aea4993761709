// Unit testbench of the AXI4 master against the AXI4 memory model
module tb_axi_dma #(
  parameter int unsigned DEEP_QUEUE_DEPTH = 3,
  parameter int unsigned DEEP_RX_BURSTS = 4
);
  import dmn_pkg::*;

  localparam int unsigned HALF_PERIOD = 1;
  localparam int unsigned RD_OUTSTANDING_MAX = 8;
  localparam int unsigned WR_OUTSTANDING_MAX = 8;
  localparam logic [ADDR_W-1:0] RD_REGION = 32'h0010_0000;
  localparam logic [ADDR_W-1:0] WR_REGION = 32'h0080_0000;
  localparam logic [ADDR_W-1:0] CLIENT_STRIDE = 32'h0010_0000;
  localparam int unsigned WALK_MAX_BEATS = 40;
  localparam int unsigned FLUSH_OFFSET_MAX = 60;
  localparam int unsigned LONG_LATENCY = 100;
  localparam int unsigned STREAM_REQUESTS = 16;
  localparam int unsigned STREAM_REQUEST_BEATS = 64;
  localparam logic [ADDR_W-1:0] CTX_STRIDE = 32'h0004_0000;
  localparam int unsigned CTX_SPAN_BEATS = 8192;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;

  typedef struct packed {
    addr_t addr;
    int    beats;
    ctx_t  ctx;
  } request_t;

  typedef struct packed {
    data_t data;
    logic  last;
    ctx_t  ctx;
  } rd_beat_t;

  typedef struct packed {
    data_t               data;
    logic [STRB_W-1:0]   strb;
    ctx_t                ctx;
    logic                released;
  } wr_beat_t;

  typedef struct packed {
    addr_t      addr;
    logic [7:0] len;
    ctx_t       ctx;
  } burst_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  // Design under test
  logic [NUM_RD-1:0]              rd_req_valid;
  logic [NUM_RD-1:0]              rd_req_ready;
  logic [NUM_RD-1:0][ADDR_W-1:0]  rd_req_addr;
  logic [NUM_RD-1:0][BEATS_W-1:0] rd_req_beats;
  ctx_t [NUM_RD-1:0]              rd_req_ctx;
  logic [NUM_RD-1:0]              rd_data_valid;
  logic [NUM_RD-1:0]              rd_data_ready;
  logic [NUM_RD-1:0][DATA_W-1:0]  rd_data;
  logic [NUM_RD-1:0]              rd_data_last;
  logic [NUM_WR-1:0]              wr_req_valid;
  logic [NUM_WR-1:0]              wr_req_ready;
  logic [NUM_WR-1:0][ADDR_W-1:0]  wr_req_addr;
  logic [NUM_WR-1:0][BEATS_W-1:0] wr_req_beats;
  ctx_t [NUM_WR-1:0]              wr_req_ctx;
  logic [NUM_WR-1:0]              wr_data_valid;
  logic [NUM_WR-1:0]              wr_data_ready;
  logic [NUM_WR-1:0][DATA_W-1:0]  wr_data;
  logic [NUM_WR-1:0][STRB_W-1:0]  wr_strb;
  logic [NUM_WR-1:0]              wr_idle;
  logic [CONTEXTS-1:0]            job_flush;
  logic [CONTEXTS-1:0]            dma_error_clear;
  logic [CONTEXTS-1:0]            dma_error;
  logic                           cpl_error;
  logic [CONTEXTS-1:0]            dma_idle;
  logic [CONTEXTS-1:0]            ctx_wr_idle;

  logic [AXI_ID_W-1:0] axi_awid;
  logic [ADDR_W-1:0]   axi_awaddr;
  logic [7:0]          axi_awlen;
  logic [2:0]          axi_awsize;
  logic [1:0]          axi_awburst;
  logic [3:0]          axi_awcache;
  logic [2:0]          axi_awprot;
  logic                axi_awvalid;
  logic                axi_awready;
  logic [DATA_W-1:0]   axi_wdata;
  logic [STRB_W-1:0]   axi_wstrb;
  logic                axi_wlast;
  logic                axi_wvalid;
  logic                axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0]          axi_bresp;
  logic                axi_bvalid;
  logic                axi_bready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [ADDR_W-1:0]   axi_araddr;
  logic [7:0]          axi_arlen;
  logic [2:0]          axi_arsize;
  logic [1:0]          axi_arburst;
  logic [3:0]          axi_arcache;
  logic [2:0]          axi_arprot;
  logic                axi_arvalid;
  logic                axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [DATA_W-1:0]   axi_rdata;
  logic [1:0]          axi_rresp;
  logic                axi_rlast;
  logic                axi_rvalid;
  logic                axi_rready;

  // Two builds of the master share the clients and the memory: the shipped
  // one, and with +deep one whose clients keep more bursts in flight. The
  // build not chosen is held in reset and its outputs are not used.
  localparam int unsigned DUTS = 2;

  bit          deep = 1'b0;
  int unsigned dut_select = 0;
  logic        dut_rst_n[DUTS];

  logic [NUM_RD-1:0]             dut_rd_req_ready[DUTS];
  logic [NUM_RD-1:0]             dut_rd_data_valid[DUTS];
  logic [NUM_RD-1:0][DATA_W-1:0] dut_rd_data[DUTS];
  logic [NUM_RD-1:0]             dut_rd_data_last[DUTS];
  logic [NUM_WR-1:0]             dut_wr_req_ready[DUTS];
  logic [NUM_WR-1:0]             dut_wr_data_ready[DUTS];
  logic [NUM_WR-1:0]             dut_wr_idle[DUTS];
  logic [CONTEXTS-1:0]           dut_dma_error[DUTS];
  logic                          dut_cpl_error[DUTS];
  logic [CONTEXTS-1:0]           dut_dma_idle[DUTS];
  logic [CONTEXTS-1:0]           dut_ctx_wr_idle[DUTS];
  logic [AXI_ID_W-1:0]           dut_axi_awid[DUTS];
  logic [ADDR_W-1:0]             dut_axi_awaddr[DUTS];
  logic [7:0]                    dut_axi_awlen[DUTS];
  logic [2:0]                    dut_axi_awsize[DUTS];
  logic [1:0]                    dut_axi_awburst[DUTS];
  logic [3:0]                    dut_axi_awcache[DUTS];
  logic [2:0]                    dut_axi_awprot[DUTS];
  logic                          dut_axi_awvalid[DUTS];
  logic [DATA_W-1:0]             dut_axi_wdata[DUTS];
  logic [STRB_W-1:0]             dut_axi_wstrb[DUTS];
  logic                          dut_axi_wlast[DUTS];
  logic                          dut_axi_wvalid[DUTS];
  logic                          dut_axi_bready[DUTS];
  logic [AXI_ID_W-1:0]           dut_axi_arid[DUTS];
  logic [ADDR_W-1:0]             dut_axi_araddr[DUTS];
  logic [7:0]                    dut_axi_arlen[DUTS];
  logic [2:0]                    dut_axi_arsize[DUTS];
  logic [1:0]                    dut_axi_arburst[DUTS];
  logic [3:0]                    dut_axi_arcache[DUTS];
  logic [2:0]                    dut_axi_arprot[DUTS];
  logic                          dut_axi_arvalid[DUTS];
  logic                          dut_axi_rready[DUTS];

  assign dut_rst_n[0] = rst_n && !deep;
  assign dut_rst_n[1] = rst_n && deep;

  assign rd_req_ready  = dut_rd_req_ready[dut_select];
  assign rd_data_valid = dut_rd_data_valid[dut_select];
  assign rd_data       = dut_rd_data[dut_select];
  assign rd_data_last  = dut_rd_data_last[dut_select];
  assign wr_req_ready  = dut_wr_req_ready[dut_select];
  assign wr_data_ready = dut_wr_data_ready[dut_select];
  assign wr_idle       = dut_wr_idle[dut_select];
  assign dma_error     = dut_dma_error[dut_select];
  assign cpl_error     = dut_cpl_error[dut_select];
  assign dma_idle      = dut_dma_idle[dut_select];
  assign ctx_wr_idle   = dut_ctx_wr_idle[dut_select];
  assign axi_awid      = dut_axi_awid[dut_select];
  assign axi_awaddr    = dut_axi_awaddr[dut_select];
  assign axi_awlen     = dut_axi_awlen[dut_select];
  assign axi_awsize    = dut_axi_awsize[dut_select];
  assign axi_awburst   = dut_axi_awburst[dut_select];
  assign axi_awcache   = dut_axi_awcache[dut_select];
  assign axi_awprot    = dut_axi_awprot[dut_select];
  assign axi_awvalid   = dut_axi_awvalid[dut_select];
  assign axi_wdata     = dut_axi_wdata[dut_select];
  assign axi_wstrb     = dut_axi_wstrb[dut_select];
  assign axi_wlast     = dut_axi_wlast[dut_select];
  assign axi_wvalid    = dut_axi_wvalid[dut_select];
  assign axi_bready    = dut_axi_bready[dut_select];
  assign axi_arid      = dut_axi_arid[dut_select];
  assign axi_araddr    = dut_axi_araddr[dut_select];
  assign axi_arlen     = dut_axi_arlen[dut_select];
  assign axi_arsize    = dut_axi_arsize[dut_select];
  assign axi_arburst   = dut_axi_arburst[dut_select];
  assign axi_arcache   = dut_axi_arcache[dut_select];
  assign axi_arprot    = dut_axi_arprot[dut_select];
  assign axi_arvalid   = dut_axi_arvalid[dut_select];
  assign axi_rready    = dut_axi_rready[dut_select];

  dmn_axi_dma dut (
    .clk             (clk),
    .rst_n           (dut_rst_n[0]),
    .rd_req_valid    (rd_req_valid),
    .rd_req_ready    (dut_rd_req_ready[0]),
    .rd_req_addr     (rd_req_addr),
    .rd_req_beats    (rd_req_beats),
    .rd_req_ctx      (rd_req_ctx),
    .rd_data_valid   (dut_rd_data_valid[0]),
    .rd_data_ready   (rd_data_ready),
    .rd_data         (dut_rd_data[0]),
    .rd_data_last    (dut_rd_data_last[0]),
    .wr_req_valid    (wr_req_valid),
    .wr_req_ready    (dut_wr_req_ready[0]),
    .wr_req_addr     (wr_req_addr),
    .wr_req_beats    (wr_req_beats),
    .wr_req_ctx      (wr_req_ctx),
    .wr_data_valid   (wr_data_valid),
    .wr_data_ready   (dut_wr_data_ready[0]),
    .wr_data         (wr_data),
    .wr_strb         (wr_strb),
    .wr_idle         (dut_wr_idle[0]),
    .job_flush       (job_flush),
    .dma_error_clear (dma_error_clear),
    .dma_error       (dut_dma_error[0]),
    .cpl_error       (dut_cpl_error[0]),
    .dma_idle        (dut_dma_idle[0]),
    .ctx_wr_idle     (dut_ctx_wr_idle[0]),
    .axi_awid        (dut_axi_awid[0]),
    .axi_awaddr      (dut_axi_awaddr[0]),
    .axi_awlen       (dut_axi_awlen[0]),
    .axi_awsize      (dut_axi_awsize[0]),
    .axi_awburst     (dut_axi_awburst[0]),
    .axi_awcache     (dut_axi_awcache[0]),
    .axi_awprot      (dut_axi_awprot[0]),
    .axi_awvalid     (dut_axi_awvalid[0]),
    .axi_awready     (axi_awready),
    .axi_wdata       (dut_axi_wdata[0]),
    .axi_wstrb       (dut_axi_wstrb[0]),
    .axi_wlast       (dut_axi_wlast[0]),
    .axi_wvalid      (dut_axi_wvalid[0]),
    .axi_wready      (axi_wready),
    .axi_bid         (axi_bid),
    .axi_bresp       (axi_bresp),
    .axi_bvalid      (axi_bvalid),
    .axi_bready      (dut_axi_bready[0]),
    .axi_arid        (dut_axi_arid[0]),
    .axi_araddr      (dut_axi_araddr[0]),
    .axi_arlen       (dut_axi_arlen[0]),
    .axi_arsize      (dut_axi_arsize[0]),
    .axi_arburst     (dut_axi_arburst[0]),
    .axi_arcache     (dut_axi_arcache[0]),
    .axi_arprot      (dut_axi_arprot[0]),
    .axi_arvalid     (dut_axi_arvalid[0]),
    .axi_arready     (axi_arready),
    .axi_rid         (axi_rid),
    .axi_rdata       (axi_rdata),
    .axi_rresp       (axi_rresp),
    .axi_rlast       (axi_rlast),
    .axi_rvalid      (axi_rvalid),
    .axi_rready      (dut_axi_rready[0])
  );


  dmn_axi_dma #(
    .BURST_QUEUE_DEPTH (DEEP_QUEUE_DEPTH),
    .RX_BURSTS         (DEEP_RX_BURSTS)
  ) dut_deep (
    .clk             (clk),
    .rst_n           (dut_rst_n[1]),
    .rd_req_valid    (rd_req_valid),
    .rd_req_ready    (dut_rd_req_ready[1]),
    .rd_req_addr     (rd_req_addr),
    .rd_req_beats    (rd_req_beats),
    .rd_req_ctx      (rd_req_ctx),
    .rd_data_valid   (dut_rd_data_valid[1]),
    .rd_data_ready   (rd_data_ready),
    .rd_data         (dut_rd_data[1]),
    .rd_data_last    (dut_rd_data_last[1]),
    .wr_req_valid    (wr_req_valid),
    .wr_req_ready    (dut_wr_req_ready[1]),
    .wr_req_addr     (wr_req_addr),
    .wr_req_beats    (wr_req_beats),
    .wr_req_ctx      (wr_req_ctx),
    .wr_data_valid   (wr_data_valid),
    .wr_data_ready   (dut_wr_data_ready[1]),
    .wr_data         (wr_data),
    .wr_strb         (wr_strb),
    .wr_idle         (dut_wr_idle[1]),
    .job_flush       (job_flush),
    .dma_error_clear (dma_error_clear),
    .dma_error       (dut_dma_error[1]),
    .cpl_error       (dut_cpl_error[1]),
    .dma_idle        (dut_dma_idle[1]),
    .ctx_wr_idle     (dut_ctx_wr_idle[1]),
    .axi_awid        (dut_axi_awid[1]),
    .axi_awaddr      (dut_axi_awaddr[1]),
    .axi_awlen       (dut_axi_awlen[1]),
    .axi_awsize      (dut_axi_awsize[1]),
    .axi_awburst     (dut_axi_awburst[1]),
    .axi_awcache     (dut_axi_awcache[1]),
    .axi_awprot      (dut_axi_awprot[1]),
    .axi_awvalid     (dut_axi_awvalid[1]),
    .axi_awready     (axi_awready),
    .axi_wdata       (dut_axi_wdata[1]),
    .axi_wstrb       (dut_axi_wstrb[1]),
    .axi_wlast       (dut_axi_wlast[1]),
    .axi_wvalid      (dut_axi_wvalid[1]),
    .axi_wready      (axi_wready),
    .axi_bid         (axi_bid),
    .axi_bresp       (axi_bresp),
    .axi_bvalid      (axi_bvalid),
    .axi_bready      (dut_axi_bready[1]),
    .axi_arid        (dut_axi_arid[1]),
    .axi_araddr      (dut_axi_araddr[1]),
    .axi_arlen       (dut_axi_arlen[1]),
    .axi_arsize      (dut_axi_arsize[1]),
    .axi_arburst     (dut_axi_arburst[1]),
    .axi_arcache     (dut_axi_arcache[1]),
    .axi_arprot      (dut_axi_arprot[1]),
    .axi_arvalid     (dut_axi_arvalid[1]),
    .axi_arready     (axi_arready),
    .axi_rid         (axi_rid),
    .axi_rdata       (axi_rdata),
    .axi_rresp       (axi_rresp),
    .axi_rlast       (axi_rlast),
    .axi_rvalid      (axi_rvalid),
    .axi_rready      (dut_axi_rready[1])
  );


  // Arbiters, receive room and burst queue of the chosen build
  logic [NUM_RD-1:0] rd_eligible;
  logic [NUM_RD-1:0] rd_grant;
  logic              rd_grant_any;
  logic [NUM_RD-1:0] rd_track_pop;
  logic [NUM_WR-1:0] wr_eligible;
  logic [NUM_WR-1:0] wr_grant;
  logic              wr_grant_any;
  int unsigned       rx_room[NUM_RD];
  int unsigned       rx_depth;
  int unsigned       queue_depth;
  int unsigned       sig_queue_count;

  assign rd_eligible     = deep ? dut_deep.u_rd.eligible : dut.u_rd.eligible;
  assign rd_grant        = deep ? dut_deep.u_rd.grant : dut.u_rd.grant;
  assign rd_grant_any    = deep ? dut_deep.u_rd.grant_any : dut.u_rd.grant_any;
  assign rd_track_pop    = deep ? dut_deep.u_rd.track_pop : dut.u_rd.track_pop;
  assign wr_eligible     = deep ? dut_deep.u_wr.eligible : dut.u_wr.eligible;
  assign wr_grant        = deep ? dut_deep.u_wr.grant : dut.u_wr.grant;
  assign wr_grant_any    = deep ? dut_deep.u_wr.grant_any : dut.u_wr.grant_any;
  assign rx_depth        = deep ? dut_deep.u_rd.RX_DEPTH : dut.u_rd.RX_DEPTH;
  assign queue_depth     = deep ? dut_deep.BURST_QUEUE_DEPTH : dut.BURST_QUEUE_DEPTH;
  assign sig_queue_count = deep ? int'(dut_deep.u_rd.g_client[RD_SIG].u_burst_queue.count)
                                : int'(dut.u_rd.g_client[RD_SIG].u_burst_queue.count);

  for (genvar client = 0; client < NUM_RD; client++) begin : g_room
    assign rx_room[client] = deep ? int'(dut_deep.u_rd.room_q[client])
                                  : int'(dut.u_rd.room_q[client]);
  end

  dmn_axi_mem #(
    .ADDR_W   (ADDR_W),
    .DATA_W   (DATA_W),
    .ID_W     (AXI_ID_W)
  ) u_mem (
    .clk     (clk),
    .rst_n   (rst_n),
    .awid    (axi_awid),
    .awaddr  (axi_awaddr),
    .awlen   (axi_awlen),
    .awsize  (axi_awsize),
    .awburst (axi_awburst),
    .awvalid (axi_awvalid),
    .awready (axi_awready),
    .wdata   (axi_wdata),
    .wstrb   (axi_wstrb),
    .wlast   (axi_wlast),
    .wvalid  (axi_wvalid),
    .wready  (axi_wready),
    .bid     (axi_bid),
    .bresp   (axi_bresp),
    .bvalid  (axi_bvalid),
    .bready  (axi_bready),
    .arid    (axi_arid),
    .araddr  (axi_araddr),
    .arlen   (axi_arlen),
    .arsize  (axi_arsize),
    .arburst (axi_arburst),
    .arvalid (axi_arvalid),
    .arready (axi_arready),
    .rid     (axi_rid),
    .rdata   (axi_rdata),
    .rresp   (axi_rresp),
    .rlast   (axi_rlast),
    .rvalid  (axi_rvalid),
    .rready  (axi_rready)
  );

  dmn_axi_checker #(
    .RD_OUTSTANDING_MAX (RD_OUTSTANDING_MAX)
  ) u_axi_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .axi_awid    (axi_awid),
    .axi_awaddr  (axi_awaddr),
    .axi_awlen   (axi_awlen),
    .axi_awsize  (axi_awsize),
    .axi_awburst (axi_awburst),
    .axi_awcache (axi_awcache),
    .axi_awprot  (axi_awprot),
    .axi_awvalid (axi_awvalid),
    .axi_awready (axi_awready),
    .axi_wdata   (axi_wdata),
    .axi_wstrb   (axi_wstrb),
    .axi_wlast   (axi_wlast),
    .axi_wvalid  (axi_wvalid),
    .axi_wready  (axi_wready),
    .axi_bid     (axi_bid),
    .axi_bresp   (axi_bresp),
    .axi_bvalid  (axi_bvalid),
    .axi_bready  (axi_bready),
    .axi_arid    (axi_arid),
    .axi_araddr  (axi_araddr),
    .axi_arlen   (axi_arlen),
    .axi_arsize  (axi_arsize),
    .axi_arburst (axi_arburst),
    .axi_arcache (axi_arcache),
    .axi_arprot  (axi_arprot),
    .axi_arvalid (axi_arvalid),
    .axi_arready (axi_arready),
    .axi_rid     (axi_rid),
    .axi_rdata   (axi_rdata),
    .axi_rresp   (axi_rresp),
    .axi_rlast   (axi_rlast),
    .axi_rvalid  (axi_rvalid),
    .axi_rready  (axi_rready)
  );

  // Client-side state
  request_t    rd_req_q[NUM_RD][$];
  rd_beat_t    rd_expect_q[NUM_RD][$];
  int unsigned rd_delivered[NUM_RD];
  request_t    wr_req_q[NUM_WR][$];
  wr_beat_t    wr_beat_q[NUM_WR][$];
  data_t       shadow[addr_t];
  burst_t      ar_expect_q[NUM_RD][$];
  burst_t      aw_expect_q[NUM_WR][$];
  bit          split_check;
  logic [CONTEXTS-1:0] flush_request;
  logic [CONTEXTS-1:0] clear_request;
  bit          ctx_skip[CONTEXTS];

  // Knobs, percent
  int unsigned req_pct = 100;
  int unsigned rd_ready_pct = 100;
  int unsigned wr_valid_pct = 100;

  // Idle and arbitration observations
  bit          idle_check;
  bit          clear_hold;
  bit          late_check;
  int unsigned rd_accepted_beats[NUM_RD];
  int unsigned rd_arrived_beats[NUM_RD];
  int unsigned wr_accepted_beats[NUM_WR];
  int unsigned wr_answered_beats[NUM_WR];
  int unsigned aw_len_q[NUM_WR][$];
  int unsigned rd_wait_grants[NUM_RD];
  int unsigned wr_wait_grants[NUM_WR];
  bit          error_flag_seen;
  int unsigned flush_pop_hits;

  // Per-context observations
  bit          ctx_idle_check;
  bit          ctx_error_seen[CONTEXTS];
  bit          ctx_idle_alone[CONTEXTS];
  int unsigned rd_ctx_accepted_beats[CONTEXTS];
  int unsigned rd_ctx_arrived_beats[CONTEXTS];
  int unsigned wr_ctx_accepted_beats[CONTEXTS];
  int unsigned wr_ctx_answered_beats[CONTEXTS];
  burst_t      rd_bus_q[NUM_RD][$];
  burst_t      wr_bus_q[NUM_WR][$];
  ctx_t        rd_last_ctx;
  bit          rd_last_ctx_valid;
  int unsigned ctx_switches;

  // Receive room: beats on the bus or in the FIFO never exceed the FIFO
  bit          room_check;
  int unsigned rd_issued_beats[NUM_RD];
  int unsigned rd_claim_max[NUM_RD];
  int unsigned queue_fill_max;
  longint      stream_first_cycle;
  longint      stream_last_cycle;

  // Bus observations
  longint      cycle;
  int          rd_open;
  int          rd_open_max;
  int          wr_open;
  int          wr_open_max;
  longint      error_cycle;
  int unsigned late_bursts;
  int unsigned ok_before_error[NUM_RD];
  int unsigned aw_count;
  int unsigned w_bursts_done;
  int unsigned aw_overlap;
  logic        ar_waiting;
  logic        aw_waiting;

  // Results
  int unsigned tb_errors;
  int unsigned tests_passed;
  int unsigned tests_failed;
  string       test_name;
  int unsigned failures_at_start;
  longint      test_start_cycle;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99, 0) < pct) ? 1'b1 : 1'b0;
  endfunction

  function automatic void tb_fail(string message);
    tb_errors++;
    $display("ERROR [%s] cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic data_t random_beat();
    data_t value;
    for (int word = 0; word < DATA_W / 32; word++) begin
      value[word*32 +: 32] = $urandom();
    end
    return value;
  endfunction

  // Bursts expected from a request: at most BURST_MAX beats, none across 4 KB
  function automatic void split_request(addr_t addr, int beats, ctx_t ctx, ref burst_t bursts[$]);
    while (beats > 0) begin
      int page_left;
      int cut;
      burst_t burst;
      page_left = 256 - int'(addr[11:4]);
      cut = (beats < int'(BURST_MAX)) ? beats : int'(BURST_MAX);
      if (page_left < cut) begin
        cut = page_left;
      end
      burst.addr = addr;
      burst.len = 8'(cut - 1);
      burst.ctx = ctx;
      bursts.push_back(burst);
      addr = addr + addr_t'(cut * BEAT_BYTES);
      beats -= cut;
    end
  endfunction

  // Failures counted by the checkers. The slices of a receive FIFO share
  // their controls, so the first slice's checker stands for the rest.
  function automatic int unsigned checker_failures();
    int unsigned total;
    total = u_axi_checker.failures;
    total += dut.u_rd.g_receive[0].u_track_fifo.u_fifo_checker.failures;
    total += dut.u_rd.g_receive[1].u_track_fifo.u_fifo_checker.failures;
    total += dut.u_rd.g_receive[2].u_track_fifo.u_fifo_checker.failures;
    total += dut.u_rd.g_receive[0].g_rx_slice[0].u_rx_data_fifo.u_fifo_checker.failures;
    total += dut.u_rd.g_receive[1].g_rx_slice[0].u_rx_data_fifo.u_fifo_checker.failures;
    total += dut.u_rd.g_receive[2].g_rx_slice[0].u_rx_data_fifo.u_fifo_checker.failures;
    total += dut.u_rd.g_receive[0].u_rx_last_fifo.u_fifo_checker.failures;
    total += dut.u_rd.g_receive[1].u_rx_last_fifo.u_fifo_checker.failures;
    total += dut.u_rd.g_receive[2].u_rx_last_fifo.u_fifo_checker.failures;
    total += dut.u_wr.g_client[0].u_tx_data_fifo.u_fifo_checker.failures;
    total += dut.u_wr.g_client[1].u_tx_data_fifo.u_fifo_checker.failures;
    total += dut.u_wr.g_client[0].u_tx_strb_fifo.u_fifo_checker.failures;
    total += dut.u_wr.g_client[1].u_tx_strb_fifo.u_fifo_checker.failures;
    total += dut.u_wr.u_w_queue.u_fifo_checker.failures;
    total += dut_deep.u_rd.g_receive[0].u_track_fifo.u_fifo_checker.failures;
    total += dut_deep.u_rd.g_receive[1].u_track_fifo.u_fifo_checker.failures;
    total += dut_deep.u_rd.g_receive[2].u_track_fifo.u_fifo_checker.failures;
    total += dut_deep.u_rd.g_receive[0].g_rx_slice[0].u_rx_data_fifo.u_fifo_checker.failures;
    total += dut_deep.u_rd.g_receive[1].g_rx_slice[0].u_rx_data_fifo.u_fifo_checker.failures;
    total += dut_deep.u_rd.g_receive[2].g_rx_slice[0].u_rx_data_fifo.u_fifo_checker.failures;
    total += dut_deep.u_rd.g_receive[0].u_rx_last_fifo.u_fifo_checker.failures;
    total += dut_deep.u_rd.g_receive[1].u_rx_last_fifo.u_fifo_checker.failures;
    total += dut_deep.u_rd.g_receive[2].u_rx_last_fifo.u_fifo_checker.failures;
    total += dut_deep.u_wr.g_client[0].u_tx_data_fifo.u_fifo_checker.failures;
    total += dut_deep.u_wr.g_client[1].u_tx_data_fifo.u_fifo_checker.failures;
    total += dut_deep.u_wr.g_client[0].u_tx_strb_fifo.u_fifo_checker.failures;
    total += dut_deep.u_wr.g_client[1].u_tx_strb_fifo.u_fifo_checker.failures;
    total += dut_deep.u_wr.u_w_queue.u_fifo_checker.failures;
    return total;
  endfunction

  // Queue a read; memory beats get a random value on first use
  function automatic void queue_read(int client, addr_t addr, int beats, ctx_t ctx = '0);
    request_t request;
    for (int beat = 0; beat < beats; beat++) begin
      addr_t beat_addr;
      beat_addr = addr + addr_t'(beat * BEAT_BYTES);
      if (!u_mem.has_beat(beat_addr)) begin
        u_mem.write_beat(beat_addr, random_beat());
      end
    end
    request.addr = addr;
    request.beats = beats;
    request.ctx = ctx;
    rd_req_q[client].push_back(request);
  endfunction

  // Queue a write with random data and strobes; the shadow holds the result
  function automatic void queue_write(int client, addr_t addr, int beats, ctx_t ctx = '0);
    request_t request;
    for (int beat = 0; beat < beats; beat++) begin
      addr_t    beat_addr;
      wr_beat_t entry;
      data_t    merged;
      beat_addr = addr + addr_t'(beat * BEAT_BYTES);
      entry.data = random_beat();
      entry.strb = chance(50) ? '1 : STRB_W'($urandom());
      entry.ctx = ctx;
      entry.released = 1'b0;
      merged = shadow.exists(beat_addr) ? shadow[beat_addr] : u_mem.read_beat(beat_addr);
      for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
        if (entry.strb[byte_index]) begin
          merged[byte_index*8 +: 8] = entry.data[byte_index*8 +: 8];
        end
      end
      shadow[beat_addr] = merged;
      wr_beat_q[client].push_back(entry);
    end
    request.addr = addr;
    request.beats = beats;
    request.ctx = ctx;
    wr_req_q[client].push_back(request);
  endfunction

  // A flush drops what the clients hold for the flushed contexts
  function automatic void drop_read_state(logic [CONTEXTS-1:0] contexts = '1);
    for (int client = 0; client < NUM_RD; client++) begin
      for (int index = rd_req_q[client].size() - 1; index >= 0; index--) begin
        if (contexts[rd_req_q[client][index].ctx]) begin
          rd_req_q[client].delete(index);
        end
      end
      for (int index = rd_expect_q[client].size() - 1; index >= 0; index--) begin
        if (contexts[rd_expect_q[client][index].ctx]) begin
          rd_expect_q[client].delete(index);
        end
      end
      for (int index = ar_expect_q[client].size() - 1; index >= 0; index--) begin
        if (contexts[ar_expect_q[client][index].ctx]) begin
          ar_expect_q[client].delete(index);
        end
      end
    end
  endfunction

  function automatic void drop_write_state(logic [CONTEXTS-1:0] contexts = '1);
    for (int client = 0; client < NUM_WR; client++) begin
      for (int index = wr_req_q[client].size() - 1; index >= 0; index--) begin
        if (contexts[wr_req_q[client][index].ctx]) begin
          wr_req_q[client].delete(index);
        end
      end
      for (int index = wr_beat_q[client].size() - 1; index >= 0; index--) begin
        if (contexts[wr_beat_q[client][index].ctx]) begin
          wr_beat_q[client].delete(index);
        end
      end
      for (int index = aw_expect_q[client].size() - 1; index >= 0; index--) begin
        if (contexts[aw_expect_q[client][index].ctx]) begin
          aw_expect_q[client].delete(index);
        end
      end
    end
  endfunction

  function automatic bit clients_done();
    for (int client = 0; client < NUM_RD; client++) begin
      if (rd_req_q[client].size() != 0 || rd_expect_q[client].size() != 0 || rd_req_valid[client]) begin
        return 1'b0;
      end
    end
    for (int client = 0; client < NUM_WR; client++) begin
      if (wr_req_q[client].size() != 0 || wr_beat_q[client].size() != 0 || wr_req_valid[client]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Read clients
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid  <= '0;
      rd_req_addr   <= '0;
      rd_req_beats  <= '0;
      rd_req_ctx    <= '0;
      rd_data_ready <= '0;
    end else begin
      for (int client = 0; client < NUM_RD; client++) begin
        if (rd_req_valid[client] && rd_req_ready[client]) begin
          request_t request;
          request = rd_req_q[client].pop_front();
          for (int beat = 0; beat < request.beats; beat++) begin
            rd_beat_t entry;
            entry.data = u_mem.read_beat(request.addr + addr_t'(beat * BEAT_BYTES));
            entry.last = (beat == request.beats - 1);
            entry.ctx = request.ctx;
            rd_expect_q[client].push_back(entry);
          end
          split_request(request.addr, request.beats, request.ctx, ar_expect_q[client]);
          rd_accepted_beats[client] += request.beats;
          rd_ctx_accepted_beats[request.ctx] += request.beats;
        end

        if (rd_data_valid[client] && rd_data_ready[client]) begin
          // Beats of a context that saw an error response may be missing
          while (rd_expect_q[client].size() != 0 && ctx_skip[rd_expect_q[client][0].ctx]
                 && rd_expect_q[client][0].data !== rd_data[client]) begin
            void'(rd_expect_q[client].pop_front());
          end
          if (rd_expect_q[client].size() == 0) begin
            tb_fail($sformatf("read client %0d: unexpected beat %h", client, rd_data[client]));
          end else begin
            rd_beat_t expected;
            expected = rd_expect_q[client].pop_front();
            if (rd_data[client] !== expected.data || rd_data_last[client] !== expected.last) begin
              tb_fail($sformatf("read client %0d: got %h last %0d, expected %h last %0d",
                                client, rd_data[client], rd_data_last[client], expected.data,
                                expected.last));
            end
          end
          rd_delivered[client]++;
        end

        if (flush_request != '0) begin
          rd_req_valid[client]  <= 1'b0;
          rd_data_ready[client] <= 1'b0;
        end else begin
          if (!(rd_req_valid[client] && !rd_req_ready[client])) begin
            if (rd_req_q[client].size() > 0 && chance(req_pct)) begin
              rd_req_valid[client] <= 1'b1;
              rd_req_addr[client]  <= rd_req_q[client][0].addr;
              rd_req_beats[client] <= BEATS_W'(rd_req_q[client][0].beats);
              rd_req_ctx[client]   <= rd_req_q[client][0].ctx;
            end else begin
              rd_req_valid[client] <= 1'b0;
            end
          end
          rd_data_ready[client] <= chance(rd_ready_pct);
        end
      end

      // A flush drops what the clients hold, after this edge's handshakes
      if (flush_request != '0) begin
        drop_read_state(flush_request);
      end
    end
  end

  // Write clients: the request first, then its data beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_valid  <= '0;
      wr_req_addr   <= '0;
      wr_req_beats  <= '0;
      wr_req_ctx    <= '0;
      wr_data_valid <= '0;
      wr_data       <= '0;
      wr_strb       <= '0;
    end else begin
      for (int client = 0; client < NUM_WR; client++) begin
        if (wr_req_valid[client] && wr_req_ready[client]) begin
          request_t request;
          int unsigned released;
          request = wr_req_q[client].pop_front();
          released = 0;
          for (int index = 0; index < wr_beat_q[client].size(); index++) begin
            if (!wr_beat_q[client][index].released && released < request.beats) begin
              wr_beat_q[client][index].released = 1'b1;
              released++;
            end
          end
          wr_accepted_beats[client] += request.beats;
          wr_ctx_accepted_beats[request.ctx] += request.beats;
          split_request(request.addr, request.beats, request.ctx, aw_expect_q[client]);
        end

        if (wr_data_valid[client] && wr_data_ready[client]) begin
          void'(wr_beat_q[client].pop_front());
        end

        if (flush_request != '0) begin
          wr_req_valid[client]  <= 1'b0;
          wr_data_valid[client] <= 1'b0;
        end else begin
          if (!(wr_req_valid[client] && !wr_req_ready[client])) begin
            if (wr_req_q[client].size() > 0 && chance(req_pct)) begin
              wr_req_valid[client] <= 1'b1;
              wr_req_addr[client]  <= wr_req_q[client][0].addr;
              wr_req_beats[client] <= BEATS_W'(wr_req_q[client][0].beats);
              wr_req_ctx[client]   <= wr_req_q[client][0].ctx;
            end else begin
              wr_req_valid[client] <= 1'b0;
            end
          end

          if (!(wr_data_valid[client] && !wr_data_ready[client])) begin
            if (wr_beat_q[client].size() > 0 && wr_beat_q[client][0].released
                && chance(wr_valid_pct)) begin
              wr_data_valid[client] <= 1'b1;
              wr_data[client]       <= wr_beat_q[client][0].data;
              wr_strb[client]       <= wr_beat_q[client][0].strb;
            end else begin
              wr_data_valid[client] <= 1'b0;
            end
          end
        end
      end

      if (flush_request != '0) begin
        drop_write_state(flush_request);
      end
    end
  end

  // Job control pulses, each high for the one edge its request spans
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_flush       <= '0;
      dma_error_clear <= '0;
    end else begin
      job_flush       <= flush_request;
      dma_error_clear <= clear_request | {CONTEXTS{clear_hold}};
    end
  end

  // Error cap. A broken DMA fails every cycle, and its log would otherwise
  // grow by gigabytes before the run ends.
  localparam int unsigned ERROR_LIMIT = 1000;

  always @(posedge clk) begin
    if (tb_errors + checker_failures() > ERROR_LIMIT) begin
      $fatal(1, "tb_axi_dma: over %0d errors, run stopped", ERROR_LIMIT);
    end
  end

  // Bus monitor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      rd_open = 0;
      wr_open = 0;
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
    end else begin
      bit error_now;
      cycle <= cycle + 1;

      error_now = (axi_rvalid && axi_rready && axi_rresp[1])
                  || (axi_bvalid && axi_bready && axi_bresp[1]);

      // New bursts presented after an error response. A burst taken up in the
      // response's own cycle shows its address in the next one.
      if (late_check && error_cycle >= 0 && cycle > error_cycle + 1) begin
        if ((axi_arvalid && !ar_waiting) || (axi_awvalid && !aw_waiting)) begin
          late_bursts++;
          tb_fail($sformatf("new burst presented after the error response of cycle %0d",
                            error_cycle));
        end
      end
      ar_waiting <= axi_arvalid && !axi_arready;
      aw_waiting <= axi_awvalid && !axi_awready;

      if (axi_rvalid && axi_rready && !error_now && error_cycle < 0
          && int'(axi_rid) < NUM_RD) begin
        ok_before_error[axi_rid]++;
      end
      if (error_now && error_cycle < 0) begin
        error_cycle = cycle;
      end

      // Outstanding reads and the bursts of every request
      if (axi_arvalid && axi_arready && int'(axi_arid) < NUM_RD) begin
        rd_issued_beats[axi_arid] += int'(axi_arlen) + 1;
        if (stream_first_cycle < 0) begin
          stream_first_cycle = cycle;
        end
      end
      if (axi_arvalid && axi_arready) begin
        rd_open++;
        if (rd_open > rd_open_max) begin
          rd_open_max = rd_open;
        end
        if (split_check) begin
          if (ar_expect_q[axi_arid].size() == 0) begin
            tb_fail($sformatf("AR id %0d addr %h len %0d not expected", axi_arid, axi_araddr,
                              axi_arlen));
          end else begin
            burst_t expected;
            expected = ar_expect_q[axi_arid].pop_front();
            rd_bus_q[axi_arid].push_back(expected);
            if (rd_last_ctx_valid && expected.ctx != rd_last_ctx) begin
              ctx_switches++;
            end
            rd_last_ctx = expected.ctx;
            rd_last_ctx_valid = 1'b1;
            if (expected.addr != axi_araddr || expected.len != axi_arlen) begin
              tb_fail($sformatf("AR id %0d addr %h len %0d, expected addr %h len %0d", axi_arid,
                                axi_araddr, axi_arlen, expected.addr, expected.len));
            end
          end
        end
      end
      if (axi_rvalid && axi_rready && axi_rlast) begin
        rd_open--;
      end
      if (axi_rvalid && axi_rready && int'(axi_rid) < NUM_RD) begin
        rd_arrived_beats[axi_rid]++;
        stream_last_cycle = cycle;
      end

      // Outstanding writes, from the address to the response
      if (axi_awvalid && axi_awready) begin
        wr_open++;
        if (wr_open > wr_open_max) begin
          wr_open_max = wr_open;
        end
      end
      if (axi_bvalid && axi_bready) begin
        wr_open--;
      end

      if (axi_awvalid && axi_awready && int'(axi_awid) < NUM_WR) begin
        aw_len_q[int'(axi_awid)].push_back(int'(axi_awlen) + 1);
      end
      if (axi_bvalid && axi_bready && int'(axi_bid) < NUM_WR
          && aw_len_q[int'(axi_bid)].size() > 0) begin
        wr_answered_beats[int'(axi_bid)] += aw_len_q[int'(axi_bid)].pop_front();
      end
      if (dma_error) begin
        error_flag_seen = 1'b1;
      end
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (dma_error[ctx]) begin
          ctx_error_seen[ctx] = 1'b1;
        end
      end

      // Contexts of the bursts on the bus, from the requests that cut them
      if (axi_rvalid && axi_rready && int'(axi_rid) < NUM_RD && rd_bus_q[axi_rid].size() != 0) begin
        rd_ctx_arrived_beats[rd_bus_q[axi_rid][0].ctx]++;
        if (axi_rlast) begin
          void'(rd_bus_q[axi_rid].pop_front());
        end
      end
      if (axi_bvalid && axi_bready && int'(axi_bid) < NUM_WR
          && wr_bus_q[int'(axi_bid)].size() != 0) begin
        burst_t answered;
        answered = wr_bus_q[int'(axi_bid)].pop_front();
        wr_ctx_answered_beats[answered.ctx] += int'(answered.len) + 1;
      end

      if (axi_awvalid && axi_awready) begin
        if (aw_count > w_bursts_done) begin
          aw_overlap++;
        end
        aw_count++;
        if (split_check) begin
          if (int'(axi_awid) >= NUM_WR || aw_expect_q[int'(axi_awid)].size() == 0) begin
            tb_fail($sformatf("AW id %0d addr %h len %0d not expected", axi_awid, axi_awaddr,
                              axi_awlen));
          end else begin
            burst_t expected;
            expected = aw_expect_q[int'(axi_awid)].pop_front();
            wr_bus_q[int'(axi_awid)].push_back(expected);
            if (expected.addr != axi_awaddr || expected.len != axi_awlen) begin
              tb_fail($sformatf("AW id %0d addr %h len %0d, expected addr %h len %0d", axi_awid,
                                axi_awaddr, axi_awlen, expected.addr, expected.len));
            end
          end
        end
      end
      if (axi_wvalid && axi_wready && axi_wlast) begin
        w_bursts_done++;
      end
    end
  end

  // A read is issued only when its data has room. Errors, flushes and resets
  // drop beats unseen, so the check stops at the first of them in a test.
  always @(negedge clk) begin
    if (!rst_n || dma_error || job_flush) begin
      room_check = 1'b0;
    end
    if (room_check) begin
      for (int client = 0; client < NUM_RD; client++) begin
        int unsigned claimed;
        claimed = rd_issued_beats[client] - rd_delivered[client];
        if (claimed > rd_claim_max[client]) begin
          rd_claim_max[client] = claimed;
        end
        if (claimed > rx_depth) begin
          tb_fail($sformatf("read client %0d: %0d beats issued and not taken, FIFO of %0d",
                            client, claimed, rx_depth));
        end
      end
    end
    if (rst_n && sig_queue_count > queue_fill_max) begin
      queue_fill_max = sig_queue_count;
    end
  end

  // Idle flags never rise while an accepted transfer is unfinished
  always @(negedge clk) begin
    if (rst_n && idle_check) begin
      bit all_done;
      all_done = 1'b1;
      for (int client = 0; client < NUM_WR; client++) begin
        if (wr_accepted_beats[client] != wr_answered_beats[client]) begin
          all_done = 1'b0;
          if (wr_idle[client]) begin
            tb_fail($sformatf("write client %0d idle with %0d of %0d beats answered", client,
                              wr_answered_beats[client], wr_accepted_beats[client]));
          end
        end
      end
      for (int client = 0; client < NUM_RD; client++) begin
        if (rd_accepted_beats[client] != rd_arrived_beats[client]) begin
          all_done = 1'b0;
        end
      end
      if ((&dma_idle) && !all_done) begin
        tb_fail("block idle with accepted transfers unfinished");
      end
    end

    // Per context, once the bursts on the bus can be told apart
    if (rst_n && idle_check && ctx_idle_check && split_check) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        bit reads_open;
        bit writes_open;
        reads_open  = rd_ctx_accepted_beats[ctx] != rd_ctx_arrived_beats[ctx];
        writes_open = wr_ctx_accepted_beats[ctx] != wr_ctx_answered_beats[ctx];
        if (dma_idle[ctx] && (reads_open || writes_open)) begin
          tb_fail($sformatf("context %0d idle with %0d of %0d read and %0d of %0d write beats done",
                            ctx, rd_ctx_arrived_beats[ctx], rd_ctx_accepted_beats[ctx],
                            wr_ctx_answered_beats[ctx], wr_ctx_accepted_beats[ctx]));
        end
        if (ctx_wr_idle[ctx] && writes_open) begin
          tb_fail($sformatf("context %0d write idle with %0d of %0d write beats answered", ctx,
                            wr_ctx_answered_beats[ctx], wr_ctx_accepted_beats[ctx]));
        end
        if ((CONTEXTS > 1) && dma_idle[ctx] && !dma_idle[CONTEXTS-1-ctx]
            && (rd_ctx_accepted_beats[ctx] != 0)) begin
          ctx_idle_alone[ctx] = 1'b1;
        end
      end
    end
  end

  // Round-robin: an eligible burst waits for fewer grants than there are clients
  always @(posedge clk) begin
    if (rst_n) begin
      for (int client = 0; client < NUM_RD; client++) begin
        if (!rd_eligible[client] || rd_grant[client]) begin
          rd_wait_grants[client] = 0;
        end else if (rd_grant_any) begin
          rd_wait_grants[client]++;
          if (rd_wait_grants[client] >= NUM_RD) begin
            tb_fail($sformatf("read client %0d passed over %0d times", client,
                              rd_wait_grants[client]));
          end
        end
      end
      for (int client = 0; client < NUM_WR; client++) begin
        if (!wr_eligible[client] || wr_grant[client]) begin
          wr_wait_grants[client] = 0;
        end else if (wr_grant_any) begin
          wr_wait_grants[client]++;
          if (wr_wait_grants[client] >= NUM_WR) begin
            tb_fail($sformatf("write client %0d passed over %0d times", client,
                              wr_wait_grants[client]));
          end
        end
      end
    end
  end

  // Flushes that meet the last beat of a tracked read burst
  always @(posedge clk) begin
    if (rst_n && job_flush && (|rd_track_pop)) begin
      flush_pop_hits++;
    end
  end

  function automatic void restart_idle_check();
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      rd_ctx_accepted_beats[ctx] = 0;
      rd_ctx_arrived_beats[ctx] = 0;
      wr_ctx_accepted_beats[ctx] = 0;
      wr_ctx_answered_beats[ctx] = 0;
    end
    // Bursts expected of requests taken before a flush are stale
    for (int client = 0; client < NUM_RD; client++) begin
      rd_bus_q[client].delete();
      ar_expect_q[client].delete();
    end
    for (int client = 0; client < NUM_WR; client++) begin
      wr_bus_q[client].delete();
      aw_expect_q[client].delete();
    end
    ctx_idle_check = 1'b1;
    for (int client = 0; client < NUM_RD; client++) begin
      rd_accepted_beats[client] = 0;
      rd_arrived_beats[client] = 0;
      rd_wait_grants[client] = 0;
    end
    for (int client = 0; client < NUM_WR; client++) begin
      wr_accepted_beats[client] = 0;
      wr_answered_beats[client] = 0;
      aw_len_q[client].delete();
      wr_wait_grants[client] = 0;
    end
    idle_check = 1'b1;
  endfunction

  // Test steps
  task automatic clock(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    idle_check = 1'b0;
    rst_n = 1'b0;
    drop_read_state();
    drop_write_state();
    flush_request = '0;
    clear_request = '0;
    clock(cycles);
    @(negedge clk);
    rst_n = 1'b1;
    clock(2);
  endtask

  task automatic begin_test(string name);
    test_name = name;
    reset_dut(4);
    u_mem.clear_errors();
    u_mem.clear_counters();
    u_mem.set_stalls(0, 0, 0, 0, 0);
    u_mem.set_latency(2, 2, 1, 1);
    u_mem.interleave = 1'b0;
    u_mem.reorder = 1'b0;
    shadow.delete();
    req_pct = 100;
    rd_ready_pct = 100;
    wr_valid_pct = 100;
    split_check = 1'b1;
    rd_open_max = 0;
    wr_open_max = 0;
    error_cycle = -1;
    late_bursts = 0;
    aw_count = 0;
    w_bursts_done = 0;
    aw_overlap = 0;
    for (int client = 0; client < NUM_RD; client++) begin
      ok_before_error[client] = 0;
      rd_delivered[client] = 0;
      rd_issued_beats[client] = 0;
      rd_claim_max[client] = 0;
    end
    room_check = 1'b1;
    queue_fill_max = 0;
    stream_first_cycle = -1;
    stream_last_cycle = -1;
    clear_hold = 1'b0;
    late_check = 1'b1;
    error_flag_seen = 1'b0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      ctx_skip[ctx] = 1'b0;
      ctx_error_seen[ctx] = 1'b0;
      ctx_idle_alone[ctx] = 1'b0;
    end
    ctx_switches = 0;
    rd_last_ctx_valid = 1'b0;
    restart_idle_check();
    tb_errors = 0;
    failures_at_start = checker_failures();
    test_start_cycle = cycle;
  endtask

  task automatic end_test();
    int unsigned checker_count;
    longint unsigned read_beats;
    longint unsigned write_beats;
    read_beats = 0;
    write_beats = 0;
    for (int id = 0; id < (1 << AXI_ID_W); id++) begin
      read_beats += u_mem.rd_beats[id];
      write_beats += u_mem.wr_beats[id];
    end
    checker_count = checker_failures() - failures_at_start;
    if (tb_errors == 0 && checker_count == 0) begin
      tests_passed++;
      $display("PASS %s: %0d cycles, %0d read beats, %0d write beats", test_name,
               cycle - test_start_cycle, read_beats, write_beats);
    end else begin
      tests_failed++;
      $display("FAIL %s: %0d testbench errors, %0d checker failures", test_name, tb_errors,
               checker_count);
    end
  endtask

  // Waits for every client and the bus to finish, within a cycle budget
  task automatic wait_quiet(int budget);
    int waited;
    waited = 0;
    while (!(clients_done() && (&dma_idle) && (&wr_idle) && u_mem.pending_reads() == 0
             && u_mem.pending_writes() == 0)) begin
      if (waited == budget) begin
        tb_fail($sformatf("watchdog: not finished after %0d cycles", budget));
        return;
      end
      @(posedge clk);
      waited++;
    end
    @(negedge clk);

    // Every promised FIFO entry has been given back
    for (int client = 0; client < NUM_RD; client++) begin
      if (rx_room[client] != rx_depth) begin
        tb_fail($sformatf("read client %0d: %0d FIFO entries free when quiet, expected %0d",
                          client, rx_room[client], rx_depth));
      end
    end
  endtask

  task automatic wait_error(int budget);
    int waited;
    waited = 0;
    while (!dma_error) begin
      if (waited == budget) begin
        tb_fail($sformatf("watchdog: no error after %0d cycles", budget));
        return;
      end
      @(posedge clk);
      waited++;
    end
  endtask

  // Flush, then wait until the block is idle and the bus quiet
  task automatic flush_and_drain(int budget);
    int waited;
    @(negedge clk);
    idle_check = 1'b0;
    flush_request = '1;
    @(negedge clk);
    flush_request = '0;
    if (job_flush != '1) begin
      tb_fail("flush pulse not driven");
    end
    waited = 0;
    while (!((&dma_idle) && (&wr_idle) && u_mem.pending_reads() == 0
             && u_mem.pending_writes() == 0)) begin
      if (waited == budget) begin
        tb_fail($sformatf("watchdog: no drain after %0d cycles", budget));
        return;
      end
      @(negedge clk);
      waited++;
    end
    clock(40);
    @(negedge clk);
    for (int client = 0; client < NUM_RD; client++) begin
      if (rd_data_valid[client]) begin
        tb_fail($sformatf("read client %0d still offers data after the flush", client));
      end
    end
  endtask

  task automatic clear_error();
    @(negedge clk);
    clear_request = '1;
    @(negedge clk);
    clear_request = '0;
    clock(2);
    @(negedge clk);
    if (dma_error) begin
      tb_fail("error flag still set after the clear");
    end
    error_cycle = -1;
  endtask

  function automatic void check_memory();
    foreach (shadow[beat_addr]) begin
      data_t seen;
      seen = u_mem.read_beat(beat_addr);
      if (seen !== shadow[beat_addr]) begin
        tb_fail($sformatf("memory at %h is %h, expected %h", beat_addr, seen, shadow[beat_addr]));
      end
    end
  endfunction

  function automatic void check_splits_done();
    for (int client = 0; client < NUM_RD; client++) begin
      if (ar_expect_q[client].size() != 0) begin
        tb_fail($sformatf("read client %0d: %0d bursts never issued", client,
                          ar_expect_q[client].size()));
      end
    end
    for (int client = 0; client < NUM_WR; client++) begin
      if (aw_expect_q[client].size() != 0) begin
        tb_fail($sformatf("write client %0d: %0d bursts never issued", client,
                          aw_expect_q[client].size()));
      end
    end
  endfunction

  function automatic addr_t random_addr(addr_t base, int span_beats);
    return base + addr_t'($urandom_range(span_beats - 1, 0) * BEAT_BYTES);
  endfunction

  // Mixed random traffic on every client
  task automatic queue_mixed(int requests, int max_beats, bit reads, bit writes);
    for (int index = 0; index < requests; index++) begin
      if (reads) begin
        for (int client = 0; client < NUM_RD; client++) begin
          queue_read(client, random_addr(RD_REGION + addr_t'(client) * CLIENT_STRIDE, 8192),
                     $urandom_range(max_beats, 1));
        end
      end
      if (writes) begin
        for (int client = 0; client < NUM_WR; client++) begin
          queue_write(client, random_addr(WR_REGION + addr_t'(client) * CLIENT_STRIDE, 8192),
                      $urandom_range(max_beats, 1));
        end
      end
    end
  endtask


  // Traffic of both contexts on every client, each request of a random
  // context, in its context's own address range
  task automatic queue_two_contexts(int requests, int max_beats, bit reads, bit writes);
    for (int index = 0; index < requests; index++) begin
      if (reads) begin
        for (int client = 0; client < NUM_RD; client++) begin
          ctx_t ctx;
          ctx = ctx_t'($urandom_range(CONTEXTS - 1, 0));
          queue_read(client, random_addr(RD_REGION + addr_t'(client) * CLIENT_STRIDE
                                         + addr_t'(ctx) * CTX_STRIDE, CTX_SPAN_BEATS),
                     $urandom_range(max_beats, 1), ctx);
        end
      end
      if (writes) begin
        for (int client = 0; client < NUM_WR; client++) begin
          ctx_t ctx;
          ctx = ctx_t'($urandom_range(CONTEXTS - 1, 0));
          queue_write(client, random_addr(WR_REGION + addr_t'(client) * CLIENT_STRIDE
                                          + addr_t'(ctx) * CTX_STRIDE, CTX_SPAN_BEATS),
                      $urandom_range(max_beats, 1), ctx);
        end
      end
    end
  endtask

  // Writes of a failed or flushed context may or may not have landed
  function automatic void forget_context_writes(ctx_t ctx);
    addr_t keys[$];
    foreach (shadow[beat_addr]) begin
      addr_t offset;
      offset = (beat_addr - WR_REGION) % CLIENT_STRIDE;
      if (offset >= addr_t'(ctx) * CTX_STRIDE && offset < (addr_t'(ctx) + 1) * CTX_STRIDE) begin
        keys.push_back(beat_addr);
      end
    end
    foreach (keys[index]) begin
      shadow.delete(keys[index]);
    end
  endfunction

  // A one-cycle flush of the given contexts, as job control raises it
  task automatic flush_contexts(logic [CONTEXTS-1:0] contexts);
    @(negedge clk);
    flush_request = contexts;
    @(negedge clk);
    flush_request = '0;
    if (job_flush != contexts) begin
      tb_fail("flush pulse not driven");
    end
  endtask

  task automatic wait_context_idle(ctx_t ctx, int budget);
    int waited;
    waited = 0;
    while (!dma_idle[ctx]) begin
      if (waited == budget) begin
        tb_fail($sformatf("watchdog: context %0d not idle after %0d cycles", ctx, budget));
        return;
      end
      @(negedge clk);
      waited++;
    end
  endtask

  // Transfers of both contexts interleaved on every client and on the bus
  task automatic test_two_contexts_interleaved();
    begin_test("two_contexts_interleaved");
    u_mem.interleave = 1'b1;
    u_mem.reorder = 1'b1;
    u_mem.set_latency(1, 30, 1, 30);
    u_mem.set_stalls(20, 20, 20, 30, 20);
    req_pct = 60;
    rd_ready_pct = 70;
    wr_valid_pct = 80;
    queue_two_contexts(25, 60, 1'b1, 1'b1);
    wait_quiet(200000);
    check_splits_done();
    check_memory();
    $display("two_contexts_interleaved: %0d read bursts on the bus followed one of the other context",
             ctx_switches);
    if (ctx_switches < 10) begin
      tb_fail("the contexts' read bursts were hardly interleaved");
    end
    if (dma_error != '0 || cpl_error) begin
      tb_fail("error flag set without an error response");
    end
    end_test();
  endtask

  // An error response fails only the context of its burst. Job control
  // flushes that context; the other one finishes every transfer.
  task automatic test_context_error(bit write, int client, int burst);
    ctx_t failed;
    ctx_t other;
    begin_test($sformatf("context_error_%s_client%0d", write ? "write" : "read", client));
    split_check = 1'b0;
    late_check = 1'b0;
    u_mem.interleave = 1'b1;
    u_mem.reorder = 1'b1;
    u_mem.set_latency(1, 20, 1, 20);
    u_mem.set_stalls(10, 20, 10, 10, 10);
    rd_ready_pct = 70;
    if (write) begin
      u_mem.fail_write_burst(client, burst, AXI_RESP_SLVERR);
    end else begin
      u_mem.fail_read_burst(client, burst, AXI_RESP_DECERR);
    end
    queue_two_contexts(14, 50, 1'b1, 1'b1);
    wait_error(20000);
    @(negedge clk);
    if (!$onehot(dma_error)) begin
      tb_fail($sformatf("error flags %b after one error response", dma_error));
    end
    failed = (dma_error[0]) ? ctx_t'(0) : ctx_t'(1);
    other  = (CONTEXTS > 1) ? ~failed : failed;
    ctx_skip[failed] = 1'b1;
    if (cpl_error != (write && client == WR_COMPLETION)) begin
      tb_fail($sformatf("completion error flag %0d", cpl_error));
    end
    clock(20);
    idle_check = 1'b0;

    // A completion-write error stops both contexts, so job control flushes
    // both; any other error only its own
    if (!cpl_error) begin
      flush_contexts(CONTEXTS'(1) << failed);
      wait_context_idle(failed, 20000);
      forget_context_writes(failed);
      wait_quiet(200000);
      check_memory();
      if (ctx_error_seen[other]) begin
        tb_fail($sformatf("context %0d failed by the error of context %0d", other, failed));
      end
    end else begin
      flush_and_drain(20000);
    end
    if (!dma_error[failed]) begin
      tb_fail("error flag lost before the clear");
    end
    clear_error();
    ctx_skip[failed] = 1'b0;
    restart_idle_check();
    u_mem.clear_errors();
    shadow.delete();
    split_check = 1'b1;
    queue_two_contexts(4, 40, 1'b1, 1'b1);
    wait_quiet(60000);
    check_splits_done();
    check_memory();
    end_test();
  endtask

  // A flush of one context mid-traffic leaves the other's transfers whole
  task automatic test_context_flush(ctx_t flushed, int delay);
    ctx_t other;
    bit   other_busy;
    begin_test($sformatf("context_flush_%0d_at_%0d", flushed, delay));
    other = (CONTEXTS > 1) ? ~flushed : flushed;
    split_check = 1'b0;
    u_mem.interleave = 1'b1;
    u_mem.reorder = 1'b1;
    u_mem.set_latency(5, 40, 1, 30);
    u_mem.set_stalls(20, 30, 20, 30, 20);
    rd_ready_pct = 30;
    wr_valid_pct = 70;
    queue_two_contexts(16, 70, 1'b1, 1'b1);
    clock(delay);
    idle_check = 1'b0;
    flush_contexts(CONTEXTS'(1) << flushed);
    wait_context_idle(flushed, 20000);
    other_busy = !dma_idle[other];
    forget_context_writes(flushed);
    rd_ready_pct = 80;
    wait_quiet(200000);
    check_memory();
    if (dma_error != '0) begin
      tb_fail("error flag set by a flush");
    end
    $display("context_flush_%0d_at_%0d: context %0d %s when the flushed context went idle",
             flushed, delay, other, other_busy ? "still busy" : "already idle");
    if (!other_busy) begin
      tb_fail("the other context had finished before the flushed one drained");
    end
    restart_idle_check();
    shadow.delete();
    split_check = 1'b1;
    queue_two_contexts(4, 40, 1'b1, 1'b1);
    wait_quiet(60000);
    check_splits_done();
    check_memory();
    end_test();
  endtask

  // Idle of each context: a few short transfers of one context beside a
  // long slow stream of the other
  task automatic test_context_idle();
    begin_test("context_idle");
    u_mem.set_latency(2, 20, 2, 20);
    rd_ready_pct = 30;
    for (int index = 0; index < 8; index++) begin
      queue_read(RD_SIG, RD_REGION + CLIENT_STRIDE + CTX_STRIDE + addr_t'(index * 1024), 64,
                 ctx_t'(1));
      queue_write(WR_RESULT, WR_REGION + CTX_STRIDE + addr_t'(index * 1024), 32, ctx_t'(1));
    end
    queue_read(RD_DESC, RD_REGION, 4, ctx_t'(0));
    queue_read(RD_SY, RD_REGION + 2 * CLIENT_STRIDE, 8, ctx_t'(0));
    queue_write(WR_COMPLETION, WR_REGION + CLIENT_STRIDE, 1, ctx_t'(0));
    wait_quiet(100000);
    check_splits_done();
    check_memory();
    if (!ctx_idle_alone[0]) begin
      tb_fail("context 0 never idle while context 1 was busy");
    end
    end_test();
  endtask

  // Tests
  task automatic test_read_basic();
    begin_test("read_basic");
    queue_read(RD_DESC, RD_REGION, 4);
    queue_read(RD_SIG, RD_REGION + CLIENT_STRIDE, 64);
    queue_read(RD_SY, RD_REGION + 2 * CLIENT_STRIDE + 32'h30, 7);
    queue_read(RD_SY, RD_REGION + 2 * CLIENT_STRIDE + 32'h400, 1);
    wait_quiet(2000);
    check_splits_done();
    end_test();
  endtask

  task automatic test_read_outstanding();
    int three_clients;
    int one_client;
    begin_test("read_outstanding");
    u_mem.set_latency(60, 80, 1, 1);
    for (int index = 0; index < 4; index++) begin
      for (int client = 0; client < NUM_RD; client++) begin
        queue_read(client, RD_REGION + addr_t'(client) * CLIENT_STRIDE + addr_t'(index * 1024), 64);
      end
    end
    wait_quiet(20000);
    three_clients = rd_open_max;
    rd_open_max = 0;
    for (int index = 0; index < 40; index++) begin
      queue_read(RD_SIG, RD_REGION + CLIENT_STRIDE + addr_t'(index * 64), 4);
    end
    wait_quiet(20000);
    one_client = rd_open_max;
    $display("read_outstanding: at most %0d bursts outstanding with three clients of 64-beat requests, %0d with one client of 4-beat requests",
             three_clients, one_client);
    if (three_clients < 4 || one_client < 4) begin
      tb_fail("fewer than four read bursts outstanding");
    end
    if (three_clients > int'(RD_OUTSTANDING_MAX) || one_client > int'(RD_OUTSTANDING_MAX)) begin
      tb_fail("more read bursts outstanding than allowed");
    end
    check_splits_done();
    end_test();
  endtask

  // One client streams at a long memory latency, so its receive FIFO is what
  // holds bursts back. It must keep as many 16-beat bursts in flight as the
  // FIFO holds, and fill its burst queue while it waits for room.
  task automatic test_read_one_client_latency();
    int unsigned latency;
    int unsigned fifo_bursts;
    int unsigned beats;
    longint      span;
    real         rate;
    real         rate_max;
    begin_test("read_one_client_latency");
    latency = LONG_LATENCY;
    void'($value$plusargs("read_latency=%d", latency));
    u_mem.set_latency(latency, latency, 1, 1);
    for (int index = 0; index < int'(STREAM_REQUESTS); index++) begin
      queue_read(RD_SIG, RD_REGION + CLIENT_STRIDE + addr_t'(index * STREAM_REQUEST_BEATS * BEAT_BYTES),
                 STREAM_REQUEST_BEATS);
    end
    wait_quiet(int'(STREAM_REQUESTS * STREAM_REQUEST_BEATS * (latency + BURST_MAX)));
    check_splits_done();

    // Each burst holds its room for at least the latency, which bounds the rate
    fifo_bursts = rx_depth / BURST_MAX;
    beats = STREAM_REQUESTS * STREAM_REQUEST_BEATS;
    span = stream_last_cycle - stream_first_cycle + 1;
    rate = real'(beats) / real'(span);
    rate_max = real'(rx_depth) / real'(latency);
    $display("read_one_client_latency: latency %0d cycles, burst queue %0d, FIFO %0d beats: %0d bursts in flight at most, %0d beats issued and not taken at most, queue filled to %0d, %0d beats in %0d cycles, %0.3f beats per cycle",
             latency, queue_depth, rx_depth, rd_open_max, rd_claim_max[RD_SIG], queue_fill_max,
             beats, span, rate);
    if (rd_open_max != int'(fifo_bursts)) begin
      tb_fail($sformatf("%0d bursts in flight at most, expected the %0d the FIFO holds",
                        rd_open_max, fifo_bursts));
    end
    if (queue_fill_max != queue_depth) begin
      tb_fail($sformatf("burst queue filled to %0d of %0d", queue_fill_max, queue_depth));
    end
    if (rate > rate_max) begin
      tb_fail($sformatf("%0.3f beats per cycle, above the %0.3f that the FIFO allows", rate,
                        rate_max));
    end
    end_test();
  endtask

  // Slow write responses, so the write limit is what holds bursts back
  task automatic test_write_outstanding();
    begin_test("write_outstanding");
    u_mem.set_latency(1, 1, 300, 400);
    for (int index = 0; index < 4; index++) begin
      for (int client = 0; client < NUM_WR; client++) begin
        queue_write(client, WR_REGION + addr_t'(client) * CLIENT_STRIDE + addr_t'(index * 1024), 64);
      end
    end
    wait_quiet(40000);
    $display("write_outstanding: at most %0d bursts outstanding with two clients of 64-beat requests",
             wr_open_max);
    if (wr_open_max < 4) begin
      tb_fail("fewer than four write bursts outstanding");
    end
    if (wr_open_max > int'(WR_OUTSTANDING_MAX)) begin
      tb_fail("more write bursts outstanding than allowed");
    end
    if (wr_open != 0) begin
      tb_fail($sformatf("%0d write bursts still open when quiet", wr_open));
    end
    check_splits_done();
    check_memory();
    end_test();
  endtask

  task automatic test_read_interleave();
    begin_test("read_interleave");
    u_mem.interleave = 1'b1;
    u_mem.reorder = 1'b1;
    u_mem.set_latency(1, 40, 1, 1);
    u_mem.set_stalls(20, 20, 0, 0, 0);
    rd_ready_pct = 70;
    queue_mixed(30, 100, 1'b1, 1'b0);
    wait_quiet(60000);
    check_splits_done();
    end_test();
  endtask

  // Clients that take data slowly: bursts wait for FIFO room, RREADY stays high
  task automatic test_read_slow_consumer();
    begin_test("read_slow_consumer");
    u_mem.interleave = 1'b1;
    u_mem.set_latency(1, 3, 1, 1);
    rd_ready_pct = 8;
    queue_mixed(4, 64, 1'b1, 1'b0);
    wait_quiet(100000);
    check_splits_done();
    end_test();
  endtask

  // Start addresses walk across a 4 KB boundary, lengths 1 to 40 beats
  task automatic test_read_4k_walk();
    int request_count;
    begin_test("read_4k_walk");
    u_mem.interleave = 1'b1;
    u_mem.reorder = 1'b1;
    u_mem.set_latency(1, 12, 1, 1);
    request_count = 0;
    for (int offset = 0; offset <= int'(WALK_MAX_BEATS) + 1; offset++) begin
      for (int beats = 1; beats <= int'(WALK_MAX_BEATS); beats++) begin
        int client;
        addr_t start;
        client = request_count % NUM_RD;
        start = RD_REGION + addr_t'(client) * CLIENT_STRIDE + 32'h1000
                - addr_t'(offset * BEAT_BYTES);
        queue_read(client, start, beats);
        request_count++;
      end
    end
    wait_quiet(400000);
    check_splits_done();
    $display("read_4k_walk: %0d requests", request_count);
    end_test();
  endtask

  task automatic test_write_4k_walk();
    int request_count;
    begin_test("write_4k_walk");
    u_mem.reorder = 1'b1;
    u_mem.set_latency(1, 1, 1, 20);
    request_count = 0;
    for (int offset = 0; offset <= int'(WALK_MAX_BEATS) + 1; offset++) begin
      for (int beats = 1; beats <= int'(WALK_MAX_BEATS); beats++) begin
        int client;
        addr_t start;
        client = request_count % NUM_WR;
        start = WR_REGION + addr_t'(client) * CLIENT_STRIDE + 32'h1000
                - addr_t'(offset * BEAT_BYTES);
        queue_write(client, start, beats);
        request_count++;
      end
    end
    wait_quiet(400000);
    check_splits_done();
    check_memory();
    $display("write_4k_walk: %0d requests", request_count);
    end_test();
  endtask

  task automatic test_write_basic();
    begin_test("write_basic");
    queue_write(WR_RESULT, WR_REGION, 1);
    queue_write(WR_RESULT, WR_REGION + 32'h100, 48);
    queue_write(WR_COMPLETION, WR_REGION + CLIENT_STRIDE, 1);
    queue_write(WR_COMPLETION, WR_REGION + CLIENT_STRIDE + 32'hff0, 3);
    wait_quiet(4000);
    check_splits_done();
    check_memory();
    end_test();
  endtask

  task automatic test_backpressure();
    begin_test("backpressure");
    u_mem.interleave = 1'b1;
    u_mem.reorder = 1'b1;
    u_mem.set_latency(1, 30, 1, 30);
    u_mem.set_stalls(40, 40, 40, 60, 40);
    req_pct = 30;
    rd_ready_pct = 40;
    wr_valid_pct = 60;
    queue_mixed(25, 70, 1'b1, 1'b1);
    wait_quiet(200000);
    check_splits_done();
    check_memory();
    $display("backpressure: %0d of %0d write addresses issued before the previous burst's data ended",
             aw_overlap, aw_count);
    if (aw_overlap == 0) begin
      tb_fail("every write address waited for the data of the burst before it");
    end
    end_test();
  endtask

  task automatic test_read_error(int client);
    begin_test($sformatf("read_error_client%0d", client));
    split_check = 1'b0;
    u_mem.interleave = 1'b1;
    u_mem.reorder = 1'b1;
    u_mem.set_latency(1, 20, 1, 10);
    u_mem.set_stalls(10, 20, 10, 10, 10);
    rd_ready_pct = 60;
    u_mem.fail_read_burst(client, 5, (client == RD_SY) ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
    queue_mixed(12, 60, 1'b1, 1'b1);
    wait_error(20000);
    clock(300);
    rd_ready_pct = 100;
    clock(100);
    for (int other = 0; other < NUM_RD; other++) begin
      if (rd_delivered[other] != ok_before_error[other]) begin
        tb_fail($sformatf("read client %0d: %0d beats delivered, %0d good beats arrived before the error",
                          other, rd_delivered[other], ok_before_error[other]));
      end
    end
    flush_and_drain(20000);
    if (!dma_error) begin
      tb_fail("error flag lost before the clear");
    end
    clear_error();
    restart_idle_check();
    u_mem.clear_errors();
    shadow.delete();
    queue_mixed(4, 40, 1'b1, 1'b1);
    wait_quiet(60000);
    check_memory();
    end_test();
  endtask

  task automatic test_write_error(int client);
    begin_test($sformatf("write_error_client%0d", client));
    split_check = 1'b0;
    u_mem.reorder = 1'b1;
    u_mem.set_latency(1, 20, 1, 20);
    u_mem.set_stalls(10, 10, 20, 20, 20);
    u_mem.fail_write_burst(client, (client == WR_COMPLETION) ? 1 : 4, AXI_RESP_SLVERR);
    queue_mixed(10, 50, 1'b1, 1'b1);
    wait_error(20000);
    clock(200);
    flush_and_drain(20000);
    if (!dma_error) begin
      tb_fail("error flag lost before the clear");
    end
    clear_error();
    restart_idle_check();
    u_mem.clear_errors();
    shadow.delete();
    for (int other = 0; other < NUM_RD; other++) begin
      rd_expect_q[other].delete();
    end
    queue_mixed(4, 40, 1'b1, 1'b1);
    wait_quiet(60000);
    check_memory();
    end_test();
  endtask

  // Short requests on every client keep the arbiters granting nearly every
  // cycle, so the error response is likely to meet a grant
  task automatic test_error_busy(int variant);
    begin_test($sformatf("error_busy_%0d", variant));
    split_check = 1'b0;
    u_mem.interleave = 1'b1;
    u_mem.reorder = 1'b1;
    u_mem.set_latency(1, 6, 1, 6);
    if (variant % 2 == 0) begin
      u_mem.fail_read_burst(variant % NUM_RD, 10 + variant, AXI_RESP_SLVERR);
    end else begin
      u_mem.fail_write_burst(variant % NUM_WR, 10 + variant, AXI_RESP_SLVERR);
    end
    queue_mixed(40, 3, 1'b1, 1'b1);
    wait_error(20000);
    clock(100);
    flush_and_drain(20000);
    clear_error();
    restart_idle_check();
    u_mem.clear_errors();
    shadow.delete();
    queue_mixed(4, 20, 1'b1, 1'b1);
    wait_quiet(60000);
    check_memory();
    end_test();
  endtask

  // An error response in a cycle with the clear still sets the flag, and
  // the rest of the failing burst is dropped although the flag is clear again
  task automatic test_error_meets_clear();
    int waited;
    begin_test("error_meets_clear");
    split_check = 1'b0;
    late_check = 1'b0;
    clear_hold = 1'b1;
    u_mem.fail_read_burst(RD_SIG, 2, AXI_RESP_SLVERR);
    queue_read(RD_SIG, RD_REGION + CLIENT_STRIDE, 48);
    waited = 0;
    while (!error_flag_seen && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!error_flag_seen) begin
      tb_fail("error flag never rose while the clear was held");
    end
    clock(100);
    clear_hold = 1'b0;
    if (rd_delivered[RD_SIG] != 32 || ok_before_error[RD_SIG] != 32) begin
      tb_fail($sformatf("%0d beats delivered and %0d good beats seen, expected 32 and 32",
                        rd_delivered[RD_SIG], ok_before_error[RD_SIG]));
    end
    flush_and_drain(20000);
    restart_idle_check();
    queue_mixed(2, 40, 1'b1, 1'b1);
    wait_quiet(60000);
    end_test();
  endtask

  task automatic test_flush(string name, bit reads, bit writes, int delay);
    begin_test(name);
    split_check = 1'b0;
    u_mem.interleave = 1'b1;
    u_mem.reorder = 1'b1;
    u_mem.set_latency(5, 40, 1, 30);
    u_mem.set_stalls(20, 30, 20, 30, 20);
    rd_ready_pct = 20;
    wr_valid_pct = 70;
    queue_mixed(12, 80, reads, writes);
    clock(delay);
    flush_and_drain(20000);
    if (dma_error) begin
      tb_fail("error flag set by a flush");
    end
    restart_idle_check();
    shadow.delete();
    rd_ready_pct = 80;
    queue_mixed(4, 40, 1'b1, 1'b1);
    wait_quiet(60000);
    check_memory();
    end_test();
  endtask

  // A flush in the cycle a burst's last beat leaves the tracking FIFO must
  // still drop exactly the bursts left in flight. We sweep the flush across a
  // read stream and check that fresh reads after each flush arrive whole.
  task automatic test_flush_on_pop();
    int unsigned fresh_beats[NUM_RD];
    int          failed_offset;
    begin_test("flush_on_pop");
    u_mem.interleave = 1'b1;
    u_mem.set_latency(2, 12, 1, 1);
    flush_pop_hits = 0;
    failed_offset = -1;
    for (int offset = 0; offset <= int'(FLUSH_OFFSET_MAX); offset++) begin
      addr_t stream_base;
      addr_t fresh_base;

      // Stream to be cut short
      split_check = 1'b0;
      for (int client = 0; client < NUM_RD; client++) begin
        stream_base = RD_REGION + addr_t'(client) * CLIENT_STRIDE + addr_t'(offset) * 32'h1000;
        for (int index = 0; index < 10; index++) begin
          queue_read(client, stream_base + addr_t'(index) * 32'h100, $urandom_range(12, 1));
        end
      end
      clock(offset);
      flush_and_drain(5000);

      // Fresh reads from addresses the stream never touched
      restart_idle_check();
      split_check = 1'b1;
      for (int client = 0; client < NUM_RD; client++) begin
        fresh_base = RD_REGION + addr_t'(client) * CLIENT_STRIDE + 32'h8_0000
                     + addr_t'(offset) * 32'h1000;
        rd_delivered[client] = 0;
        fresh_beats[client] = 0;
        for (int index = 0; index < 2; index++) begin
          int beats;
          beats = $urandom_range(24, 1);
          queue_read(client, fresh_base + addr_t'(index) * 32'h200, beats);
          fresh_beats[client] += beats;
        end
      end
      wait_quiet(5000);
      check_splits_done();
      for (int client = 0; client < NUM_RD; client++) begin
        if (rd_delivered[client] != fresh_beats[client]) begin
          tb_fail($sformatf("flush at offset %0d: read client %0d got %0d fresh beats, expected %0d",
                            offset, client, rd_delivered[client], fresh_beats[client]));
        end
      end
      if (tb_errors != 0) begin
        failed_offset = offset;
        break;
      end
    end
    $display("flush_on_pop: %0d of %0d flushes met the last beat of a tracked burst",
             flush_pop_hits, FLUSH_OFFSET_MAX + 1);
    if (failed_offset >= 0) begin
      $display("flush_on_pop: sweep stopped at offset %0d", failed_offset);
    end
    if (flush_pop_hits == 0) begin
      tb_fail("no flush met the last beat of a tracked burst");
    end
    end_test();
  endtask

  // Reads requested in the cycle after a flush must wait until the drain has
  // emptied the receive FIFOs, or the drain would take their data unseen
  task automatic test_flush_then_read();
    int unsigned fresh_beats[NUM_RD];
    begin_test("flush_then_read");
    split_check = 1'b0;
    u_mem.set_latency(1, 1, 1, 1);
    rd_ready_pct = 0;
    for (int client = 0; client < NUM_RD; client++) begin
      queue_read(client, RD_REGION + addr_t'(client) * CLIENT_STRIDE, 64);
    end
    clock(200);

    // Every granted burst must have arrived, or its late beats would count
    // against the fresh requests below. Four clients fill the deep FIFOs
    // later than three did.
    for (int waited = 0; waited < 2000; waited++) begin
      if ((deep ? dut_deep.u_rd.outstanding_q : dut.u_rd.outstanding_q) == '0) begin
        break;
      end
      @(negedge clk);
    end
    for (int client = 0; client < NUM_RD; client++) begin
      if (rx_room[client] != 0) begin
        tb_fail($sformatf("read client %0d: FIFO not full before the flush", client));
      end
    end

    @(negedge clk);
    idle_check = 1'b0;
    flush_request = '1;
    @(negedge clk);
    flush_request = '0;
    rd_ready_pct = 100;
    restart_idle_check();
    for (int client = 0; client < NUM_RD; client++) begin
      rd_delivered[client] = 0;
      fresh_beats[client] = 48;
      queue_read(client, RD_REGION + addr_t'(client) * CLIENT_STRIDE + 32'h4_0000, 48);
    end
    wait_quiet(5000);
    for (int client = 0; client < NUM_RD; client++) begin
      if (rd_delivered[client] != fresh_beats[client]) begin
        tb_fail($sformatf("read client %0d got %0d beats after the flush, expected %0d", client,
                          rd_delivered[client], fresh_beats[client]));
      end
    end
    end_test();
  endtask

  task automatic test_reset_mid_traffic(int delay);
    begin_test($sformatf("reset_mid_traffic_%0d", delay));
    split_check = 1'b0;
    u_mem.interleave = 1'b1;
    u_mem.reorder = 1'b1;
    u_mem.set_latency(1, 30, 1, 30);
    u_mem.set_stalls(20, 20, 20, 20, 20);
    rd_ready_pct = 50;
    queue_mixed(10, 60, 1'b1, 1'b1);
    clock(delay);
    reset_dut(5);
    if (dma_error || !(&dma_idle) || !(&wr_idle) || !(&ctx_wr_idle) || cpl_error) begin
      tb_fail("block not idle and clean after reset");
    end
    restart_idle_check();
    shadow.delete();
    split_check = 1'b1;
    queue_mixed(4, 40, 1'b1, 1'b1);
    wait_quiet(60000);
    check_splits_done();
    check_memory();
    end_test();
  endtask

  initial begin
    tests_passed = 0;
    tests_failed = 0;
    flush_request = '0;
    clear_request = '0;
    error_cycle = -1;
    test_name = "reset";
    deep = $test$plusargs("deep") != 0;
    dut_select = deep ? 1 : 0;
    $display("tb_axi_dma: %s build, burst queue of %0d, receive FIFO of %0d beats",
             deep ? "deep" : "shipped", deep ? DEEP_QUEUE_DEPTH : dut.BURST_QUEUE_DEPTH,
             deep ? DEEP_RX_BURSTS * BURST_MAX : dut.u_rd.RX_DEPTH);

    if (!$test$plusargs("contexts_only")) begin
      test_read_basic();
      test_write_basic();
      test_read_outstanding();
      test_read_one_client_latency();
      test_write_outstanding();
      test_read_interleave();
      test_read_slow_consumer();
      test_read_4k_walk();
      test_write_4k_walk();
      test_backpressure();
      for (int client = 0; client < NUM_RD; client++) begin
        test_read_error(client);
      end
      for (int client = 0; client < NUM_WR; client++) begin
        test_write_error(client);
      end
      for (int variant = 0; variant < 6; variant++) begin
        test_error_busy(variant);
      end
      test_error_meets_clear();
      test_flush("flush_reads", 1'b1, 1'b0, 150);
      test_flush("flush_writes", 1'b0, 1'b1, 150);
      test_flush("flush_mixed_early", 1'b1, 1'b1, 20);
      test_flush("flush_mixed_late", 1'b1, 1'b1, 600);
      test_flush_on_pop();
      test_flush_then_read();
      test_reset_mid_traffic(37);
      test_reset_mid_traffic(400);
    end

    // Two contexts
    if (CONTEXTS > 1) begin
      test_two_contexts_interleaved();
      test_context_idle();
      for (int client = 0; client < NUM_RD; client++) begin
        test_context_error(1'b0, client, 4 + client);
      end
      for (int client = 0; client < NUM_WR; client++) begin
        test_context_error(1'b1, client, (client == WR_COMPLETION) ? 2 : 3);
      end
      test_context_flush(ctx_t'(0), 60);
      test_context_flush(ctx_t'(1), 60);
      test_context_flush(ctx_t'(0), 400);
      test_context_flush(ctx_t'(1), 900);
    end else begin
      $display("tb_axi_dma: one context in this build, the two-context tests do not apply");
    end

    // Summary ahead of the error, which stops some simulators at once
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $error("%0d DMA unit tests failed", tests_failed);
    end
    $finish;
  end

endmodule

bind dmn_fifo dmn_fifo_checker #(
  .DEPTH (DEPTH),
  .WIDTH (WIDTH)
) u_fifo_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .push      (push),
  .push_data (push_data),
  .full      (full),
  .pop       (pop),
  .pop_data  (pop_data),
  .empty     (empty),
  .count     (count)
);
