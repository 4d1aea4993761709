// Contexts of the bursts of one DMA client that await their data or their
// response, oldest first. Responses of one ID come back in order, so the
// head names the burst at the response stage and the entry behind it the
// burst whose response may be on the bus in the same cycle.
module dmn_dma_ctx_track
  import dmn_pkg::*;
#(
  parameter  int unsigned DEPTH    = 8,
  parameter  int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  localparam int unsigned TRACK_COUNT_W  = $clog2(DEPTH + 1)
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              push,
  input  ctx_t                              push_ctx,
  input  logic                              pop,
  output ctx_t                              head_ctx,
  output ctx_t                              bus_ctx,
  output logic [CONTEXTS-1:0][TRACK_COUNT_W-1:0]  ctx_count
);

  ctx_t [DEPTH-1:0]   ctx_q;
  logic [TRACK_COUNT_W-1:0] count_q;

  assign head_ctx = ctx_q[0];
  assign bus_ctx  = (pop && (DEPTH > 1)) ? ctx_q[1] : ctx_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q   <= '0;
      count_q <= '0;
    end else if (push || pop) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (pop && (slot + 1 < DEPTH)) begin
          ctx_q[slot] <= ctx_q[slot+1];
        end
        if (push && (pop ? (count_q == TRACK_COUNT_W'(slot + 1)) : (count_q == TRACK_COUNT_W'(slot)))) begin
          ctx_q[slot] <= push_ctx;
        end
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_comb begin
    ctx_count = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (TRACK_COUNT_W'(slot) < count_q) begin
        ctx_count[ctx_q[slot]] = ctx_count[ctx_q[slot]] + 1'b1;
      end
    end
  end

endmodule
