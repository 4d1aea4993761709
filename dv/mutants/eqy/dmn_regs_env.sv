// The register file as the block drives and reads it, for equivalence proofs.
// The APB master enters an access phase only after a setup phase, holds the
// address, direction, write data and strobes of the setup phase through it,
// and reads PRDATA only as the transfer completes. The job and power
// controllers ignore halt_clear in the first cycle after reset, so it is shown
// from the second cycle on.
module dmn_regs_env
  import dmn_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  input  logic [31:0]           apb_pwdata,
  input  logic [3:0]            apb_pstrb,
  input  logic [2:0]            apb_pprot,
  output logic [31:0]           apb_prdata,
  output logic                  apb_pready,
  output logic                  apb_pslverr,
  input  logic                  build_sample,
  output host_cfg_t             host_cfg,
  output logic                  ring_reset,
  output logic                  cq_reset,
  output logic                  abort_valid,
  output ring_ptr_t             abort_ptr,
  output logic                  halt_clear,
  input  logic                  enable_clear,
  input  host_status_t          host_status,
  input  host_events_t          host_events,
  input  job_params_t           job_params,
  input  ctx_status_t [CONTEXTS-1:0] ctx_status,
  input  job_params_t [CONTEXTS-1:0] ctx_params,
  input  sig_set_t              sig_set,
  output logic                  irq
);

  logic                  hold_write_q;
  logic [APB_ADDR_W-1:0] hold_paddr_q;
  logic [31:0]           hold_pwdata_q;
  logic [3:0]            hold_pstrb_q;
  logic                  hold_access;
  logic                  access_legal_q;
  logic                  access_enable;
  logic [31:0]           regs_prdata;
  logic                  started_q;
  logic                  regs_halt_clear;

  // Setup phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_write_q  <= 1'b0;
      hold_paddr_q  <= '0;
      hold_pwdata_q <= '0;
      hold_pstrb_q  <= '0;
    end else if (apb_psel && !access_enable) begin
      hold_write_q  <= apb_pwrite;
      hold_paddr_q  <= apb_paddr;
      hold_pwdata_q <= apb_pwdata;
      hold_pstrb_q  <= apb_pstrb;
    end
  end

  // Access phase after a setup phase, or while PREADY is low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_legal_q <= 1'b0;
    end else begin
      access_legal_q <= apb_psel && (!access_enable || !apb_pready);
    end
  end

  assign access_enable = apb_penable && access_legal_q;
  assign hold_access   = apb_psel && access_enable;
  assign apb_prdata    = (hold_access && apb_pready) ? regs_prdata : '0;

  // First cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign halt_clear = regs_halt_clear && started_q;

  dmn_regs u_regs (
    .clk          (clk),
    .rst_n        (rst_n),
    .apb_psel     (apb_psel),
    .apb_penable  (access_enable),
    .apb_pwrite   (hold_access ? hold_write_q : apb_pwrite),
    .apb_paddr    (hold_access ? hold_paddr_q : apb_paddr),
    .apb_pwdata   (hold_access ? hold_pwdata_q : apb_pwdata),
    .apb_pstrb    (hold_access ? hold_pstrb_q : apb_pstrb),
    .apb_pprot    (apb_pprot),
    .apb_prdata   (regs_prdata),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
    .build_sample (build_sample),
    .host_cfg     (host_cfg),
    .ring_reset   (ring_reset),
    .cq_reset     (cq_reset),
    .abort_valid  (abort_valid),
    .abort_ptr    (abort_ptr),
    .halt_clear   (regs_halt_clear),
    .enable_clear (enable_clear),
    .host_status  (host_status),
    .host_events  (host_events),
    .job_params   (job_params),
    .ctx_status   (ctx_status),
    .ctx_params   (ctx_params),
    .sig_set      (sig_set),
    .irq          (irq)
  );

endmodule
