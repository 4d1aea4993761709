// Sample variant: the core with the stream front end and the covariance builder
module dmn_top_sample
  import dmn_pkg::*;
#(
  // The parameter takes the package's value under the package's name
  /* verilator lint_off VARHIDDEN */
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
  /* verilator lint_on VARHIDDEN */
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
  output logic                axi_rready,

  // AXI4-Stream of antenna samples
  input  logic                smp_tvalid,
  output logic                smp_tready,
  input  logic [STREAM_W-1:0] smp_tdata,
  input  logic                smp_tlast
);

  logic       rst_n_sync;
  logic [1:0] source_clk;
  logic [1:0] source_busy;
  logic       front_clk;
  logic       builder_clk;

  logic        stream_enable;
  logic        frame_push;
  logic        frame_push_drop;
  ctx_t        frame_push_ctx;
  logic [AP_WORD_B_W-1:0] frame_push_count;
  logic [CONTEXTS-1:0] banks_held;

  // The Σ_y read client and the Σ_y write port stay idle in this variant
  logic        source_req_valid;
  ctx_t        source_req_ctx;
  logic        source_req_ready;
  logic [ADDR_W-1:0]  source_req_addr;
  logic [BEATS_W-1:0] source_req_beats;
  logic        source_data_valid;
  logic        source_data_ready;
  logic [DATA_W-1:0]  source_data;
  logic        source_data_last;
  logic        source_sy_wr_valid;
  ap_bank_t    source_sy_wr_bank;
  logic [WL_W-1:0]    source_sy_wr_wordline;
  sy_line_t    source_sy_wr_line;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        read_client_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign source_req_valid      = 1'b0;
  assign source_req_ctx        = '0;
  assign source_req_addr       = '0;
  assign source_req_beats      = '0;
  assign source_data_ready     = 1'b1;
  assign source_sy_wr_valid    = 1'b0;
  assign source_sy_wr_bank     = '0;
  assign source_sy_wr_wordline = '0;
  assign source_sy_wr_line     = '0;
  assign read_client_unused    = ^{source_req_ready, source_data_valid, source_data,
                                   source_data_last};

  // Port register to front end
  logic                port_valid;
  logic [STREAM_W-1:0] port_data;
  logic                port_last;
  logic                port_ready;
  logic                port_wanted;
  logic                port_offered;

  // Front end to builder, builder to engine
  logic        sample_valid;
  logic [ROW_W-1:0] sample_row;
  logic        sample_antenna_end;
  y_word_t     sample_word;
  logic        sample_saturated;
  logic        stream_busy;
  logic        stream_fill_busy;
  logic        builder_busy;
  logic        frame_open;
  ctx_t        frame_ctx;
  ap_bank_t    frame_ap;
  logic [ROW_W-1:0] frame_row;
  logic        frame_room;
  logic        frame_room_next;
  ctx_t        sample_ctx;
  token_t      builder_token;
  y_line_t [1:0] builder_y_bank;
  logic        builder_flags_clear;
  logic        engine_write_last;
  logic        engine_saturated;

  // Per-context job control
  job_params_t [CONTEXTS-1:0] ctx_params;
  logic [CONTEXTS-1:0] ctx_fill_start;
  logic [CONTEXTS-1:0] ctx_job_flush;
  logic [CONTEXTS-1:0] ctx_job_end;
  logic [CONTEXTS-1:0] ctx_fill_done;
  logic [CONTEXTS-1:0] ctx_fill_saturated;
  logic [CONTEXTS-1:0] ctx_fill_error;
  // read by the builder's checker only
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t        builder_flags_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  ap_bank_t    builder_flags_bank;
  logic        builder_window_valid;
  logic [FRAME_WINDOW_W-1:0] builder_window;
  logic        engine_blocked;
  logic        engine_room;

  dmn_reset_sync u_reset_sync (
    .clk         (clk),
    .rst_n_async (rst_n),
    .rst_n_sync  (rst_n_sync)
  );

  dmn_core #(
      .SAMPLE_VARIANT(1'b1),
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
    .source_busy           (source_busy),
    .ctx_params            (ctx_params),
    .source_fill_start     (ctx_fill_start),
    .source_job_flush      (ctx_job_flush),
    .source_fill_done      (ctx_fill_done),
    .source_fill_saturated (ctx_fill_saturated),
    .source_req_valid      (source_req_valid),
    .source_req_ctx        (source_req_ctx),
    .source_req_ready      (source_req_ready),
    .source_req_addr       (source_req_addr),
    .source_req_beats      (source_req_beats),
    .source_data_valid     (source_data_valid),
    .source_data_ready     (source_data_ready),
    .source_data           (source_data),
    .source_data_last      (source_data_last),
    .source_sy_wr_valid    (source_sy_wr_valid),
    .source_sy_wr_bank     (source_sy_wr_bank),
    .source_sy_wr_wordline (source_sy_wr_wordline),
    .source_sy_wr_line     (source_sy_wr_line),
    .source_stream_enable  (stream_enable),
    .source_job_end        (ctx_job_end),
    .source_frame_push     (frame_push),
    .source_frame_push_drop(frame_push_drop),
    .source_frame_push_ctx (frame_push_ctx),
    .source_frame_push_count(frame_push_count),
    .source_banks_held     (banks_held),
    .source_fill_error     (ctx_fill_error),
    .source_token          (builder_token),
    .source_y_bank         (builder_y_bank),
    .source_flags_clear    (builder_flags_clear),
    .source_flags_bank     (builder_flags_bank),
    .source_write_last     (engine_write_last),
    .source_saturated      (engine_saturated),
    .source_window_valid   (builder_window_valid),
    .source_window         (builder_window),
    .source_blocked        (engine_blocked),
    .source_room           (engine_room)
  );

  // Two gates: the front end's frame position and owed count, and the
  // builder with the front end's job shape and beat data
  assign source_busy = {builder_busy || stream_fill_busy, stream_busy};
  assign front_clk   = source_clk[0];
  assign builder_clk = source_clk[1];

  // The port register runs on the free clock and loads only on a taken beat,
  // so beats dropped with no job need neither gate
  dmn_stream_skid u_stream_skid (
    .clk          (clk),
    .rst_n        (rst_n_sync),
    .stream_enable(stream_enable),
    .smp_tvalid   (smp_tvalid),
    .smp_tready   (smp_tready),
    .smp_tdata    (smp_tdata),
    .smp_tlast    (smp_tlast),
    .port_valid   (port_valid),
    .port_data    (port_data),
    .port_last    (port_last),
    .port_ready   (port_ready),
    .port_wanted  (port_wanted),
    .port_offered (port_offered)
  );

  dmn_stream_rx #(
      .CONTEXTS(CONTEXTS)
  ) u_stream_rx (
    .clk                (front_clk),
    .fill_clk           (builder_clk),
    .rst_n              (rst_n_sync),
    .stream_enable      (stream_enable),
    .job_params         (ctx_params),
    .fill_start         (ctx_fill_start),
    .job_flush          (ctx_job_flush),
    .job_end            (ctx_job_end),
    .frame_push         (frame_push),
    .frame_push_drop    (frame_push_drop),
    .frame_push_ctx     (frame_push_ctx),
    .frame_push_count   (frame_push_count),
    .banks_held         (banks_held),
    .frame_room         (frame_room),
    .frame_room_next    (frame_room_next),
    .frame_open         (frame_open),
    .frame_ctx          (frame_ctx),
    .frame_ap           (frame_ap),
    .frame_row          (frame_row),
    .port_valid         (port_valid),
    .port_data          (port_data),
    .port_last          (port_last),
    .port_ready         (port_ready),
    .port_wanted        (port_wanted),
    .sample_valid       (sample_valid),
    .sample_ctx         (sample_ctx),
    .sample_row         (sample_row),
    .sample_antenna_end (sample_antenna_end),
    .sample_word        (sample_word),
    .sample_saturated   (sample_saturated),
    .fill_error         (ctx_fill_error),
    .busy               (stream_busy),
    .fill_busy          (stream_fill_busy)
  );

  dmn_cov_builder #(
      .CONTEXTS(CONTEXTS)
  ) u_cov_builder (
    .clk                (builder_clk),
    .rst_n              (rst_n_sync),
    .job_params         (ctx_params),
    .fill_start         (ctx_fill_start),
    .job_flush          (ctx_job_flush),
    .frame_open         (frame_open),
    .frame_ctx          (frame_ctx),
    .frame_ap           (frame_ap),
    .frame_row          (frame_row),
    .frame_room         (frame_room),
    .frame_room_next    (frame_room_next),
    .source_valid       (port_offered),
    .sample_valid       (sample_valid),
    .sample_ctx         (sample_ctx),
    .sample_row         (sample_row),
    .sample_antenna_end (sample_antenna_end),
    .sample_word        (sample_word),
    .sample_saturated   (sample_saturated),
    .src_token          (builder_token),
    .src_y_bank         (builder_y_bank),
    .src_flags_clear    (builder_flags_clear),
    .src_flags_ctx      (builder_flags_ctx),
    .src_flags_bank     (builder_flags_bank),
    .src_write_last     (engine_write_last),
    .src_saturated      (engine_saturated),
    .src_window_valid   (builder_window_valid),
    .src_window         (builder_window),
    .src_blocked        (engine_blocked),
    .src_room           (engine_room),
    .fill_done          (ctx_fill_done),
    .fill_saturated     (ctx_fill_saturated),
    .busy               (builder_busy)
  );

endmodule
