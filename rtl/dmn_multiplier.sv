// Pipelined signed multiplier with an addend and an output shifter.
// It forms the sum of NUM_PRODUCTS products a*b plus an addend in three
// stages: slice partial products, two narrow multi-operand sums split at
// LO_W, and the final carry with an arithmetic right shift of the result
// pre-scaled by 2^PRE_SHIFT. It accepts a new operand set every cycle.
module dmn_multiplier #(
  parameter int unsigned NUM_PRODUCTS = 1,
  parameter int unsigned A_W = 16,
  parameter int unsigned B_W = 16,
  parameter int unsigned A_SLICE = 16,
  parameter int unsigned B_SLICE = 16,
  parameter int unsigned ADD_W = 1,
  parameter int unsigned P_W = A_W + B_W + NUM_PRODUCTS,
  parameter int unsigned LO_W = (A_W + B_W) / 2,
  parameter int unsigned PRE_SHIFT = 0,
  parameter int unsigned SHIFT_W = 1,
  parameter int unsigned TAG_W = 1,
  localparam int unsigned OUT_W = P_W + PRE_SHIFT
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      flush,
  input  logic                      in_valid,
  input  logic        [  TAG_W-1:0] in_tag,
  input  logic signed [    A_W-1:0] in_a     [NUM_PRODUCTS],
  input  logic signed [    B_W-1:0] in_b     [NUM_PRODUCTS],
  input  logic signed [  ADD_W-1:0] in_addend,
  input  logic        [SHIFT_W-1:0] in_shift,
  output logic                      out_valid,
  output logic        [  TAG_W-1:0] out_tag,
  output logic signed [  OUT_W-1:0] out_value,
  output logic                      inflight
);

  localparam int unsigned A_SLICES = (A_W + A_SLICE - 1) / A_SLICE;
  localparam int unsigned B_SLICES = (B_W + B_SLICE - 1) / B_SLICE;
  localparam int unsigned A_EXT_W = A_SLICES * A_SLICE;
  localparam int unsigned B_EXT_W = B_SLICES * B_SLICE;
  localparam int unsigned PP_W = A_SLICE + B_SLICE + 2;
  localparam int unsigned NUM_PP = NUM_PRODUCTS * A_SLICES * B_SLICES;
  localparam int unsigned CARRY_W = $clog2(NUM_PP + 2);
  localparam int unsigned HI_W = P_W - LO_W;

  typedef logic signed [PP_W-1:0] pp_t;

  logic                           stage1_valid;
  logic                           stage2_valid;
  logic        [       TAG_W-1:0] stage1_tag;
  logic        [       TAG_W-1:0] stage2_tag;
  logic        [     SHIFT_W-1:0] stage1_shift;
  logic        [     SHIFT_W-1:0] stage2_shift;
  pp_t                            pp_s1        [NUM_PRODUCTS][A_SLICES][B_SLICES];
  logic signed [       ADD_W-1:0] addend_s1;
  logic        [LO_W+CARRY_W-1:0] lo_sum_s2;
  logic signed [        HI_W-1:0] hi_sum_s2;

  // Valid and tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
      out_valid    <= 1'b0;
    end else if (flush) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
      out_valid    <= 1'b0;
    end else begin
      stage1_valid <= in_valid;
      stage2_valid <= stage1_valid;
      out_valid    <= stage2_valid;
    end
  end

  assign inflight = stage1_valid || stage2_valid || out_valid;

  // Stage 1: slice products
  pp_t pp_next[NUM_PRODUCTS][A_SLICES][B_SLICES];

  always_comb begin
    for (int p = 0; p < NUM_PRODUCTS; p++) begin
      logic signed [A_EXT_W-1:0] a_ext;
      logic signed [B_EXT_W-1:0] b_ext;
      a_ext = A_EXT_W'(in_a[p]);
      b_ext = B_EXT_W'(in_b[p]);
      for (int i = 0; i < A_SLICES; i++) begin
        for (int j = 0; j < B_SLICES; j++) begin
          logic signed [A_SLICE:0] a_part;
          logic signed [B_SLICE:0] b_part;
          // only the top slice carries the sign
          a_part = {(i == A_SLICES - 1) ? a_ext[A_EXT_W-1] : 1'b0, a_ext[i*A_SLICE+:A_SLICE]};
          b_part = {(j == B_SLICES - 1) ? b_ext[B_EXT_W-1] : 1'b0, b_ext[j*B_SLICE+:B_SLICE]};
          pp_next[p][i][j] = PP_W'(a_part * b_part);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      pp_s1        <= pp_next;
      addend_s1    <= in_addend;
      stage1_tag   <= in_tag;
      stage1_shift <= in_shift;
    end
  end

  // Stage 2: low and high column sums
  logic [LO_W+CARRY_W-1:0] lo_sum_next;
  logic signed [HI_W-1:0] hi_sum_next;

  always_comb begin
    logic signed [P_W-1:0] term;
    term        = P_W'(addend_s1);
    lo_sum_next = (LO_W + CARRY_W)'(term[LO_W-1:0]);
    hi_sum_next = term[P_W-1:LO_W];
    for (int p = 0; p < NUM_PRODUCTS; p++) begin
      for (int i = 0; i < A_SLICES; i++) begin
        for (int j = 0; j < B_SLICES; j++) begin
          term        = P_W'(pp_s1[p][i][j]) <<< (i * A_SLICE + j * B_SLICE);
          lo_sum_next = lo_sum_next + (LO_W + CARRY_W)'(term[LO_W-1:0]);
          hi_sum_next = hi_sum_next + term[P_W-1:LO_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      lo_sum_s2    <= lo_sum_next;
      hi_sum_s2    <= hi_sum_next;
      stage2_tag   <= stage1_tag;
      stage2_shift <= stage1_shift;
    end
  end

  // Stage 3: carry into the high half, scale and shift
  logic signed [  P_W-1:0] product;
  logic signed [OUT_W-1:0] scaled;

  always_comb begin
    product = {hi_sum_s2 + HI_W'(lo_sum_s2[LO_W+:CARRY_W]), lo_sum_s2[LO_W-1:0]};
    scaled  = OUT_W'(product) <<< PRE_SHIFT;
  end

  always_ff @(posedge clk) begin
    if (stage2_valid) begin
      out_value <= scaled >>> stage2_shift;
      out_tag   <= stage2_tag;
    end
  end

endmodule
