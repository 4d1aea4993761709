// Clock gates of the sample source, checked on the free clock of the sample top
module dmn_source_gate_checker (
  input logic clk,
  input logic rst_n,
  input logic test_mode,

  // Gate enables, and the builder gate's latched enable
  input logic front_enable,
  input logic builder_enable,
  input logic builder_open,

  // Stream and front end
  input logic smp_tvalid,
  input logic smp_tready,
  input logic smp_tlast,
  input logic stream_enable,
  input logic owed,
  input logic filling,
  input logic beat_taken,
  input logic owed_tlast,
  input logic sample_valid,
  input logic fill_error,

  // Job control, builder and engine
  input logic fill_start,
  input logic job_flush,
  input logic job_end,
  input logic frame_push,
  input logic builder_busy,
  input logic engine_write_last,
  input logic engine_saturated
);

  logic job_event;
  logic front_work;
  logic builder_work;

  assign job_event     = fill_start || job_flush || job_end || frame_push;
  assign front_work    = filling || sample_valid || fill_error;
  assign builder_work  = builder_busy || engine_write_last || engine_saturated;

  // Every beat that changes the front end's state, and the clear of the
  // owed count by a disabled stream, reaches it on an open gate
  front_events_open_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    (job_event || front_work || beat_taken || owed_tlast || (owed && !stream_enable))
    |-> front_enable)
  else $error("dmn_source_gate_checker: front-end event with its gate closed");

  builder_events_open_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fill_start || job_flush || beat_taken || filling || sample_valid || builder_work)
    |-> builder_enable)
  else $error("dmn_source_gate_checker: builder event with its gate closed");

  // A frame dropped with no job on the source clocks nothing but its tlast
  owed_frame_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
    owed && stream_enable && !job_event && !front_work && !builder_work && !test_mode
    && !(smp_tvalid && smp_tlast)
    |-> !front_enable && !builder_enable)
  else $error("dmn_source_gate_checker: gate open while an owed frame waits (front %0d, builder %0d)",
              front_enable, builder_enable);

  test_mode_opens_builder :
  assert property (@(posedge clk) disable iff (!rst_n) test_mode |-> builder_open)
  else $error("dmn_source_gate_checker: test_mode high with the builder's gate closed");

endmodule

bind dmn_top_sample dmn_source_gate_checker u_source_gate_checker (
  .clk              (clk),
  .rst_n            (rst_n_sync),
  .test_mode        (test_mode),
  .front_enable     (u_core.u_power.source_enable),
  .builder_enable   (u_core.u_power.builder_enable),
  .builder_open     (u_core.u_power.g_builder.u_builder_gate.enable_latched),
  .smp_tvalid       (port_valid),
  .smp_tready       (port_ready),
  .smp_tlast        (port_last),
  .stream_enable    (stream_enable),
  .owed             (u_stream_rx.drops_any),
  .filling          (u_stream_rx.fill_q != '0),
  .beat_taken       (u_stream_rx.beat_take),
  .owed_tlast       (u_stream_rx.beat_drop_last),
  .sample_valid     (sample_valid),
  .fill_error       (ctx_fill_error != '0),
  .fill_start       (ctx_fill_start != '0),
  .job_flush        (ctx_job_flush != '0),
  .job_end          (ctx_job_end != '0),
  .frame_push       (frame_push),
  .builder_busy     (builder_busy),
  .engine_write_last(engine_write_last),
  .engine_saturated (engine_saturated)
);
