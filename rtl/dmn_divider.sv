// Reciprocal of a positive integer as a 32-bit mantissa and an exponent.
// The first stage normalizes x by a binary search for its leading one and
// keeps the top 32 bits xt. Sixteen radix-4 restoring stages then divide
// 2^63 - 1 by xt, two quotient bits a stage, so m = floor((2^63 - 1) / xt)
// leaves after 17 cycles. Every stage takes a new operand each cycle.
module dmn_divider
  import dmn_pkg::*;
#(
  parameter  int unsigned X_W   = 78,
  parameter  int unsigned TAG_W = 1,
  localparam int unsigned EXP_W = $clog2(X_W)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               flush,
  input  logic               in_valid,
  input  logic [  TAG_W-1:0] in_tag,
  input  logic [    X_W-1:0] in_value,
  output logic               out_valid,
  output logic [  TAG_W-1:0] out_tag,
  output logic [RECIP_T-1:0] out_mantissa,
  output logic [  EXP_W-1:0] out_exponent,
  output logic               inflight
);

  localparam int unsigned MANT_W = RECIP_T;
  localparam int unsigned STEPS = MANT_W / 2;
  localparam int unsigned NORM_LEVELS = EXP_W;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [EXP_W-1:0]  exponent;
    logic [MANT_W-1:0] divisor;
    logic [MANT_W-1:0] remainder;
    logic [MANT_W-1:0] quotient;
  } step_t;

  // Normalize: a binary search for the leading one, widest shift first
  logic [X_W-1:0] shifted[NORM_LEVELS+1];
  logic [EXP_W-1:0] zeros_next;
  logic [MANT_W-1:0] divisor_next;

  assign shifted[0] = in_value;

  for (genvar k = 0; k < NORM_LEVELS; k++) begin : g_norm
    localparam int unsigned LEVEL = NORM_LEVELS - 1 - k;
    localparam int unsigned SPAN = 2 ** LEVEL;
    logic top_zero;

    assign top_zero = shifted[k][X_W-1-:SPAN] == '0;
    assign zeros_next[LEVEL] = top_zero;
    assign shifted[k+1] = top_zero ? shifted[k] << SPAN : shifted[k];
  end

  assign divisor_next = shifted[NORM_LEVELS][X_W-1-:MANT_W];

  logic  [STEPS:0] stage_valid;
  step_t           stage_data  [STEPS+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STEPS-1:0], in_valid};
    end
  end

  // The dividend 2^63 - 1 is all ones: its top 31 bits start the remainder
  // and every step shifts in two more ones.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_data[0].tag       <= in_tag;
      stage_data[0].exponent  <= EXP_W'(X_W - 1) - zeros_next;
      stage_data[0].divisor   <= divisor_next;
      stage_data[0].remainder <= {1'b0, {(MANT_W - 1) {1'b1}}};
      stage_data[0].quotient  <= '0;
    end
  end

  // Radix-4 restoring steps
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    step_t              next;
    logic  [MANT_W+1:0] partial;
    logic  [MANT_W+2:0] minus_one;
    logic  [MANT_W+2:0] minus_two;
    logic  [MANT_W+2:0] minus_three;

    always_comb begin
      partial = {stage_data[step].remainder, 2'b11};
      minus_one = {1'b0, partial} - {3'b000, stage_data[step].divisor};
      minus_two = {1'b0, partial} - {2'b00, stage_data[step].divisor, 1'b0};
      minus_three = {1'b0, partial} - {2'b00, stage_data[step].divisor, 1'b0}
          - {3'b000, stage_data[step].divisor};
      next = stage_data[step];
      if (!minus_three[MANT_W+2]) begin
        next.remainder = minus_three[MANT_W-1:0];
        next.quotient  = {stage_data[step].quotient[MANT_W-3:0], 2'd3};
      end else if (!minus_two[MANT_W+2]) begin
        next.remainder = minus_two[MANT_W-1:0];
        next.quotient  = {stage_data[step].quotient[MANT_W-3:0], 2'd2};
      end else if (!minus_one[MANT_W+2]) begin
        next.remainder = minus_one[MANT_W-1:0];
        next.quotient  = {stage_data[step].quotient[MANT_W-3:0], 2'd1};
      end else begin
        next.remainder = partial[MANT_W-1:0];
        next.quotient  = {stage_data[step].quotient[MANT_W-3:0], 2'd0};
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[step]) begin
        stage_data[step+1] <= next;
      end
    end
  end

  assign inflight     = stage_valid != '0;
  assign out_valid    = stage_valid[STEPS];
  assign out_tag      = stage_data[STEPS].tag;
  assign out_mantissa = stage_data[STEPS].quotient;
  assign out_exponent = stage_data[STEPS].exponent;

endmodule
