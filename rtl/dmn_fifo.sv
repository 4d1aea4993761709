// Synchronous FIFO built from flops, first word visible while not empty
module dmn_fifo #(
  parameter int unsigned DEPTH = 4,
  parameter int unsigned WIDTH = 8,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               push,
  input  logic [WIDTH-1:0]   push_data,
  output logic               full,
  input  logic               pop,
  output logic [WIDTH-1:0]   pop_data,
  output logic               empty,
  output logic [COUNT_W-1:0] count
);

  // Larger arrays belong in a RAM wrapper, which maps them to macros
  localparam int unsigned FLOP_MAX_BITS = 4096;

  if (DEPTH * WIDTH > FLOP_MAX_BITS || DEPTH < 1) begin : g_bad_size
    $error("dmn_fifo: %0d x %0d does not fit in flops", DEPTH, WIDTH);
  end

  logic [WIDTH-1:0]   fifo_mem_q[DEPTH];
  logic [PTR_W-1:0]   fifo_wr_ptr_q;
  logic [PTR_W-1:0]   fifo_rd_ptr_q;
  logic [COUNT_W-1:0] fifo_count_q;
  logic               fifo_push_fire;
  logic               fifo_pop_fire;

  assign fifo_push_fire = push && !full;
  assign fifo_pop_fire  = pop && !empty;

  assign full     = (fifo_count_q == COUNT_W'(DEPTH));
  assign empty    = (fifo_count_q == '0);
  assign count    = fifo_count_q;
  assign pop_data = fifo_mem_q[fifo_rd_ptr_q];

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // Storage
  always_ff @(posedge clk) begin
    if (fifo_push_fire) begin
      fifo_mem_q[fifo_wr_ptr_q] <= push_data;
    end
  end

  // Pointers and fill level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_count_q  <= '0;
    end else begin
      if (fifo_push_fire) begin
        fifo_wr_ptr_q <= next_ptr(fifo_wr_ptr_q);
      end
      if (fifo_pop_fire) begin
        fifo_rd_ptr_q <= next_ptr(fifo_rd_ptr_q);
      end
      if (fifo_push_fire != fifo_pop_fire) begin
        fifo_count_q <= fifo_push_fire ? fifo_count_q + 1'b1 : fifo_count_q - 1'b1;
      end
    end
  end

endmodule
