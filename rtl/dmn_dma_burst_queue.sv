// Cut bursts of one DMA client waiting for a grant. The entries shift
// towards the head, so the burst the arbiter looks at always comes straight
// from a flop. With one context a flush empties the queue. With two, each
// entry keeps its context and a live bit, a flush clears the live bits of its
// context, and a dead entry that reaches the head is dropped there.
module dmn_dma_burst_queue
  import dmn_pkg::*;
#(
  parameter  int unsigned DEPTH    = 2,
  parameter  int unsigned WIDTH    = 8,
  parameter  int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  localparam int unsigned QUEUE_COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                push,
  input  logic [WIDTH-1:0]    push_data,
  input  ctx_t                push_ctx,
  output logic                full,
  input  logic                pop,
  output logic [WIDTH-1:0]    head,
  output ctx_t                head_ctx,
  output logic                head_valid,
  output logic [CONTEXTS-1:0] holds_ctx,
  output logic [QUEUE_COUNT_W-1:0] count,
  output logic                shift,
  input  logic [CONTEXTS-1:0] job_flush
);

  if (DEPTH < 1) begin : g_bad_depth
    $error("dmn_dma_burst_queue: depth %0d, at least 1 is needed", DEPTH);
  end

  logic [WIDTH-1:0]   entry_q[DEPTH];
  logic [WIDTH-1:0]   entry_next[DEPTH];
  logic [QUEUE_COUNT_W-1:0] count_q;

  assign full = (count_q == QUEUE_COUNT_W'(DEPTH));
  assign head  = entry_q[0];
  assign count = count_q;

  // Shift on a pop; a push lands behind the last entry left
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      entry_next[slot] = entry_q[slot];
    end
    if (shift) begin
      for (int slot = 0; slot + 1 < DEPTH; slot++) begin
        entry_next[slot] = entry_q[slot+1];
      end
    end
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push && (shift ? (count_q == QUEUE_COUNT_W'(slot + 1)) : (count_q == QUEUE_COUNT_W'(slot)))) begin
        entry_next[slot] = push_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        entry_q[slot] <= '0;
      end
    end else if (push || shift) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        entry_q[slot] <= entry_next[slot];
      end
    end
  end

  if (CONTEXTS == 1) begin : g_one_ctx
    ctx_t push_ctx_unused;

    assign push_ctx_unused = push_ctx;
    assign shift           = pop;
    assign head_ctx        = '0;
    assign head_valid      = (count_q != '0);
    assign holds_ctx       = head_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (job_flush[0]) begin
        count_q <= '0;
      end else if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end else begin : g_ctx
    ctx_t [DEPTH-1:0] ctx_q;
    logic [DEPTH-1:0] live_q;
    ctx_t [DEPTH-1:0] ctx_next;
    logic [DEPTH-1:0] live_next;
    logic             head_dead;

    // A dead head leaves on its own, as if granted
    assign head_dead  = (count_q != '0) && !live_q[0];
    assign shift      = pop || head_dead;
    assign head_ctx   = ctx_q[0];
    assign head_valid = (count_q != '0) && live_q[0];

    always_comb begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        ctx_next[slot]  = ctx_q[slot];
        live_next[slot] = live_q[slot];
      end
      if (shift) begin
        for (int slot = 0; slot + 1 < DEPTH; slot++) begin
          ctx_next[slot]  = ctx_q[slot+1];
          live_next[slot] = live_q[slot+1];
        end
      end
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (push && (shift ? (count_q == QUEUE_COUNT_W'(slot + 1)) : (count_q == QUEUE_COUNT_W'(slot)))) begin
          ctx_next[slot]  = push_ctx;
          live_next[slot] = 1'b1;
        end
        if (job_flush[ctx_next[slot]]) begin
          live_next[slot] = 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_q   <= '0;
        live_q  <= '0;
        count_q <= '0;
      end else begin
        ctx_q  <= ctx_next;
        live_q <= live_next;
        if (push != shift) begin
          count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
        end
      end
    end

    always_comb begin
      holds_ctx = '0;
      for (int slot = 0; slot < DEPTH; slot++) begin
        if ((QUEUE_COUNT_W'(slot) < count_q) && live_q[slot]) begin
          holds_ctx[ctx_q[slot]] = 1'b1;
        end
      end
    end
  end

endmodule
