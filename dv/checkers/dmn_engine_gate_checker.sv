// Engine clock gate against the engine's own stages, checked on the free clock of the core
module dmn_engine_gate_checker
  import dmn_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic test_mode,

  // Gate enable and the terms it is made of
  input logic engine_enable,
  input logic engine_busy,
  input logic engine_done,
  input logic engine_inflight,

  // Valid bits outside the lanes, one flag a group
  input logic sequencer_valid,
  input logic token_valid,
  input logic sy_mem_valid,
  input logic si_mem_valid,
  input logic bcast_valid,
  input logic array_valid,
  input logic tree_valid,
  input logic scalar_valid
);

  // Lanes and columns. A bind cannot loop over them, so we read them by
  // name from the core the checker is bound into.
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] column_valid;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_valid[lane] = (u_engine.u_array.g_lane[lane].u_lane.role_valid_q != '0)
        || u_engine.u_array.g_lane[lane].u_lane.pp_load_q
        || u_engine.u_array.g_lane[lane].u_lane.save_load_q
        || u_engine.u_array.g_lane[lane].u_lane.pre_load_q
        || u_engine.u_array.g_lane[lane].u_lane.add_product_q
        || u_engine.u_array.g_lane[lane].u_lane.term_saturated_q
        || u_engine.u_array.g_lane[lane].u_lane.scale_saturated_q
        || u_engine.u_array.g_lane[lane].u_lane.mirror_own_q
        || u_engine.u_array.g_lane[lane].u_lane.mirror_partner_q;
    assign column_valid[lane] = u_engine.u_array.g_lane[lane].u_column.b_saturated_q != '0;
  end

  logic [9:0] stage_valid;

  assign stage_valid = {
    sequencer_valid,
    token_valid,
    sy_mem_valid,
    si_mem_valid,
    bcast_valid,
    array_valid,
    lane_valid != '0,
    column_valid != '0,
    tree_valid,
    scalar_valid
  };

  // A closed gate clocks no edge at the end of the cycle, so every stage
  // must be empty in it
  engine_gate_closed_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !engine_enable && !test_mode |-> stage_valid == '0)
  else
    $error(
        "dmn_engine_gate_checker: engine gate closed with stages set (sequencer, token, Σ_y, Σ⁻¹, broadcast, array, lanes, columns, tree, scalar: %b)",
        stage_valid
    );

  // The same from the engine's own flags, so that an event in the cycle
  // cannot hide a gap in the indication
  engine_inflight_conservative :
  assert property (@(posedge clk) disable iff (!rst_n)
    !engine_inflight && !engine_busy && !engine_done |-> stage_valid == '0)
  else
    $error(
        "dmn_engine_gate_checker: engine in-flight indication low with stages set (%b)", stage_valid
    );

endmodule

bind dmn_core dmn_engine_gate_checker u_engine_gate_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .test_mode      (test_mode),
  .engine_enable  (u_power.engine_enable),
  .engine_busy    (engine_busy != '0),
  .engine_done    (engine_done != '0),
  .engine_inflight(engine_inflight),
  .sequencer_valid(u_engine.g_sequencer[0].u_sequencer.token_q.valid
                   || u_engine.g_sequencer[0].u_sequencer.done_q
                   || u_engine.g_sequencer[0].u_sequencer.gamma_rd_q
                   || u_engine.g_sequencer[0].u_sequencer.gamma_wait_q
                   || u_engine.g_sequencer[0].u_sequencer.gamma_wr_valid_q
                   || u_engine.g_sequencer[0].u_sequencer.rec_valid_q
                   || u_engine.g_sequencer[CONTEXTS-1].u_sequencer.token_q.valid
                   || u_engine.g_sequencer[CONTEXTS-1].u_sequencer.done_q
                   || u_engine.g_sequencer[CONTEXTS-1].u_sequencer.gamma_rd_q
                   || u_engine.g_sequencer[CONTEXTS-1].u_sequencer.gamma_wait_q
                   || u_engine.g_sequencer[CONTEXTS-1].u_sequencer.gamma_wr_valid_q
                   || u_engine.g_sequencer[CONTEXTS-1].u_sequencer.rec_valid_q),
  .token_valid    (u_engine.u_token.valid_q != '0),
  .sy_mem_valid   ((u_engine.g_sy_mem[0].u_sy_mem.u_token.valid_q != '0)
                   || (u_engine.g_sy_mem[NBANKS > 2 ? 1 : 0].u_sy_mem.u_token.valid_q != '0)
                   || (u_engine.g_sy_mem[NBANKS > 2 ? 2 : 0].u_sy_mem.u_token.valid_q != '0)
                   || (u_engine.g_sy_mem[NBANKS-1].u_sy_mem.u_token.valid_q != '0)),
  .si_mem_valid   (u_engine.u_si_mem.u_token.valid_q != '0),
  .bcast_valid    ((u_engine.u_row_bcast.u_token.valid_q != '0)
                   || u_engine.u_row_bcast.saturated_q),
  .array_valid    ((u_engine.u_array.code_valid_q != '0) || u_engine.u_array.saturated_q),
  .tree_valid     (u_engine.u_tree.u_token.valid_q != '0),
  .scalar_valid   (u_engine.g_scalar[0].u_scalar.busy
                   || u_engine.g_scalar[0].u_scalar.prep_valid
                   || u_engine.g_scalar[0].u_scalar.d_valid
                   || u_engine.g_scalar[0].u_scalar.result_valid
                   || u_engine.g_scalar[0].u_scalar.u_native_mul.stage1_valid
                   || u_engine.g_scalar[0].u_scalar.u_native_mul.stage2_valid
                   || u_engine.g_scalar[0].u_scalar.u_native_mul.out_valid
                   || u_engine.g_scalar[0].u_scalar.u_reflected_mul.stage1_valid
                   || u_engine.g_scalar[0].u_scalar.u_reflected_mul.stage2_valid
                   || u_engine.g_scalar[0].u_scalar.u_reflected_mul.out_valid
                   || u_engine.g_scalar[0].u_scalar.u_combine.u_shared_mul.stage1_valid
                   || u_engine.g_scalar[0].u_scalar.u_combine.u_shared_mul.stage2_valid
                   || u_engine.g_scalar[0].u_scalar.u_combine.u_shared_mul.out_valid
                   || (u_engine.g_scalar[0].u_scalar.u_combine.u_divider.stage_valid != '0)
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.busy
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.prep_valid
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.d_valid
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.result_valid
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.u_native_mul.stage1_valid
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.u_native_mul.stage2_valid
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.u_native_mul.out_valid
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.u_reflected_mul.stage1_valid
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.u_reflected_mul.stage2_valid
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.u_reflected_mul.out_valid
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.u_combine.u_shared_mul.stage1_valid
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.u_combine.u_shared_mul.stage2_valid
                   || u_engine.g_scalar[CONTEXTS-1].u_scalar.u_combine.u_shared_mul.out_valid
                   || (u_engine.g_scalar[CONTEXTS-1].u_scalar.u_combine.u_divider.stage_valid != '0))
);
