// Formal harness of the AXI4 master's top level: the sticky bus error that
// job control reads, and no grant once an error response is seen
module dmn_axi_dma_formal
  import dmn_pkg::*;
(
  input logic                           clk,
  input logic                           rst_n,
  input logic [NUM_RD-1:0]              rd_req_valid,
  input logic [NUM_RD-1:0][ADDR_W-1:0]  rd_req_addr,
  input logic [NUM_RD-1:0][BEATS_W-1:0] rd_req_beats,
  input logic [NUM_RD-1:0]              rd_data_ready,
  input logic [NUM_WR-1:0]              wr_req_valid,
  input logic [NUM_WR-1:0][ADDR_W-1:0]  wr_req_addr,
  input logic [NUM_WR-1:0][BEATS_W-1:0] wr_req_beats,
  input logic [NUM_WR-1:0]              wr_data_valid,
  input logic [NUM_WR-1:0][DATA_W-1:0]  wr_data,
  input logic [NUM_WR-1:0][STRB_W-1:0]  wr_strb,
  input logic                           job_flush,
  input logic                           dma_error_clear,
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
  logic                          dma_error;
  logic                          dma_idle;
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

  dmn_axi_dma u_dma (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_req_valid    (rd_req_valid),
    .rd_req_ready    (rd_req_ready),
    .rd_req_addr     (rd_req_addr),
    .rd_req_beats    (rd_req_beats),
    .rd_data_valid   (rd_data_valid),
    .rd_data_ready   (rd_data_ready),
    .rd_data         (rd_data),
    .rd_data_last    (rd_data_last),
    .wr_req_valid    (wr_req_valid),
    .wr_req_ready    (wr_req_ready),
    .wr_req_addr     (wr_req_addr),
    .wr_req_beats    (wr_req_beats),
    .wr_data_valid   (wr_data_valid),
    .wr_data_ready   (wr_data_ready),
    .wr_data         (wr_data),
    .wr_strb         (wr_strb),
    .wr_idle         (wr_idle),
    .job_flush       (job_flush),
    .dma_error_clear (dma_error_clear),
    .dma_error       (dma_error),
    .dma_idle        (dma_idle),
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
  logic error_response;
  logic error_expected_q;
  logic ready_due_q;

  assign error_response = (axi_rvalid && axi_rready && axi_rresp[1])
                          || (axi_bvalid && axi_bready && axi_bresp[1]);

  // Raised by a response, held until job control clears it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_expected_q <= 1'b0;
      ready_due_q      <= 1'b0;
    end else begin
      error_expected_q <= error_response || (error_expected_q && !dma_error_clear);
      ready_due_q      <= 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (!rst_n) begin
      quiet_in_reset : assert (!axi_rready && !axi_bready && !dma_error);
    end else begin
      error_flag : assert (dma_error == error_expected_q);
      if (ready_due_q) begin
        ready_held : assert (axi_rready && axi_bready);
      end
      if (dma_error || job_flush) begin
        no_grant_on_error : assert (!u_dma.u_rd.grant_any && !u_dma.u_wr.grant_any);
      end
    end
  end

endmodule
