// Detector core shared by both tops
//
// The core holds everything except the Σ_y source: registers and job
// control, the AXI4 master, the signature store, the β loader and store,
// the coordinate-update engine and the result writer. A top adds its own Σ_y
// source, which gets a DMA read client, each context's fill start and flush,
// and the engine's Σ_y write port. The sample source gets a second gated
// clock, for its covariance builder, and the frame owners in job order.
module dmn_core
  import dmn_pkg::*;
#(
  parameter  bit          SAMPLE_VARIANT = 1'b0,
  parameter  int unsigned CONTEXTS       = dmn_pkg::CONTEXTS,
  localparam int unsigned SOURCE_GATES   = SAMPLE_VARIANT ? 2 : 1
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

  // Σ_y source, on its own gated clocks
  output logic [SOURCE_GATES-1:0] source_clk,
  input  logic [SOURCE_GATES-1:0] source_busy,
  output job_params_t [CONTEXTS-1:0] ctx_params,
  output logic [CONTEXTS-1:0]  source_fill_start,
  output logic [CONTEXTS-1:0]  source_job_flush,
  input  logic [CONTEXTS-1:0]  source_fill_done,
  input  logic [CONTEXTS-1:0]  source_fill_saturated,
  input  logic                 source_req_valid,
  input  ctx_t                 source_req_ctx,
  output logic                 source_req_ready,
  input  logic [ADDR_W-1:0]    source_req_addr,
  input  logic [BEATS_W-1:0]   source_req_beats,
  output logic                 source_data_valid,
  input  logic                 source_data_ready,
  output logic [DATA_W-1:0]    source_data,
  output logic                 source_data_last,
  input  logic                 source_sy_wr_valid,
  input  ap_bank_t             source_sy_wr_bank,
  input  logic [WL_W-1:0]      source_sy_wr_wordline,
  input  sy_line_t             source_sy_wr_line,
  output logic                 source_stream_enable,
  output logic [CONTEXTS-1:0]  source_job_end,
  output logic                 source_frame_push,
  output logic                 source_frame_push_drop,
  output ctx_t                 source_frame_push_ctx,
  output logic [AP_WORD_B_W-1:0] source_frame_push_count,
  output logic [CONTEXTS-1:0]  source_banks_held,
  input  logic [CONTEXTS-1:0]  source_fill_error,
  input  token_t               source_token,
  input  y_line_t [1:0]        source_y_bank,
  input  logic                 source_flags_clear,
  input  ap_bank_t             source_flags_bank,
  output logic                 source_write_last,
  output logic                 source_saturated,
  input  logic                 source_window_valid,
  input  logic [FRAME_WINDOW_W-1:0] source_window,
  output logic                 source_blocked,
  output logic                 source_room
);

  // Gated clocks of the units; the register file stays on clk
  logic ctrl_clk;
  logic dma_clk;
  logic sig_clk;
  logic engine_clk;
  logic writer_clk;
  logic sig_ram_quiet;
  logic [CONTEXTS-1:0] gamma_ram_quiet;
  logic                si_ram_quiet;
  logic [NBANKS-1:0]   sy_ram_quiet;
  logic [NBANKS-1:0]   beta_ram_quiet;
  logic                beta_clk;

  // Register file and job control
  host_cfg_t    regs_ctrl_cfg;
  logic         regs_ctrl_ring_reset;
  logic         regs_ctrl_cq_reset;
  logic         regs_ctrl_abort_valid;
  ring_ptr_t    regs_ctrl_abort_ptr;
  logic         regs_ctrl_halt_clear;
  logic         ctrl_regs_enable_clear;
  host_status_t ctrl_regs_status;
  host_events_t ctrl_regs_events;
  ctx_status_t [CONTEXTS-1:0] ctrl_regs_ctx_status;
  job_params_t  ctrl_regs_job_params;
  sig_set_t     sig_set;

  // Job controller to the units, per context
  logic          [CONTEXTS-1:0] ctx_flush;
  logic          [CONTEXTS-1:0] engine_start;
  logic          [CONTEXTS-1:0] results_start;
  logic          [CONTEXTS-1:0] dma_error_clear;
  logic                         sig_load_start;
  ctx_t                         sig_load_ctx;
  logic          [CONTEXTS-1:0] sig_load_done;
  logic          [CONTEXTS-1:0] engine_done;
  engine_stats_t [CONTEXTS-1:0] engine_stats;
  logic          [CONTEXTS-1:0] results_done;
  logic [CONTEXTS-1:0][COUNT_W-1:0] results_active_count;
  logic [CONTEXTS-1:0][COUNT_W-1:0] results_list_count;
  logic          [CONTEXTS-1:0] results_overflow;
  logic          [CONTEXTS-1:0] dma_error;
  logic          [CONTEXTS-1:0] dma_idle;
  logic          [CONTEXTS-1:0] ctx_wr_idle;
  ctx_t                         desc_req_ctx;
  ctx_t                         cpl_req_ctx;
  ctx_t                         sig_req_ctx;
  ctx_t                         beta_req_ctx;

  // Fill done towards the job controller: the Σ_y source's and the β
  // loader's, whichever comes last
  logic [CONTEXTS-1:0] fill_done;
  logic [CONTEXTS-1:0] sy_fill_seen_q;
  logic [CONTEXTS-1:0] sy_fill_seen;
  logic [CONTEXTS-1:0] beta_done;
  logic                beta_busy;

  // Banks of each context's job
  bank_mask_t [CONTEXTS-1:0] bank_mask_held;
  logic       [CONTEXTS-1:0] ctx_cell_free;

  // β loader to the β store, and the sequencers' read port
  logic                                beta_wr_valid;
  ap_bank_t                            beta_wr_bank;
  logic [USER_W-1:0]                   beta_wr_user;
  beta_t                               beta_wr_data;
  logic [CONTEXTS-1:0]                 beta_rd_valid;
  logic [CONTEXTS-1:0][USER_W-1:0]     beta_rd_user;
  beta_t [NBANKS-1:0]                  beta_rd_data;

  logic [CONTEXTS-1:0] engine_busy;
  logic         engine_inflight;
  logic         cpl_error_unused;
  logic         sig_busy;
  logic         writer_busy;

  // DMA client bundles
  logic [NUM_RD-1:0]              rd_req_valid;
  logic [NUM_RD-1:0]              rd_req_ready;
  logic [NUM_RD-1:0][ADDR_W-1:0]  rd_req_addr;
  logic [NUM_RD-1:0][BEATS_W-1:0] rd_req_beats;
  logic [NUM_RD-1:0]              rd_data_valid;
  logic [NUM_RD-1:0]              rd_data_ready;
  logic [NUM_RD-1:0][DATA_W-1:0]  rd_data;
  logic [NUM_RD-1:0]              rd_data_last;
  logic [NUM_WR-1:0]              wr_req_valid;
  logic [NUM_WR-1:0]              wr_req_ready;
  logic [NUM_WR-1:0][ADDR_W-1:0]  wr_req_addr;
  logic [NUM_WR-1:0][BEATS_W-1:0] wr_req_beats;
  logic [NUM_WR-1:0]              wr_data_valid;
  logic [NUM_WR-1:0]              wr_data_ready;
  logic [NUM_WR-1:0][DATA_W-1:0]  wr_data;
  logic [NUM_WR-1:0][STRB_W-1:0]  wr_strb;
  logic [NUM_WR-1:0]              wr_idle;
  ctx_t [NUM_RD-1:0]              rd_req_ctx;
  ctx_t [NUM_WR-1:0]              wr_req_ctx;

  // Engine ports to the stores
  logic                 engine_sig_rd_valid;
  logic [USER_W-1:0]    engine_sig_rd_user;
  sig_word_t            sig_engine_rd_data;
  logic         [CONTEXTS-1:0]             engine_gamma_rd_valid;
  logic         [CONTEXTS-1:0][USER_W-1:0] engine_gamma_rd_user;
  gamma_t       [CONTEXTS-1:0]             writer_engine_gamma_rd_data;
  logic         [CONTEXTS-1:0]             engine_gamma_wr_valid;
  logic         [CONTEXTS-1:0][USER_W-1:0] engine_gamma_wr_user;
  gamma_t       [CONTEXTS-1:0]             engine_gamma_wr_data;
  logic         [CONTEXTS-1:0]             engine_writer_rec_valid;
  logic         [CONTEXTS-1:0]             writer_engine_rec_ready;
  conv_record_t [CONTEXTS-1:0]             engine_writer_rec;

  dmn_regs #(
      .CONTEXTS(CONTEXTS)
  ) u_regs (
    .clk          (clk),
    .rst_n        (rst_n),
    .apb_psel     (apb_psel),
    .apb_penable  (apb_penable),
    .apb_pwrite   (apb_pwrite),
    .apb_paddr    (apb_paddr),
    .apb_pwdata   (apb_pwdata),
    .apb_pstrb    (apb_pstrb),
    .apb_pprot    (apb_pprot),
    .apb_prdata   (apb_prdata),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
    .build_sample (SAMPLE_VARIANT),
    .host_cfg     (regs_ctrl_cfg),
    .ring_reset   (regs_ctrl_ring_reset),
    .cq_reset     (regs_ctrl_cq_reset),
    .abort_valid  (regs_ctrl_abort_valid),
    .abort_ptr    (regs_ctrl_abort_ptr),
    .halt_clear   (regs_ctrl_halt_clear),
    .enable_clear (ctrl_regs_enable_clear),
    .host_status  (ctrl_regs_status),
    .host_events  (ctrl_regs_events),
    .job_params   (ctrl_regs_job_params),
    .ctx_status   (ctrl_regs_ctx_status),
    .ctx_params   (ctx_params),
    .sig_set      (sig_set),
    .irq          (irq)
  );

  dmn_job_ctrl #(
      .CONTEXTS(CONTEXTS)
  ) u_job_ctrl (
    .clk                  (ctrl_clk),
    .rst_n                (rst_n),
    .host_cfg             (regs_ctrl_cfg),
    .ring_reset           (regs_ctrl_ring_reset),
    .cq_reset             (regs_ctrl_cq_reset),
    .abort_valid          (regs_ctrl_abort_valid),
    .abort_ptr            (regs_ctrl_abort_ptr),
    .halt_clear           (regs_ctrl_halt_clear),
    .enable_clear         (ctrl_regs_enable_clear),
    .host_status          (ctrl_regs_status),
    .host_events          (ctrl_regs_events),
    .ctx_status           (ctrl_regs_ctx_status),
    .ctx_params           (ctx_params),
    .job_params           (ctrl_regs_job_params),
    .sig_load_start       (sig_load_start),
    .sig_load_ctx         (sig_load_ctx),
    .sig_load_done        (sig_load_done),
    .fill_start           (source_fill_start),
    .fill_done            (fill_done),
    .fill_saturated       (source_fill_saturated),
    .fill_error           (source_fill_error),
    .job_end              (source_job_end),
    .frame_push           (source_frame_push),
    .frame_push_drop      (source_frame_push_drop),
    .frame_push_ctx       (source_frame_push_ctx),
    .frame_push_count     (source_frame_push_count),
    .banks_held           (source_banks_held),
    .engine_start         (engine_start),
    .engine_done          (engine_done),
    .engine_stats         (engine_stats),
    .results_start        (results_start),
    .results_done         (results_done),
    .results_active_count (results_active_count),
    .results_list_count   (results_list_count),
    .results_overflow     (results_overflow),
    .ctx_flush            (ctx_flush),
    .desc_req_valid       (rd_req_valid[RD_DESC]),
    .desc_req_ctx         (desc_req_ctx),
    .desc_req_ready       (rd_req_ready[RD_DESC]),
    .desc_req_addr        (rd_req_addr[RD_DESC]),
    .desc_req_beats       (rd_req_beats[RD_DESC]),
    .desc_data_valid      (rd_data_valid[RD_DESC]),
    .desc_data_ready      (rd_data_ready[RD_DESC]),
    .desc_data            (rd_data[RD_DESC]),
    .desc_data_last       (rd_data_last[RD_DESC]),
    .cpl_req_valid        (wr_req_valid[WR_COMPLETION]),
    .cpl_req_ctx          (cpl_req_ctx),
    .cpl_req_ready        (wr_req_ready[WR_COMPLETION]),
    .cpl_req_addr         (wr_req_addr[WR_COMPLETION]),
    .cpl_req_beats        (wr_req_beats[WR_COMPLETION]),
    .cpl_data_valid       (wr_data_valid[WR_COMPLETION]),
    .cpl_data_ready       (wr_data_ready[WR_COMPLETION]),
    .cpl_data             (wr_data[WR_COMPLETION]),
    .cpl_strb             (wr_strb[WR_COMPLETION]),
    .cpl_wr_idle          (wr_idle[WR_COMPLETION]),
    .ctx_wr_idle          (ctx_wr_idle),
    .dma_error            (dma_error),
    .dma_idle             (dma_idle),
    .dma_error_clear      (dma_error_clear)
  );

  assign source_job_flush     = ctx_flush;

  always_ff @(posedge ctrl_clk or negedge rst_n) begin
    if (!rst_n) begin
      sy_fill_seen_q <= '0;
    end else begin
      sy_fill_seen_q <= sy_fill_seen & ~fill_done & ~source_fill_start & ~ctx_flush;
    end
  end

  assign sy_fill_seen = sy_fill_seen_q | source_fill_done;
  assign fill_done    = sy_fill_seen & beta_done;

  // Banks held by each context's job, as a mask
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_banks

    always_comb begin
      bank_mask_held[ctx] = '0;
      for (int ap = 0; ap < NBANKS; ap++) begin
        if (source_banks_held[ctx]
            && ((ap == 0) || (APS_W'(ap) < ctx_params[ctx].num_aps))) begin
          bank_mask_held[ctx][job_bank(ctx_t'(ctx), AP_BANK_W'(ap))] = 1'b1;
        end
      end
    end

    assign ctx_cell_free[ctx] = ctx_params[ctx].num_aps != '0;
  end : g_banks

  dmn_beta_loader #(
      .CONTEXTS(CONTEXTS)
  ) u_beta_loader (
    .clk             (beta_clk),
    .rst_n           (rst_n),
    .job_params      (ctx_params),
    .fill_start      (source_fill_start),
    .job_flush       (ctx_flush),
    .beta_done       (beta_done),
    .beta_busy       (beta_busy),
    .beta_req_valid  (rd_req_valid[RD_BETA]),
    .beta_req_ready  (rd_req_ready[RD_BETA]),
    .beta_req_addr   (rd_req_addr[RD_BETA]),
    .beta_req_beats  (rd_req_beats[RD_BETA]),
    .beta_req_ctx    (beta_req_ctx),
    .beta_data_valid (rd_data_valid[RD_BETA]),
    .beta_data_ready (rd_data_ready[RD_BETA]),
    .beta_data       (rd_data[RD_BETA]),
    .beta_data_last  (rd_data_last[RD_BETA]),
    .beta_wr_valid   (beta_wr_valid),
    .beta_wr_bank    (beta_wr_bank),
    .beta_wr_user    (beta_wr_user),
    .beta_wr_data    (beta_wr_data)
  );

  dmn_beta_store #(
      .CONTEXTS(CONTEXTS)
  ) u_beta_store (
    .clk            (engine_clk),
    .beta_ram_quiet (beta_ram_quiet),
    .banks_held     (bank_mask_held),
    .beta_wr_valid  (beta_wr_valid),
    .beta_wr_bank   (beta_wr_bank),
    .beta_wr_user   (beta_wr_user),
    .beta_wr_data   (beta_wr_data),
    .beta_rd_valid  (beta_rd_valid),
    .beta_rd_user   (beta_rd_user),
    .beta_rd_data   (beta_rd_data)
  );
  assign source_stream_enable = regs_ctrl_cfg.stream_enable;

  // Σ_y source read client
  assign rd_req_valid[RD_SY]  = source_req_valid;
  assign source_req_ready     = rd_req_ready[RD_SY];
  assign rd_req_addr[RD_SY]   = source_req_addr;
  assign rd_req_beats[RD_SY]  = source_req_beats;
  assign source_data_valid    = rd_data_valid[RD_SY];
  assign rd_data_ready[RD_SY] = source_data_ready;
  assign source_data          = rd_data[RD_SY];
  assign source_data_last     = rd_data_last[RD_SY];

  // Context of each client's transfers
  assign rd_req_ctx[RD_DESC]     = desc_req_ctx;
  assign rd_req_ctx[RD_SIG]      = sig_req_ctx;
  assign rd_req_ctx[RD_SY]       = source_req_ctx;
  assign rd_req_ctx[RD_BETA]     = beta_req_ctx;
  assign wr_req_ctx[WR_COMPLETION] = cpl_req_ctx;

  dmn_axi_dma #(
      .CONTEXTS(CONTEXTS)
  ) u_dma (
    .clk             (dma_clk),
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
    .job_flush       (ctx_flush),
    .dma_error_clear (dma_error_clear),
    .dma_error       (dma_error),
    .cpl_error       (cpl_error_unused),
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
    .axi_arready     (axi_arready),
    .axi_rid         (axi_rid),
    .axi_rdata       (axi_rdata),
    .axi_rresp       (axi_rresp),
    .axi_rlast       (axi_rlast),
    .axi_rvalid      (axi_rvalid),
    .axi_rready      (axi_rready)
  );

  dmn_sig_store #(
      .CONTEXTS(CONTEXTS)
  ) u_sig_store (
    .clk                 (sig_clk),
    .rst_n               (rst_n),
    .ctx_params          (ctx_params),
    .load_start          (sig_load_start),
    .load_ctx            (sig_load_ctx),
    .job_flush           (ctx_flush),
    .sig_load_done       (sig_load_done),
    .sig_busy            (sig_busy),
    .sig_ram_quiet       (sig_ram_quiet),
    .sig_set             (sig_set),
    .sig_req_valid       (rd_req_valid[RD_SIG]),
    .sig_req_ctx         (sig_req_ctx),
    .sig_req_ready       (rd_req_ready[RD_SIG]),
    .sig_req_addr        (rd_req_addr[RD_SIG]),
    .sig_req_beats       (rd_req_beats[RD_SIG]),
    .sig_data_valid      (rd_data_valid[RD_SIG]),
    .sig_data_ready      (rd_data_ready[RD_SIG]),
    .sig_data            (rd_data[RD_SIG]),
    .sig_data_last       (rd_data_last[RD_SIG]),
    .engine_sig_rd_valid (engine_sig_rd_valid),
    .engine_sig_rd_user  (engine_sig_rd_user),
    .engine_sig_rd_data  (sig_engine_rd_data)
  );

  dmn_engine #(
      .CONTEXTS(CONTEXTS)
  ) u_engine (
    .clk             (engine_clk),
    .rst_n           (rst_n),
    .job_params      (ctx_params),
    .engine_start    (engine_start),
    .job_flush       (ctx_flush),
    .banks_held      (source_banks_held),
    .si_ram_quiet    (si_ram_quiet),
    .sy_ram_quiet    (sy_ram_quiet),
    .engine_done     (engine_done),
    .engine_stats    (engine_stats),
    .engine_busy     (engine_busy),
    .engine_inflight (engine_inflight),
    .sy_wr_valid     (source_sy_wr_valid),
    .sy_wr_bank      (source_sy_wr_bank),
    .sy_wr_wordline  (source_sy_wr_wordline),
    .sy_wr_line      (source_sy_wr_line),
    .src_token       (source_token),
    .src_y_bank      (source_y_bank),
    .src_flags_clear (source_flags_clear),
    .src_flags_bank  (source_flags_bank),
    .src_write_last  (source_write_last),
    .src_saturated   (source_saturated),
    .src_window_valid(source_window_valid),
    .src_window      (source_window),
    .src_blocked     (source_blocked),
    .src_room        (source_room),
    .beta_rd_valid   (beta_rd_valid),
    .beta_rd_user    (beta_rd_user),
    .beta_rd_data    (beta_rd_data),
    .sig_rd_valid    (engine_sig_rd_valid),
    .sig_rd_user     (engine_sig_rd_user),
    .sig_rd_data     (sig_engine_rd_data),
    .gamma_rd_valid  (engine_gamma_rd_valid),
    .gamma_rd_user   (engine_gamma_rd_user),
    .gamma_rd_data   (writer_engine_gamma_rd_data),
    .gamma_wr_valid  (engine_gamma_wr_valid),
    .gamma_wr_user   (engine_gamma_wr_user),
    .gamma_wr_data   (engine_gamma_wr_data),
    .rec_valid       (engine_writer_rec_valid),
    .rec_ready       (writer_engine_rec_ready),
    .rec             (engine_writer_rec)
  );

  dmn_result_writer #(
      .CONTEXTS(CONTEXTS)
  ) u_result_writer (
    .clk                   (writer_clk),
    .rst_n                 (rst_n),
    .job_params            (ctx_params),
    .job_flush             (ctx_flush),
    .writer_busy           (writer_busy),
    .gamma_ram_quiet       (gamma_ram_quiet),
    .engine_gamma_rd_valid (engine_gamma_rd_valid),
    .engine_gamma_rd_user  (engine_gamma_rd_user),
    .engine_gamma_rd_data  (writer_engine_gamma_rd_data),
    .engine_gamma_wr_valid (engine_gamma_wr_valid),
    .engine_gamma_wr_user  (engine_gamma_wr_user),
    .engine_gamma_wr_data  (engine_gamma_wr_data),
    .rec_valid             (engine_writer_rec_valid),
    .rec_ready             (writer_engine_rec_ready),
    .rec                   (engine_writer_rec),
    .results_start         (results_start),
    .results_done          (results_done),
    .results_active_count  (results_active_count),
    .results_list_count    (results_list_count),
    .results_overflow      (results_overflow),
    .res_req_valid         (wr_req_valid[WR_RESULT]),
    .res_req_ready         (wr_req_ready[WR_RESULT]),
    .res_req_addr          (wr_req_addr[WR_RESULT]),
    .res_req_beats         (wr_req_beats[WR_RESULT]),
    .res_req_ctx           (wr_req_ctx[WR_RESULT]),
    .res_data_valid        (wr_data_valid[WR_RESULT]),
    .res_data_ready        (wr_data_ready[WR_RESULT]),
    .res_data              (wr_data[WR_RESULT]),
    .res_strb              (wr_strb[WR_RESULT])
  );

  // Power controller
  logic host_write;
  logic ctrl_pulse;
  logic source_event;
  logic builder_busy;
  logic builder_event;
  logic builder_clk;
  logic engine_event;
  logic [CONTEXTS-1:0] writer_engine_access;
  logic [CONTEXTS-1:0] ctx_busy;

  assign host_write = apb_psel && apb_penable && apb_pwrite && apb_pready;

  // Outputs of the job controller that its own clock must take down again
  assign ctrl_pulse = (ctrl_regs_events != '0) || ctrl_regs_enable_clear || sig_load_start
                   || (source_fill_start != '0) || (engine_start != '0) || (results_start != '0)
                   || (ctx_flush != '0) || (dma_error_clear != '0) || rd_req_valid[RD_DESC] || wr_req_valid[WR_COMPLETION]
                   || wr_data_valid[WR_COMPLETION] || (source_job_end != '0) || source_frame_push;

  // Events aimed at the source, the engine and the result writer
  assign source_event = source_data_valid || (source_job_end != '0) || source_frame_push;
  assign builder_event = source_write_last || source_saturated;
  assign engine_event = source_sy_wr_valid || source_token.valid || source_flags_clear
                     || beta_wr_valid;
  assign writer_engine_access = engine_gamma_rd_valid | engine_gamma_wr_valid
                             | engine_writer_rec_valid;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_ctx_busy
    assign ctx_busy[index] = ctrl_regs_ctx_status[index].busy;
  end

  // Builder gate of the sample source
  if (SAMPLE_VARIANT) begin : g_builder_gate
    assign builder_busy  = source_busy[1];
    assign source_clk[1] = builder_clk;
  end else begin : g_no_builder_gate
    logic builder_clk_unused;

    assign builder_busy       = 1'b0;
    assign builder_clk_unused = builder_clk;
  end

  dmn_power_ctrl #(
      .BUILDER_GATE(SAMPLE_VARIANT),
      .CONTEXTS    (CONTEXTS)
  ) u_power (
    .clk                  (clk),
    .rst_n                (rst_n),
    .test_mode            (test_mode),
    .host_write           (host_write),
    .ring_reset           (regs_ctrl_ring_reset),
    .cq_reset             (regs_ctrl_cq_reset),
    .abort_valid          (regs_ctrl_abort_valid),
    .halt_clear           (regs_ctrl_halt_clear),
    .host_cfg             (regs_ctrl_cfg),
    .host_status          (ctrl_regs_status),
    .ctx_busy             (ctx_busy),
    .ctrl_pulse           (ctrl_pulse),
    .sig_load_start       (sig_load_start),
    .fill_start           (source_fill_start),
    .engine_start         (engine_start),
    .results_start        (results_start),
    .job_flush            (ctx_flush),
    .dma_error_clear      (dma_error_clear),
    .dma_idle             (dma_idle),
    .dma_request          ((rd_req_valid != '0) || (wr_req_valid != '0)),
    .dma_read_pending     (rd_data_valid != '0),
    .axi_response         (axi_rvalid || axi_bvalid),
    .sig_busy             (sig_busy),
    .sig_engine_read      (engine_sig_rd_valid),
    .banks_held           (bank_mask_held),
    .ctx_cell_free        (ctx_cell_free),
    .beta_busy            (beta_busy),
    .beta_event           (rd_data_valid[RD_BETA]),
    .source_busy          (source_busy[0]),
    .source_event         (source_event),
    .builder_busy         (builder_busy),
    .builder_event        (builder_event),
    .engine_busy          (engine_busy),
    .engine_done          (engine_done),
    .engine_event         (engine_event),
    .engine_inflight      (engine_inflight),
    .writer_busy          (writer_busy),
    .writer_engine_access (writer_engine_access),
    .ctrl_clk             (ctrl_clk),
    .dma_clk              (dma_clk),
    .sig_clk              (sig_clk),
    .beta_clk             (beta_clk),
    .source_clk           (source_clk[0]),
    .builder_clk          (builder_clk),
    .engine_clk           (engine_clk),
    .writer_clk           (writer_clk),
    .sig_ram_quiet        (sig_ram_quiet),
    .gamma_ram_quiet      (gamma_ram_quiet),
    .si_ram_quiet         (si_ram_quiet),
    .sy_ram_quiet         (sy_ram_quiet),
    .beta_ram_quiet       (beta_ram_quiet)
  );

endmodule
