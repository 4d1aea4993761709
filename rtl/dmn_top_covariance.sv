// Covariance variant: the core with a Σ_y loader that fetches the triangle
module dmn_top_covariance
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 test_mode,
  output logic                 irq,

  // APB4 slave
  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  input  logic [APB_DATA_W-1:0] apb_pwdata,
  input  logic [3:0]            apb_pstrb,
  input  logic [2:0]            apb_pprot,
  output logic [APB_DATA_W-1:0] apb_prdata,
  output logic                  apb_pready,
  output logic                  apb_pslverr,

  // AXI4 master
  output logic [AXI_ID_W-1:0] axi_awid,
  output logic [ADDR_W-1:0]   axi_awaddr,
  output logic [7:0]          axi_awlen,
  output logic [2:0]          axi_awsize,
  output logic [1:0]          axi_awburst,
  output logic [3:0]          axi_awcache,
  output logic [2:0]          axi_awprot,
  output logic                axi_awvalid,
  input  logic                axi_awready,
  output logic [DATA_W-1:0]   axi_wdata,
  output logic [STRB_W-1:0]   axi_wstrb,
  output logic                axi_wlast,
  output logic                axi_wvalid,
  input  logic                axi_wready,
  input  logic [AXI_ID_W-1:0] axi_bid,
  input  logic [1:0]          axi_bresp,
  input  logic                axi_bvalid,
  output logic                axi_bready,
  output logic [AXI_ID_W-1:0] axi_arid,
  output logic [ADDR_W-1:0]   axi_araddr,
  output logic [7:0]          axi_arlen,
  output logic [2:0]          axi_arsize,
  output logic [1:0]          axi_arburst,
  output logic [3:0]          axi_arcache,
  output logic [2:0]          axi_arprot,
  output logic                axi_arvalid,
  input  logic                axi_arready,
  input  logic [AXI_ID_W-1:0] axi_rid,
  input  logic [DATA_W-1:0]   axi_rdata,
  input  logic [1:0]          axi_rresp,
  input  logic                axi_rlast,
  input  logic                axi_rvalid,
  output logic                axi_rready
);

  logic rst_n_sync;
  logic source_clk;
  logic loader_busy;

  job_params_t [CONTEXTS-1:0] ctx_params;
  logic [CONTEXTS-1:0] ctx_fill_start;
  logic [CONTEXTS-1:0] ctx_job_flush;
  logic [CONTEXTS-1:0] ctx_fill_done;
  logic [CONTEXTS-1:0] ctx_fill_saturated;
  logic        loader_req_valid;
  logic        loader_req_ready;
  logic [ADDR_W-1:0]  loader_req_addr;
  logic [BEATS_W-1:0] loader_req_beats;
  logic        loader_data_valid;
  logic        loader_data_ready;
  logic [DATA_W-1:0]  loader_data;
  logic        loader_data_last;
  logic        loader_sy_wr_valid;
  logic [WL_W-1:0]    loader_sy_wr_wordline;
  sy_line_t    loader_sy_wr_line;
  ctx_t        loader_req_ctx;
  ap_bank_t    loader_sy_wr_bank;

  // No stream in this variant
  /* verilator lint_off UNUSEDSIGNAL */
  logic        stream_enable_unused;
  logic [CONTEXTS-1:0] job_end_unused;
  logic        frame_push_unused;
  logic        frame_push_drop_unused;
  ctx_t        frame_push_ctx_unused;
  logic [AP_WORD_B_W-1:0] frame_push_count_unused;
  logic [CONTEXTS-1:0] banks_held_unused;
  logic        write_last_unused;
  logic        saturated_unused;
  logic        blocked_unused;
  logic        room_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  dmn_reset_sync u_reset_sync (
    .clk         (clk),
    .rst_n_async (rst_n),
    .rst_n_sync  (rst_n_sync)
  );

  dmn_core #(
      .SAMPLE_VARIANT(1'b0),
      .CONTEXTS      (CONTEXTS)
  ) u_core (
    .clk                   (clk),
    .rst_n                 (rst_n_sync),
    .test_mode             (test_mode),
    .irq                   (irq),
    .apb_psel              (apb_psel),
    .apb_penable           (apb_penable),
    .apb_pwrite            (apb_pwrite),
    .apb_paddr             (apb_paddr),
    .apb_pwdata            (apb_pwdata),
    .apb_pstrb             (apb_pstrb),
    .apb_pprot             (apb_pprot),
    .apb_prdata            (apb_prdata),
    .apb_pready            (apb_pready),
    .apb_pslverr           (apb_pslverr),
    .axi_awid              (axi_awid),
    .axi_awaddr            (axi_awaddr),
    .axi_awlen             (axi_awlen),
    .axi_awsize            (axi_awsize),
    .axi_awburst           (axi_awburst),
    .axi_awcache           (axi_awcache),
    .axi_awprot            (axi_awprot),
    .axi_awvalid           (axi_awvalid),
    .axi_awready           (axi_awready),
    .axi_wdata             (axi_wdata),
    .axi_wstrb             (axi_wstrb),
    .axi_wlast             (axi_wlast),
    .axi_wvalid            (axi_wvalid),
    .axi_wready            (axi_wready),
    .axi_bid               (axi_bid),
    .axi_bresp             (axi_bresp),
    .axi_bvalid            (axi_bvalid),
    .axi_bready            (axi_bready),
    .axi_arid              (axi_arid),
    .axi_araddr            (axi_araddr),
    .axi_arlen             (axi_arlen),
    .axi_arsize            (axi_arsize),
    .axi_arburst           (axi_arburst),
    .axi_arcache           (axi_arcache),
    .axi_arprot            (axi_arprot),
    .axi_arvalid           (axi_arvalid),
    .axi_arready           (axi_arready),
    .axi_rid               (axi_rid),
    .axi_rdata             (axi_rdata),
    .axi_rresp             (axi_rresp),
    .axi_rlast             (axi_rlast),
    .axi_rvalid            (axi_rvalid),
    .axi_rready            (axi_rready),
    .source_clk            (source_clk),
    .source_busy           (loader_busy),
    .ctx_params            (ctx_params),
    .source_fill_start     (ctx_fill_start),
    .source_job_flush      (ctx_job_flush),
    .source_fill_done      (ctx_fill_done),
    .source_fill_saturated (ctx_fill_saturated),
    .source_req_valid      (loader_req_valid),
    .source_req_ctx        (loader_req_ctx),
    .source_req_ready      (loader_req_ready),
    .source_req_addr       (loader_req_addr),
    .source_req_beats      (loader_req_beats),
    .source_data_valid     (loader_data_valid),
    .source_data_ready     (loader_data_ready),
    .source_data           (loader_data),
    .source_data_last      (loader_data_last),
    .source_sy_wr_valid    (loader_sy_wr_valid),
    .source_sy_wr_bank     (loader_sy_wr_bank),
    .source_sy_wr_wordline (loader_sy_wr_wordline),
    .source_sy_wr_line     (loader_sy_wr_line),
    .source_stream_enable  (stream_enable_unused),
    .source_job_end        (job_end_unused),
    .source_frame_push     (frame_push_unused),
    .source_frame_push_drop(frame_push_drop_unused),
    .source_frame_push_ctx (frame_push_ctx_unused),
    .source_frame_push_count(frame_push_count_unused),
    .source_banks_held     (banks_held_unused),
    .source_fill_error     ('0),
    .source_token          ('0),
    .source_y_bank         ('0),
    .source_flags_clear    (1'b0),
    .source_flags_bank     ('0),
    .source_write_last     (write_last_unused),
    .source_saturated      (saturated_unused),
    .source_window_valid   (1'b0),
    .source_window         ('0),
    .source_blocked        (blocked_unused),
    .source_room           (room_unused)
  );

  dmn_cov_loader #(
      .CONTEXTS(CONTEXTS)
  ) u_cov_loader (
    .clk            (source_clk),
    .rst_n          (rst_n_sync),
    .job_params     (ctx_params),
    .fill_start     (ctx_fill_start),
    .job_flush      (ctx_job_flush),
    .fill_done      (ctx_fill_done),
    .fill_saturated (ctx_fill_saturated),
    .fill_busy      (loader_busy),
    .sy_req_valid   (loader_req_valid),
    .sy_req_ready   (loader_req_ready),
    .sy_req_addr    (loader_req_addr),
    .sy_req_beats   (loader_req_beats),
    .sy_req_ctx     (loader_req_ctx),
    .sy_data_valid  (loader_data_valid),
    .sy_data_ready  (loader_data_ready),
    .sy_data        (loader_data),
    .sy_data_last   (loader_data_last),
    .sy_wr_valid    (loader_sy_wr_valid),
    .sy_wr_bank     (loader_sy_wr_bank),
    .sy_wr_wordline (loader_sy_wr_wordline),
    .sy_wr_line     (loader_sy_wr_line)
  );

endmodule
