// Two-operand carry-select adder: each segment above the first adds with a
// carry-in of zero and of one, and the carry out of the segment below picks
// the result, so that no carry chain is longer than one segment. SEGMENTS
// must be at least two.
module dmn_add_select #(
  parameter int unsigned WIDTH    = 60,
  parameter int unsigned SEGMENTS = 2
) (
  input  logic [WIDTH-1:0] in_a,
  input  logic [WIDTH-1:0] in_b,
  output logic [WIDTH-1:0] out_sum
);

  localparam int unsigned SEGMENT_W = (WIDTH + SEGMENTS - 1) / SEGMENTS;

  logic [SEGMENTS-1:1] carry;


  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    localparam int unsigned LOW = segment * SEGMENT_W;
    localparam int unsigned HIGH = (LOW + SEGMENT_W < WIDTH) ? LOW + SEGMENT_W : WIDTH;
    localparam int unsigned SPAN = HIGH - LOW;

    localparam bit LAST = segment == SEGMENTS - 1;

    // The top segment's carry out and the set bit of the carry-in are dropped
    // verilator lint_off UNUSEDSIGNAL
    logic [SPAN:0] sum_zero;
    // verilator lint_on UNUSEDSIGNAL

    assign sum_zero = {1'b0, in_a[HIGH-1:LOW]} + {1'b0, in_b[HIGH-1:LOW]};

    if (segment == 0) begin : g_first
      assign out_sum[HIGH-1:LOW] = sum_zero[SPAN-1:0];
      if (!LAST) begin : g_carry
        assign carry[1] = sum_zero[SPAN];
      end
    end else begin : g_select
      // The carry-in enters through a set bit below the segment, so that this
      // sum does not reuse the one without it
      // verilator lint_off UNUSEDSIGNAL
      logic [SPAN+1:0] sum_one;
      // verilator lint_on UNUSEDSIGNAL

      assign sum_one = {1'b0, in_a[HIGH-1:LOW], 1'b1} + {1'b0, in_b[HIGH-1:LOW], 1'b1};
      assign out_sum[HIGH-1:LOW] = carry[segment] ? sum_one[SPAN:1] : sum_zero[SPAN-1:0];
      if (!LAST) begin : g_carry
        assign carry[segment+1] = carry[segment] ? sum_one[SPAN+1] : sum_zero[SPAN];
      end
    end
  end

endmodule
