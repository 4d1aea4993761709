// Formal harness of dmn_dma_burst_queue: order, fill level and flush
module dmn_dma_burst_queue_formal #(
  parameter  int unsigned DEPTH   = 2,
  parameter  int unsigned WIDTH   = 4,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic             clk,
  input logic             rst_n,
  input logic             push,
  input logic [WIDTH-1:0] push_data,
  input logic             pop,
  input logic             job_flush,
  input logic             track_start
);

  logic             full;
  logic [WIDTH-1:0] head;
  logic             head_valid;
  dmn_pkg::ctx_t    head_ctx_unused;
  logic             holds_unused;
  logic [COUNT_W-1:0] count_unused;
  logic             shift_unused;

  // One context, where a flush empties the queue
  dmn_dma_burst_queue #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .CONTEXTS (1)
  ) u_queue (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .push_data  (push_data),
    .push_ctx   ('0),
    .full       (full),
    .pop        (pop),
    .head       (head),
    .head_ctx   (head_ctx_unused),
    .head_valid (head_valid),
    .holds_ctx  (holds_unused),
    .count      (count_unused),
    .shift      (shift_unused),
    .job_flush  (job_flush)
  );

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // The engines push only with room and pop only a valid head
  always_comb begin
    if (rst_n) begin
      assume (!push || !full);
      assume (!pop || head_valid);
    end
  end

  // Fill level from the pushes and pops
  logic [COUNT_W:0] level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (job_flush) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + (COUNT_W + 1)'(push) - (COUNT_W + 1)'(pop);
    end
  end

  // One entry, chosen freely among the pushes
  logic               track_active;
  logic [WIDTH-1:0]   track_data;
  logic [COUNT_W-1:0] track_ahead;

  dmn_formal_track #(
      .WIDTH   (WIDTH),
      .COUNT_W (COUNT_W)
  ) u_track (
    .clk          (clk),
    .rst_n        (rst_n),
    .track_start  (track_start),
    .push         (push),
    .push_data    (push_data),
    .pop          (pop),
    .flush        (job_flush),
    .level        (COUNT_W'(level_q)),
    .track_active (track_active),
    .track_data   (track_data),
    .track_ahead  (track_ahead)
  );

  // Properties
  always_comb begin
    if (rst_n) begin
      level_bounded : assert (level_q <= (COUNT_W + 1)'(DEPTH));
      flags_match : assert ((full == (level_q == (COUNT_W + 1)'(DEPTH)))
                            && (head_valid == (level_q != '0)));
      tracked_inside : assert (!track_active || (track_ahead < COUNT_W'(level_q)));
      if (track_active && track_ahead == '0) begin
        order_kept : assert (head == track_data);
      end
    end
  end

endmodule
