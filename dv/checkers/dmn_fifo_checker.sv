// FIFO usage and fill-level checks, bound to every dmn_fifo
// Checker code counts its failures in place and samples the reset in its
// assertions, which the RTL lint rules would flag
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dmn_fifo_checker #(
  parameter int unsigned DEPTH = 4,
  parameter int unsigned WIDTH = 8,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               push,
  input logic [WIDTH-1:0]   push_data,
  input logic               full,
  input logic               pop,
  input logic [WIDTH-1:0]   pop_data,
  input logic               empty,
  input logic [COUNT_W-1:0] count
);

  int unsigned expected_count;

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // Usage
  push_when_full: assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
    else begin
      failures++;
      $error("dmn_fifo_checker: push into a full FIFO (%0d x %0d) at %m", DEPTH, WIDTH);
    end

  pop_when_empty: assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
    else begin
      failures++;
      $error("dmn_fifo_checker: pop from an empty FIFO (%0d x %0d) at %m", DEPTH, WIDTH);
    end

  // Flags agree with the level
  flags_match: assert property (@(posedge clk) disable iff (!rst_n)
    (full == (count == COUNT_W'(DEPTH))) && (empty == (count == '0)) && (count <= COUNT_W'(DEPTH)))
    else begin
      failures++;
      $error("dmn_fifo_checker: count %0d, full %0d, empty %0d at %m", count, full, empty);
    end

  // Level follows the accepted pushes and pops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_count <= 0;
    end else begin
      if (int'(count) != expected_count) begin
        failures++;
        $error("dmn_fifo_checker: count %0d, expected %0d at %m", count, expected_count);
      end
      expected_count <= expected_count + ((push && !full) ? 1 : 0) - ((pop && !empty) ? 1 : 0);
    end
  end

  // Order, as proved under dv/formal: the first word is the oldest pushed
  logic [WIDTH-1:0] words[$];
  logic [WIDTH-1:0] oldest;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words.delete();
    end else begin
      if (pop && !empty && words.size() != 0) begin
        void'(words.pop_front());
      end
      if (push && !full) begin
        words.push_back(push_data);
      end
    end
    oldest = (words.size() != 0) ? words[0] : '0;
  end

  order_kept: assert property (@(posedge clk) disable iff (!rst_n)
    !empty |-> (pop_data == oldest))
    else begin
      failures++;
      $error("dmn_fifo_checker: first word %h, oldest pushed %h at %m", pop_data, oldest);
    end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
