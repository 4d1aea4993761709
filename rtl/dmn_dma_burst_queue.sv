// Cut bursts of one DMA client waiting for a grant. The entries shift
// towards the head, so the burst the arbiter looks at always comes straight
// from a flop. A flush empties the queue.
module dmn_dma_burst_queue #(
  parameter  int unsigned DEPTH   = 2,
  parameter  int unsigned WIDTH   = 8,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push,
  input  logic [WIDTH-1:0] push_data,
  output logic             full,
  input  logic             pop,
  output logic [WIDTH-1:0] head,
  output logic             head_valid,
  input  logic             job_flush
);

  if (DEPTH < 1) begin : g_bad_depth
    $error("dmn_dma_burst_queue: depth %0d, at least 1 is needed", DEPTH);
  end

  logic [WIDTH-1:0]   entry_q[DEPTH];
  logic [WIDTH-1:0]   entry_next[DEPTH];
  logic [COUNT_W-1:0] count_q;

  assign full       = (count_q == COUNT_W'(DEPTH));
  assign head_valid = (count_q != '0);
  assign head       = entry_q[0];

  // Shift on a pop; a push lands behind the last entry left
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      entry_next[slot] = entry_q[slot];
    end
    if (pop) begin
      for (int slot = 0; slot + 1 < DEPTH; slot++) begin
        entry_next[slot] = entry_q[slot+1];
      end
    end
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push && (pop ? (count_q == COUNT_W'(slot + 1)) : (count_q == COUNT_W'(slot)))) begin
        entry_next[slot] = push_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        entry_q[slot] <= '0;
      end
    end else if (push || pop) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        entry_q[slot] <= entry_next[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (job_flush) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

endmodule
