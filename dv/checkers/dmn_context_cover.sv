// Cover points of the two job contexts
module dmn_context_cover
  import dmn_pkg::*;
#(
  localparam int unsigned DROPS_W = RING_IDX_W,
  localparam int unsigned OWNER_W = 1 + CTX_W + DROPS_W
) (
  input logic                          clk,
  input logic                          rst_n,
  input ctx_status_t [1:0]             ctx_status,
  input logic        [1:0]             holds_job,
  input logic        [1:0]             set_waiting,
  input ctx_t                          older_ctx,
  input logic        [1:0]             cpl_ready,
  input logic        [1:0]             cpl_issue,
  input logic                          cq_has_room,
  input logic        [1:0]             abort_take,
  input logic        [1:0]             error_take,
  input logic        [1:0]             dma_error,
  input ctx_t                          load_ctx,
  input logic                          join_load,
  input token_t                        issue_token,
  input token_t                        engine_token,
  input logic        [1:0]             pass_req,
  input logic        [1:0]             pass_grant,
  input logic                          src_window_valid,
  input logic                          frame_push,
  input logic                          frame_push_drop,
  input ctx_t                          frame_push_ctx,
  input logic        [1:0][OWNER_W-1:0] owners,
  input logic        [DROPS_W-1:0]     tail_drops
);

  job_phase_e phase0;
  job_phase_e phase1;

  assign phase0 = ctx_status[0].phase;
  assign phase1 = ctx_status[1].phase;

  // Pass kinds, told apart by the token that opens or closes the pass. The
  // finalize token closes a fused pass, and the c and chip-load tokens are
  // passes of one token.
  typedef enum logic [2:0] {
    KIND_FUSED,
    KIND_C,
    KIND_SY,
    KIND_LOAD,
    KIND_BUILD,
    KIND_SCALE,
    KIND_NONE
  } pass_kind_e;

  pass_kind_e start_kind;
  pass_kind_e end_kind;

  always_comb begin
    start_kind = KIND_NONE;
    end_kind   = KIND_NONE;
    if (engine_token.valid) begin
      unique case (engine_token.mode)
        PASS_FUSED: start_kind = engine_token.first ? KIND_FUSED : KIND_NONE;
        PASS_FINAL: begin
          if (engine_token.first && engine_token.last) begin
            start_kind = KIND_LOAD;
            end_kind   = KIND_LOAD;
          end else if (engine_token.last) begin
            start_kind = KIND_C;
            end_kind   = KIND_C;
          end else begin
            end_kind = KIND_FUSED;
          end
        end
        PASS_SY: begin
          start_kind = engine_token.first ? KIND_SY : KIND_NONE;
          end_kind   = engine_token.last ? KIND_SY : KIND_NONE;
        end
        PASS_BUILD: begin
          start_kind = engine_token.first ? KIND_BUILD : KIND_NONE;
          end_kind   = engine_token.last ? KIND_BUILD : KIND_NONE;
        end
        PASS_SCALE: begin
          start_kind = engine_token.first ? KIND_SCALE : KIND_NONE;
          end_kind   = engine_token.last ? KIND_SCALE : KIND_NONE;
        end
        default: ;
      endcase
    end
  end

  pass_kind_e ended_kind_q;
  ctx_t       ended_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_kind_q <= KIND_NONE;
      ended_ctx_q  <= '0;
    end else begin
      ended_kind_q <= end_kind;
      ended_ctx_q  <= engine_token.ctx;
    end
  end

  // One point for each pair of phases, in either order
`define DMN_PHASES(name, first, second) \
  cover_phases_``name : cover property (@(posedge clk) disable iff (!rst_n) \
    ((phase0 == first) && (phase1 == second)) || ((phase0 == second) && (phase1 == first)));

  // A pass of one kind and context, and in the next cycle the first token
  // of a pass of another kind or context
`define DMN_PASSES(name, first, first_ctx, next, next_ctx) \
  cover_``name : cover property (@(posedge clk) disable iff (!rst_n) \
    (ended_kind_q == first) && (ended_ctx_q == ctx_t'(first_ctx)) \
    && (start_kind == next) && (engine_token.ctx == ctx_t'(next_ctx)));

  // Both contexts at once
  `DMN_PHASES(fetch_load, PHASE_FETCH, PHASE_LOAD)
  `DMN_PHASES(fetch_sweep, PHASE_FETCH, PHASE_SWEEP)
  `DMN_PHASES(fetch_complete, PHASE_FETCH, PHASE_COMPLETE)
  `DMN_PHASES(check_load, PHASE_CHECK, PHASE_LOAD)
  `DMN_PHASES(check_sweep, PHASE_CHECK, PHASE_SWEEP)
  `DMN_PHASES(load_load, PHASE_LOAD, PHASE_LOAD)
  `DMN_PHASES(load_sweep, PHASE_LOAD, PHASE_SWEEP)
  `DMN_PHASES(load_drain, PHASE_LOAD, PHASE_DRAIN)
  `DMN_PHASES(load_complete, PHASE_LOAD, PHASE_COMPLETE)
  `DMN_PHASES(load_set_wait, PHASE_LOAD, PHASE_SET_WAIT)
  `DMN_PHASES(sweep_sweep, PHASE_SWEEP, PHASE_SWEEP)
  `DMN_PHASES(sweep_results, PHASE_SWEEP, PHASE_RESULTS)
  `DMN_PHASES(sweep_drain, PHASE_SWEEP, PHASE_DRAIN)
  `DMN_PHASES(sweep_complete, PHASE_SWEEP, PHASE_COMPLETE)
  `DMN_PHASES(sweep_cq_wait, PHASE_SWEEP, PHASE_CQ_WAIT)
  `DMN_PHASES(sweep_set_wait, PHASE_SWEEP, PHASE_SET_WAIT)
  `DMN_PHASES(results_complete, PHASE_RESULTS, PHASE_COMPLETE)
  `DMN_PHASES(results_cq_wait, PHASE_RESULTS, PHASE_CQ_WAIT)
  `DMN_PHASES(results_set_wait, PHASE_RESULTS, PHASE_SET_WAIT)
  `DMN_PHASES(drain_cq_wait, PHASE_DRAIN, PHASE_CQ_WAIT)
  `DMN_PHASES(drain_set_wait, PHASE_DRAIN, PHASE_SET_WAIT)
  `DMN_PHASES(complete_complete, PHASE_COMPLETE, PHASE_COMPLETE)
  `DMN_PHASES(complete_halted, PHASE_COMPLETE, PHASE_HALTED)
  `DMN_PHASES(complete_set_wait, PHASE_COMPLETE, PHASE_SET_WAIT)
  `DMN_PHASES(cq_wait_cq_wait, PHASE_CQ_WAIT, PHASE_CQ_WAIT)
  `DMN_PHASES(cq_wait_set_wait, PHASE_CQ_WAIT, PHASE_SET_WAIT)
  `DMN_PHASES(halted_halted, PHASE_HALTED, PHASE_HALTED)

  // Passes of the two contexts back to back, and a context's c token
  // followed at once by its own Σ_y pass
  `DMN_PASSES(fused0_then_fused1, KIND_FUSED, 0, KIND_FUSED, 1)
  `DMN_PASSES(fused1_then_fused0, KIND_FUSED, 1, KIND_FUSED, 0)
  `DMN_PASSES(fused0_then_c1, KIND_FUSED, 0, KIND_C, 1)
  `DMN_PASSES(fused1_then_c0, KIND_FUSED, 1, KIND_C, 0)
  `DMN_PASSES(fused0_then_sy1, KIND_FUSED, 0, KIND_SY, 1)
  `DMN_PASSES(fused1_then_sy0, KIND_FUSED, 1, KIND_SY, 0)
  `DMN_PASSES(c0_then_fused1, KIND_C, 0, KIND_FUSED, 1)
  `DMN_PASSES(c1_then_fused0, KIND_C, 1, KIND_FUSED, 0)
  `DMN_PASSES(c0_then_sy0, KIND_C, 0, KIND_SY, 0)
  `DMN_PASSES(c1_then_sy1, KIND_C, 1, KIND_SY, 1)
  `DMN_PASSES(sy0_then_fused1, KIND_SY, 0, KIND_FUSED, 1)
  `DMN_PASSES(sy1_then_fused0, KIND_SY, 1, KIND_FUSED, 0)
  `DMN_PASSES(sy0_then_c1, KIND_SY, 0, KIND_C, 1)
  `DMN_PASSES(sy1_then_c0, KIND_SY, 1, KIND_C, 0)

  // Aborts, bus errors and the signature set
  cover_abort0_other_sweeps : cover property (@(posedge clk) disable iff (!rst_n)
    abort_take[0] && (phase1 == PHASE_SWEEP));

  cover_abort1_other_sweeps : cover property (@(posedge clk) disable iff (!rst_n)
    abort_take[1] && (phase0 == PHASE_SWEEP));

  cover_bus_error0 : cover property (@(posedge clk) disable iff (!rst_n)
    error_take[0] && dma_error[0]);

  cover_bus_error1 : cover property (@(posedge clk) disable iff (!rst_n)
    error_take[1] && dma_error[1]);

  cover_set_wait0 : cover property (@(posedge clk) disable iff (!rst_n) set_waiting[0]);

  cover_set_wait1 : cover property (@(posedge clk) disable iff (!rst_n) set_waiting[1]);

  cover_join_load0 : cover property (@(posedge clk) disable iff (!rst_n)
    join_load && (load_ctx == 1'b0));

  cover_join_load1 : cover property (@(posedge clk) disable iff (!rst_n)
    join_load && (load_ctx == 1'b1));

  // Completions
  cover_out_of_order0 : cover property (@(posedge clk) disable iff (!rst_n)
    cpl_issue[0] && holds_job[1] && (older_ctx == 1'b1));

  cover_out_of_order1 : cover property (@(posedge clk) disable iff (!rst_n)
    cpl_issue[1] && holds_job[0] && (older_ctx == 1'b0));

  cover_completions_ready_together : cover property (@(posedge clk) disable iff (!rst_n)
    cpl_ready == 2'b11);

  cover_cq_full_both_finished : cover property (@(posedge clk) disable iff (!rst_n)
    (cpl_ready == 2'b11) && !cq_has_room);

`ifdef DMN_SAMPLE_TOP
  // A request that the arbiter holds back only because the pass would not
  // end before the next build or scale pass of the other context's frame
  cover_build_defers0 : cover property (@(posedge clk) disable iff (!rst_n)
    pass_req[0] && (pass_grant == '0) && !issue_token.valid && src_window_valid);

  cover_build_defers1 : cover property (@(posedge clk) disable iff (!rst_n)
    pass_req[1] && (pass_grant == '0) && !issue_token.valid && src_window_valid);

  // Frame-owner queue
  logic [1:0]              owner_valid;
  logic [1:0][DROPS_W-1:0] owner_drops;

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    assign owner_valid[slot] = owners[slot][OWNER_W-1];
    assign owner_drops[slot] = owners[slot][DROPS_W-1:0];
  end

  cover_owner_push_drop : cover property (@(posedge clk) disable iff (!rst_n)
    frame_push && frame_push_drop);

  cover_owner_push_context0 : cover property (@(posedge clk) disable iff (!rst_n)
    frame_push && !frame_push_drop && (frame_push_ctx == 1'b0));

  cover_owner_push_context1 : cover property (@(posedge clk) disable iff (!rst_n)
    frame_push && !frame_push_drop && (frame_push_ctx == 1'b1));

  cover_owner_drops_ahead : cover property (@(posedge clk) disable iff (!rst_n)
    (owner_valid[0] && (owner_drops[0] != '0)) || (owner_valid[1] && (owner_drops[1] != '0)));

  cover_owner_drop_run : cover property (@(posedge clk) disable iff (!rst_n)
    (owner_valid[0] && (owner_drops[0] > DROPS_W'(1)))
    || (owner_valid[1] && (owner_drops[1] > DROPS_W'(1))) || (tail_drops > DROPS_W'(1)));

  cover_owner_tail_drop : cover property (@(posedge clk) disable iff (!rst_n) tail_drops != '0);
`endif

`undef DMN_PHASES
`undef DMN_PASSES

endmodule
