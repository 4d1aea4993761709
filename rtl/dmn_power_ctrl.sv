// Power controller: one clock gate per unit and the quiet mode of the RAMs
//
// Each unit behind a gate gets a clock enable that is high while the unit is
// busy or has something pending, and in every cycle in which an event aimed at
// it is presented (a start, a flush, a request, read data, a register write).
// A gate enabled in cycle n clocks the edge that ends cycle n, exactly like a
// flop enable, so the event is taken with no lost cycle. The register file and
// this controller stay on the free clock. A RAM is quiet while every unit that
// drives its pins has its clock stopped. With two contexts the γ̂ store of a
// context is also quiet while that context has no job, and the Σ_y and β
// RAMs of a bank while no active context holds the bank. The β RAM of a
// bank held by an ordinary job stays quiet, as that job never uses it.
module dmn_power_ctrl
  import dmn_pkg::*;
#(
  parameter bit          BUILDER_GATE = 1'b0,
  parameter int unsigned CONTEXTS     = dmn_pkg::CONTEXTS
) (
  input  logic         clk,
  input  logic         rst_n,
  input  logic         test_mode,

  // Register file
  input  logic         host_write,
  input  logic         ring_reset,
  input  logic         cq_reset,
  input  logic         abort_valid,
  input  logic         halt_clear,
  input  host_cfg_t    host_cfg,

  // Job controller
  input  host_status_t        host_status,
  input  logic [CONTEXTS-1:0] ctx_busy,
  input  logic                ctrl_pulse,
  input  logic                sig_load_start,
  input  logic [CONTEXTS-1:0] fill_start,
  input  logic [CONTEXTS-1:0] engine_start,
  input  logic [CONTEXTS-1:0] results_start,
  input  logic [CONTEXTS-1:0] job_flush,
  input  logic [CONTEXTS-1:0] dma_error_clear,

  // DMA
  input  logic [CONTEXTS-1:0] dma_idle,
  input  logic         dma_request,
  input  logic         dma_read_pending,
  input  logic         axi_response,

  // Signature store
  input  logic         sig_busy,
  input  logic         sig_engine_read,

  // Banks held by each context's job, and whether that job is cell-free
  input  bank_mask_t [CONTEXTS-1:0] banks_held,
  input  logic [CONTEXTS-1:0] ctx_cell_free,

  // β loader
  input  logic         beta_busy,
  input  logic         beta_event,

  // Σ_y source, and the sample source's covariance builder
  input  logic         source_busy,
  input  logic         source_event,
  input  logic         builder_busy,
  input  logic         builder_event,

  // Engine
  input  logic [CONTEXTS-1:0] engine_busy,
  input  logic [CONTEXTS-1:0] engine_done,
  input  logic                engine_event,
  input  logic                engine_inflight,

  // Result writer
  input  logic                writer_busy,
  input  logic [CONTEXTS-1:0] writer_engine_access,

  // Gated clocks
  output logic         ctrl_clk,
  output logic         dma_clk,
  output logic         sig_clk,
  output logic         beta_clk,
  output logic         source_clk,
  output logic         builder_clk,
  output logic         engine_clk,
  output logic         writer_clk,

  // RAM quiet mode
  output logic                sig_ram_quiet,
  output logic [CONTEXTS-1:0] gamma_ram_quiet,
  output logic                si_ram_quiet,
  output logic [NBANKS-1:0]   sy_ram_quiet,
  output logic [NBANKS-1:0]   beta_ram_quiet
);

  logic               power_started_q;
  logic               host_write_q;
  logic               host_event;
  logic               work_queued;

  logic               ctrl_enable;
  logic               dma_enable;
  logic               sig_enable;
  logic               beta_enable;
  logic               source_enable;
  logic               builder_enable;
  logic               engine_enable;
  logic               writer_enable;

  logic               any_fill_start;
  logic               any_load_start;
  logic               any_flush;
  logic [CONTEXTS-1:0] ctx_idle;
  logic [NBANKS-1:0]  sy_bank_active;
  logic [NBANKS-1:0]  beta_bank_active;

  assign any_fill_start = |fill_start;
  assign any_load_start = sig_load_start || any_fill_start;
  assign any_flush      = |job_flush;

  // Every gate is open in the first cycle after reset, so that flops which
  // settle on their first clock (RREADY and BREADY among them) get that clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_started_q <= 1'b0;
    end else begin
      power_started_q <= 1'b1;
    end
  end

  // Register writes. A write to a level register (CTRL, RING_TAIL, CQ_HEAD)
  // has no pulse of its own, so any APB write opens the job controller's gate
  // in the cycle its new value is presented, as the pulses are.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_write_q <= 1'b0;
    end else begin
      host_write_q <= host_write;
    end
  end

  assign host_event = host_write_q || ring_reset || cq_reset || abort_valid || halt_clear;

  // A descriptor waits in the ring while the engine is enabled and not halted
  assign work_queued = host_cfg.enable && !host_status.halted && (host_cfg.ring_size != '0)
                    && (host_status.ring_head != host_cfg.ring_tail);

  // Fields the gates do not need
  logic unused_fields;

  assign unused_fields = ^{host_cfg.stream_enable, host_cfg.ring_base, host_cfg.cq_base,
                           host_cfg.cq_size, host_cfg.cq_head, host_status.phase,
                           host_status.cq_tail, host_status.last_cycles,
                           host_status.last_updates, host_status.last_sweeps};

  // Job controller
  assign ctrl_enable = !power_started_q || host_status.busy || ctrl_pulse || host_event
                    || work_queued;

  // DMA
  assign dma_enable = !power_started_q || !(&dma_idle) || dma_request || dma_read_pending
                   || axi_response || any_flush || (|dma_error_clear);

  // Signature store
  assign sig_enable = !power_started_q || sig_busy || any_load_start || any_flush
                   || sig_engine_read;

  // β loader, from the fill start until its last entry is written
  assign beta_enable = !power_started_q || beta_busy || any_fill_start || any_flush || beta_event;

  // Σ_y source. In the sample top this is the stream front end, which asks
  // for its clock only while it fills or an owed frame's tlast arrives.
  assign source_enable = !power_started_q || source_busy || any_load_start || any_flush
                      || source_event;

  // Covariance builder, while a fill or a pass is in progress
  if (BUILDER_GATE) begin : g_builder
    assign builder_enable = !power_started_q || builder_busy || any_load_start || any_flush
                         || builder_event;

    dmn_clock_gate u_builder_gate (
      .clk      (clk),
      .enable   (builder_enable),
      .test_mode(test_mode),
      .clk_gated(builder_clk)
    );
  end else begin : g_no_builder
    logic builder_unused;

    assign builder_enable = 1'b0;
    assign builder_clk    = 1'b0;
    assign builder_unused = builder_busy ^ builder_event;
  end

  // Engine. Its in-flight indication is registered inside the engine and
  // already covers the token that enters in the cycle it is formed.
  assign engine_enable = !power_started_q || (|engine_busy) || (|engine_done) || (|engine_start)
                      || any_flush || engine_event || engine_inflight;

  // Result writer
  assign writer_enable = !power_started_q || writer_busy || (|results_start) || any_flush
                      || (|writer_engine_access);

  // Gates
  dmn_clock_gate u_ctrl_gate (
    .clk      (clk),
    .enable   (ctrl_enable),
    .test_mode(test_mode),
    .clk_gated(ctrl_clk)
  );

  dmn_clock_gate u_dma_gate (
    .clk      (clk),
    .enable   (dma_enable),
    .test_mode(test_mode),
    .clk_gated(dma_clk)
  );

  dmn_clock_gate u_sig_gate (
    .clk      (clk),
    .enable   (sig_enable),
    .test_mode(test_mode),
    .clk_gated(sig_clk)
  );

  dmn_clock_gate u_beta_gate (
    .clk      (clk),
    .enable   (beta_enable),
    .test_mode(test_mode),
    .clk_gated(beta_clk)
  );

  dmn_clock_gate u_source_gate (
    .clk      (clk),
    .enable   (source_enable),
    .test_mode(test_mode),
    .clk_gated(source_clk)
  );

  dmn_clock_gate u_engine_gate (
    .clk      (clk),
    .enable   (engine_enable),
    .test_mode(test_mode),
    .clk_gated(engine_clk)
  );

  dmn_clock_gate u_writer_gate (
    .clk      (clk),
    .enable   (writer_enable),
    .test_mode(test_mode),
    .clk_gated(writer_clk)
  );

  // A context with no job, no pulse and no engine or γ̂ activity of its own.
  // With one context the gates alone decide, as in release 1.0.
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx_idle
    assign ctx_idle[ctx] = (CONTEXTS > 1) && !ctx_busy[ctx] && !fill_start[ctx]
                           && !engine_start[ctx] && !results_start[ctx] && !job_flush[ctx]
                           && !engine_busy[ctx] && !engine_done[ctx]
                           && !writer_engine_access[ctx];
  end : g_ctx_idle

  // Banks in use. A context's first bank counts as held whenever the
  // context is active, so an ordinary job's triangle wakes with its context
  // exactly as before banks, even in the cycles around the job where the
  // held mask is already clear.
  always_comb begin
    sy_bank_active   = '0;
    beta_bank_active = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      for (int bank = 0; bank < NBANKS; bank++) begin
        if (!ctx_idle[ctx] && (banks_held[ctx][bank]
                               || (job_bank(ctx_t'(ctx), '0) == ap_bank_t'(bank)))) begin
          sy_bank_active[bank] = 1'b1;
        end
        if (!ctx_idle[ctx] && banks_held[ctx][bank] && ctx_cell_free[ctx]) begin
          beta_bank_active[bank] = 1'b1;
        end
      end
    end
  end

  logic held_unused;

  assign held_unused = ^banks_held;

  // RAM quiet mode. The Σ_y triangle is written by the source and read by
  // the engine, so it is quiet only while both are stopped; the β column
  // likewise with the β loader and the engine. Test mode leaves the RAMs to
  // their units.
  assign sig_ram_quiet   = !sig_enable && !test_mode;
  assign si_ram_quiet    = !engine_enable && !test_mode;
  assign gamma_ram_quiet = {CONTEXTS{!test_mode}} & ({CONTEXTS{!writer_enable}} | ctx_idle);
  assign sy_ram_quiet    = {NBANKS{!test_mode}}
                           & ({NBANKS{!engine_enable && !source_enable && !builder_enable}}
                              | ~sy_bank_active);
  assign beta_ram_quiet  = {NBANKS{!test_mode}}
                           & ({NBANKS{!engine_enable && !beta_enable}} | ~beta_bank_active);

endmodule
