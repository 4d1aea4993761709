// Formal harness of the AXI4 master's top level: the sticky bus errors that
// job control reads, and no grant of a context's burst once an error
// response of that context is seen. With two contexts the proof shows that
// every error response raises a flag, that no flag rises without one, and
// that flags hold until cleared; which context a response belongs to is
// checked in simulation.
module dmn_axi_dma_formal
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = 2
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic [NUM_RD-1:0]              rd_req_valid,
  input logic [NUM_RD-1:0][ADDR_W-1:0]  rd_req_addr,
  input logic [NUM_RD-1:0][BEATS_W-1:0] rd_req_beats,
  input ctx_t [NUM_RD-1:0]              rd_req_ctx,
  input logic [NUM_RD-1:0]              rd_data_ready,
  input logic [NUM_WR-1:0]              wr_req_valid,
  input logic [NUM_WR-1:0][ADDR_W-1:0]  wr_req_addr,
  input logic [NUM_WR-1:0][BEATS_W-1:0] wr_req_beats,
  input ctx_t [NUM_WR-1:0]              wr_req_ctx,
  input logic [NUM_WR-1:0]              wr_data_valid,
  input logic [NUM_WR-1:0][DATA_W-1:0]  wr_data,
  input logic [NUM_WR-1:0][STRB_W-1:0]  wr_strb,
  input logic [CONTEXTS-1:0]            job_flush,
  input logic [CONTEXTS-1:0]            dma_error_clear,
  input logic                           axi_awready,
  input logic                           axi_wready,
  input logic [AXI_ID_W-1:0]            axi_bid,
  input logic [1:0]                     axi_bresp,
  input logic                           axi_bvalid,
  input logic                           axi_arready,
  input logic [AXI_ID_W-1:0]            axi_rid,
  input logic [DATA_W-1:0]              axi_rdata,
  input logic [1:0]                     axi_rresp,
  input logic                           axi_rlast,
  input logic                           axi_rvalid
);

  logic [NUM_RD-1:0]             rd_req_ready;
  logic [NUM_RD-1:0]             rd_data_valid;
  logic [NUM_RD-1:0][DATA_W-1:0] rd_data;
  logic [NUM_RD-1:0]             rd_data_last;
  logic [NUM_WR-1:0]             wr_req_ready;
  logic [NUM_WR-1:0]             wr_data_ready;
  logic [NUM_WR-1:0]             wr_idle;
  logic [CONTEXTS-1:0]           dma_error;
  logic                          cpl_error;
  logic [CONTEXTS-1:0]           dma_idle;
  logic [CONTEXTS-1:0]           ctx_wr_idle;
  logic [AXI_ID_W-1:0]           axi_awid;
  logic [ADDR_W-1:0]             axi_awaddr;
  logic [7:0]                    axi_awlen;
  logic [2:0]                    axi_awsize;
  logic [1:0]                    axi_awburst;
  logic [3:0]                    axi_awcache;
  logic [2:0]                    axi_awprot;
  logic                          axi_awvalid;
  logic [DATA_W-1:0]             axi_wdata;
  logic [STRB_W-1:0]             axi_wstrb;
  logic                          axi_wlast;
  logic                          axi_wvalid;
  logic                          axi_bready;
  logic [AXI_ID_W-1:0]           axi_arid;
  logic [ADDR_W-1:0]             axi_araddr;
  logic [7:0]                    axi_arlen;
  logic [2:0]                    axi_arsize;
  logic [1:0]                    axi_arburst;
  logic [3:0]                    axi_arcache;
  logic [2:0]                    axi_arprot;
  logic                          axi_arvalid;
  logic                          axi_rready;

  dmn_axi_dma #(
      .CONTEXTS (CONTEXTS)
  ) u_dma (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_req_valid    (rd_req_valid),
    .rd_req_ready    (rd_req_ready),
    .rd_req_addr     (rd_req_addr),
    .rd_req_beats    (rd_req_beats),
    .rd_req_ctx      (rd_req_ctx),
    .rd_data_valid   (rd_data_valid),
    .rd_data_ready   (rd_data_ready),
    .rd_data         (rd_data),
    .rd_data_last    (rd_data_last),
    .wr_req_valid    (wr_req_valid),
    .wr_req_ready    (wr_req_ready),
    .wr_req_addr     (wr_req_addr),
    .wr_req_beats    (wr_req_beats),
    .wr_req_ctx      (wr_req_ctx),
    .wr_data_valid   (wr_data_valid),
    .wr_data_ready   (wr_data_ready),
    .wr_data         (wr_data),
    .wr_strb         (wr_strb),
    .wr_idle         (wr_idle),
    .job_flush       (job_flush),
    .dma_error_clear (dma_error_clear),
    .dma_error       (dma_error),
    .cpl_error       (cpl_error),
    .dma_idle        (dma_idle),
    .ctx_wr_idle     (ctx_wr_idle),
    .axi_awid        (axi_awid),
    .axi_awaddr      (axi_awaddr),
    .axi_awlen       (axi_awlen),
    .axi_awsize      (axi_awsize),
    .axi_awburst     (axi_awburst),
    .axi_awcache     (axi_awcache),
    .axi_awprot      (axi_awprot),
    .axi_awvalid     (axi_awvalid),
    .axi_awready     (axi_awready),
    .axi_wdata       (axi_wdata),
    .axi_wstrb       (axi_wstrb),
    .axi_wlast       (axi_wlast),
    .axi_wvalid      (axi_wvalid),
    .axi_wready      (axi_wready),
    .axi_bid         (axi_bid),
    .axi_bresp       (axi_bresp),
    .axi_bvalid      (axi_bvalid),
    .axi_bready      (axi_bready),
    .axi_arid        (axi_arid),
    .axi_araddr      (axi_araddr),
    .axi_arlen       (axi_arlen),
    .axi_arsize      (axi_arsize),
    .axi_arburst     (axi_arburst),
    .axi_arcache     (axi_arcache),
    .axi_arprot      (axi_arprot),
    .axi_arvalid     (axi_arvalid),
    .axi_rready      (axi_rready),
    .axi_arready     (axi_arready),
    .axi_rid         (axi_rid),
    .axi_rdata       (axi_rdata),
    .axi_rresp       (axi_rresp),
    .axi_rlast       (axi_rlast),
    .axi_rvalid      (axi_rvalid)
  );

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // An error response is SLVERR or DECERR taken on R or B; EXOKAY is good
  logic                error_response;
  logic                cpl_response;
  logic                error_seen_q;
  logic                error_expected_q;
  logic                cpl_expected_q;
  logic [CONTEXTS-1:0] error_held_q;
  logic                ready_due_q;
  ctx_t                rd_grant_ctx;
  ctx_t                wr_grant_ctx;

  assign error_response = (axi_rvalid && axi_rready && axi_rresp[1])
                          || (axi_bvalid && axi_bready && axi_bresp[1]);
  assign cpl_response   = axi_bvalid && axi_bready && axi_bresp[1]
                          && (axi_bid == AXI_ID_W'(WR_COMPLETION));
  assign rd_grant_ctx   = u_dma.u_rd.burst_head_ctx[u_dma.u_rd.grant_index];
  assign wr_grant_ctx   = u_dma.u_wr.burst_head_ctx[u_dma.u_wr.grant_index];

  // Raised by a response, held until job control clears it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen_q     <= 1'b0;
      error_expected_q <= 1'b0;
      cpl_expected_q   <= 1'b0;
      error_held_q     <= '0;
      ready_due_q      <= 1'b0;
    end else begin
      error_seen_q     <= error_response;
      error_expected_q <= error_response || (error_expected_q && !dma_error_clear[0]);
      cpl_expected_q   <= cpl_response || (cpl_expected_q && !(|dma_error_clear));
      error_held_q     <= dma_error & ~dma_error_clear;
      ready_due_q      <= 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (!rst_n) begin
      quiet_in_reset : assert (!axi_rready && !axi_bready && (dma_error == '0) && !cpl_error);
    end else begin
      if (CONTEXTS == 1) begin
        error_flag : assert (dma_error[0] == error_expected_q);
      end
      error_raises_flag : assert (!error_seen_q || (dma_error != '0));
      cpl_error_flag : assert (cpl_error == cpl_expected_q);
      if (ready_due_q) begin
        ready_held : assert (axi_rready && axi_bready);
      end
      if (u_dma.u_rd.grant_any) begin
        no_read_grant_on_error : assert (!dma_error[rd_grant_ctx] && !job_flush[rd_grant_ctx]
                                         && !cpl_error);
      end
      if (u_dma.u_wr.grant_any) begin
        no_write_grant_on_error : assert (!dma_error[wr_grant_ctx] && !job_flush[wr_grant_ctx]
                                          && !cpl_error);
      end
    end
  end

  // Each context's flag holds until its clear and rises only on a response
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    always_comb begin
      if (rst_n) begin
        error_flag_held : assert (!error_held_q[ctx] || dma_error[ctx]);
        error_flag_cause : assert (!dma_error[ctx] || error_seen_q || error_held_q[ctx]);
      end
    end
  end : g_ctx

endmodule
