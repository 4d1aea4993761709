// Power controller rules at its own ports: events open gates, idle closes them, quiet RAMs
module dmn_power_ctrl_checker
  import dmn_pkg::*;
#(
  parameter bit BUILDER_GATE = 1'b0
) (
  input logic         clk,
  input logic         rst_n,
  input logic         test_mode,
  input logic         host_write,
  input logic         ring_reset,
  input logic         cq_reset,
  input logic         abort_valid,
  input logic         halt_clear,
  input host_cfg_t    host_cfg,
  input host_status_t host_status,
  input logic         ctrl_pulse,
  input logic         load_start,
  input logic         engine_start,
  input logic         results_start,
  input logic         job_flush,
  input logic         dma_error_clear,
  input logic         dma_idle,
  input logic         dma_request,
  input logic         dma_read_pending,
  input logic         axi_response,
  input logic         sig_busy,
  input logic         sig_engine_read,
  input logic         source_busy,
  input logic         source_event,
  input logic         builder_busy,
  input logic         builder_event,
  input logic         engine_busy,
  input logic         engine_done,
  input logic         engine_event,
  input logic         engine_inflight,
  input logic         writer_busy,
  input logic         writer_engine_access,
  input logic         builder_clk,
  input logic         ctrl_enable,
  input logic         dma_enable,
  input logic         sig_enable,
  input logic         source_enable,
  input logic         builder_enable,
  input logic         engine_enable,
  input logic         writer_enable,
  input logic         sig_ram_quiet,
  input logic         writer_ram_quiet,
  input logic         si_ram_quiet,
  input logic         sy_ram_quiet
);

  logic unused_fields;

  assign unused_fields = ^{host_cfg, host_status};

  // First cycle after reset, in which every gate is open
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // Activity of each unit, a register write counting in the cycle after
  logic host_write_q;
  logic work_queued;
  logic ctrl_active;
  logic dma_active;
  logic sig_active;
  logic source_active;
  logic builder_active;
  logic engine_active;
  logic writer_active;
  logic block_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_write_q <= 1'b0;
    end else begin
      host_write_q <= host_write;
    end
  end

  assign work_queued = host_cfg.enable && !host_status.halted && (host_cfg.ring_size != '0)
                    && (host_status.ring_head != host_cfg.ring_tail);
  assign ctrl_active = !started_q || host_write_q || ring_reset || cq_reset || abort_valid
                    || halt_clear || ctrl_pulse || host_status.busy || work_queued;
  assign dma_active = !started_q || dma_request || axi_response || job_flush || dma_error_clear
                   || !dma_idle || dma_read_pending;
  assign sig_active = !started_q || load_start || job_flush || sig_engine_read || sig_busy;
  assign source_active = !started_q || load_start || job_flush || source_event || source_busy;
  assign builder_active = BUILDER_GATE && (!started_q || load_start || job_flush || builder_event
                       || builder_busy);
  assign engine_active = !started_q || engine_start || job_flush || engine_event || engine_done
                      || engine_busy || engine_inflight;
  assign writer_active = !started_q || results_start || job_flush || writer_engine_access
                      || writer_busy;
  assign block_idle = !(ctrl_active || dma_active || sig_active || source_active || builder_active
                     || engine_active || writer_active || test_mode);

  // Proved on this module in dv/formal
  power_events_open_gates :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!ctrl_active || ctrl_enable) && (!dma_active || dma_enable) && (!sig_active || sig_enable)
    && (!source_active || source_enable) && (!builder_active || builder_enable)
    && (!engine_active || engine_enable) && (!writer_active || writer_enable))
  else $error("dmn_power_ctrl_checker: unit gated in a cycle with an event or work for it");

  power_no_builder_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    BUILDER_GATE || (!builder_enable && !builder_clk))
  else $error("dmn_power_ctrl_checker: builder clock running in a top without a builder gate");

  power_idle_closes_gates :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_idle |-> !ctrl_enable && !dma_enable && !sig_enable && !source_enable
    && !builder_enable && !engine_enable && !writer_enable)
  else $error("dmn_power_ctrl_checker: gate open in an idle cycle");

  power_idle_closes_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
    !engine_active && !test_mode |-> !engine_enable)
  else $error("dmn_power_ctrl_checker: engine gate open with no engine event, work or token");

  power_quiet_units_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!sig_ram_quiet || (!sig_enable && !sig_engine_read))
    && (!writer_ram_quiet || (!writer_enable && !writer_engine_access))
    && (!si_ram_quiet || !engine_enable)
    && (!sy_ram_quiet || (!engine_enable && !source_enable && !builder_enable))
    && (!test_mode || (!sig_ram_quiet && !writer_ram_quiet && !si_ram_quiet && !sy_ram_quiet)))
  else $error("dmn_power_ctrl_checker: RAM quiet while a unit driving it is clocked");

endmodule
