// One entry of an in-order queue, chosen freely at its push, with the
// number of entries still ahead of it. A flush forgets it.
module dmn_formal_track #(
  parameter int unsigned WIDTH   = 4,
  parameter int unsigned COUNT_W = 3
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               track_start,
  input  logic               push,
  input  logic [WIDTH-1:0]   push_data,
  input  logic               pop,
  input  logic               flush,
  input  logic [COUNT_W-1:0] level,
  output logic               track_active,
  output logic [WIDTH-1:0]   track_data,
  output logic [COUNT_W-1:0] track_ahead
);

  logic               active_q;
  logic [WIDTH-1:0]   data_q;
  logic [COUNT_W-1:0] ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      data_q   <= '0;
      ahead_q  <= '0;
    end else if (flush) begin
      active_q <= 1'b0;
    end else if (push && track_start && !active_q) begin
      active_q <= 1'b1;
      data_q   <= push_data;
      ahead_q  <= level - COUNT_W'(pop);
    end else if (active_q && pop) begin
      if (ahead_q == '0) begin
        active_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  assign track_active = active_q;
  assign track_data   = data_q;
  assign track_ahead  = ahead_q;

endmodule
