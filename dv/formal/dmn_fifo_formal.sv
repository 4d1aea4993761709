// Formal harness of dmn_fifo: order, fill level and flags
module dmn_fifo_formal #(
  parameter  int unsigned DEPTH   = 4,
  parameter  int unsigned WIDTH   = 4,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic             clk,
  input logic             rst_n,
  input logic             push,
  input logic [WIDTH-1:0] push_data,
  input logic             pop,
  input logic             track_start
);

  logic               full;
  logic               empty;
  logic [WIDTH-1:0]   pop_data;
  logic [COUNT_W-1:0] count;

  dmn_fifo #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_data (push_data),
    .full      (full),
    .pop       (pop),
    .pop_data  (pop_data),
    .empty     (empty),
    .count     (count)
  );

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // Fill level from the accepted pushes and pops
  logic               push_fire;
  logic               pop_fire;
  logic [COUNT_W:0]   level_q;

  assign push_fire = push && !full;
  assign pop_fire  = pop && !empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + (COUNT_W + 1)'(push_fire) - (COUNT_W + 1)'(pop_fire);
    end
  end

  // One word, chosen freely among the pushes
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
    .push         (push_fire),
    .push_data    (push_data),
    .pop          (pop_fire),
    .flush        (1'b0),
    .level        (count),
    .track_active (track_active),
    .track_data   (track_data),
    .track_ahead  (track_ahead)
  );

  // Properties
  always_comb begin
    if (rst_n) begin
      level_matches : assert (count == level_q[COUNT_W-1:0] && level_q[COUNT_W] == 1'b0);
      level_bounded : assert (count <= COUNT_W'(DEPTH));
      flags_match : assert ((full == (count == COUNT_W'(DEPTH))) && (empty == (count == '0)));
      tracked_inside : assert (!track_active || (track_ahead < count));
      if (track_active && track_ahead == '0) begin
        order_kept : assert (pop_data == track_data);
      end
    end
  end

endmodule
