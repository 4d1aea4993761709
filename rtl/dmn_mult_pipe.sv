// Signed multiplier in two registered stages: chunk products, then their
// carry-save reduction to two vectors whose sum is the product. The user adds
// the pair in its own adder, together with whatever else that stage sums.
module dmn_mult_pipe #(
  parameter  int unsigned A_W     = 30,
  parameter  int unsigned B_W     = 30,
  parameter  int unsigned CHUNK_A = 15,
  parameter  int unsigned CHUNK_B = 15,
  parameter  int unsigned SAVE_W  = A_W + B_W + 2,
  localparam int unsigned P_W     = A_W + B_W
) (
  input  logic              clk,
  input  logic              in_load,
  input  logic [   A_W-1:0] in_a,
  input  logic [   B_W-1:0] in_b,
  input  logic              save_load,
  output logic [SAVE_W-1:0] out_sum,
  output logic [SAVE_W-1:0] out_carry
);

  localparam int unsigned NUM_A = (A_W + CHUNK_A - 1) / CHUNK_A;
  localparam int unsigned NUM_B = (B_W + CHUNK_B - 1) / CHUNK_B;
  localparam int unsigned PP_W = CHUNK_A + CHUNK_B + 2;

  // The pair is exact modulo 2^SAVE_W, which must hold the product
  if (SAVE_W < P_W) begin : g_width_check
    $error("dmn_mult_pipe: SAVE_W %0d below the product width %0d", SAVE_W, P_W);
  end

  // Operand chunks: low chunks unsigned, the top chunk signed
  logic signed [NUM_A-1:0][CHUNK_A:0] chunk_a;
  logic signed [NUM_B-1:0][CHUNK_B:0] chunk_b;

  for (genvar i = 0; i < NUM_A; i++) begin : g_chunk_a
    if (i < NUM_A - 1) begin : g_low
      assign chunk_a[i] = {1'b0, in_a[i*CHUNK_A+:CHUNK_A]};
    end else begin : g_top
      assign chunk_a[i] = (CHUNK_A + 1)'($signed(in_a[A_W-1:i*CHUNK_A]));
    end
  end

  for (genvar j = 0; j < NUM_B; j++) begin : g_chunk_b
    if (j < NUM_B - 1) begin : g_low
      assign chunk_b[j] = {1'b0, in_b[j*CHUNK_B+:CHUNK_B]};
    end else begin : g_top
      assign chunk_b[j] = (CHUNK_B + 1)'($signed(in_b[B_W-1:j*CHUNK_B]));
    end
  end

  // Partial products
  logic signed [PP_W-1:0] partial_q[NUM_A][NUM_B];

  for (genvar i = 0; i < NUM_A; i++) begin : g_pp_a
    for (genvar j = 0; j < NUM_B; j++) begin : g_pp_b
      always_ff @(posedge clk) begin
        if (in_load) begin
          partial_q[i][j] <= $signed(chunk_a[i]) * $signed(chunk_b[j]);
        end
      end
    end
  end

  // Shifted into place. The lowest product is below 2^(CHUNK_A + CHUNK_B)
  // and the highest starts above it, so the two share one operand.
  localparam int unsigned LOW_W = CHUNK_A + CHUNK_B;
  localparam int unsigned TOP_SHIFT = (NUM_A - 1) * CHUNK_A + (NUM_B - 1) * CHUNK_B;
  localparam bit MERGE = NUM_A > 1 && NUM_B > 1 && TOP_SHIFT >= LOW_W;
  localparam int unsigned NUM_OPS = NUM_A * NUM_B - (MERGE ? 1 : 0);

  logic [SAVE_W-1:0] operand[NUM_OPS];

  always_comb begin
    int count;
    count = 0;
    if (MERGE) begin
      operand[0] = (SAVE_W'(partial_q[NUM_A-1][NUM_B-1]) << TOP_SHIFT) |
          SAVE_W'(partial_q[0][0][LOW_W-1:0]);
      count = 1;
    end
    for (int i = 0; i < NUM_A; i++) begin
      for (int j = 0; j < NUM_B; j++) begin
        if (!MERGE || !((i == 0 && j == 0) || (i == NUM_A - 1 && j == NUM_B - 1))) begin
          operand[count] = SAVE_W'(partial_q[i][j]) << (i * CHUNK_A + j * CHUNK_B);
          count++;
        end
      end
    end
  end

  // Rounds of 3:2 counters over all triples until two vectors are left
  logic [SAVE_W-1:0] save_sum;
  logic [SAVE_W-1:0] save_carry;

  always_comb begin
    logic [SAVE_W-1:0] work[NUM_OPS+2];
    logic [SAVE_W-1:0] next[NUM_OPS+2];
    int count;
    for (int op = 0; op < NUM_OPS + 2; op++) begin
      work[op] = (op < NUM_OPS) ? operand[op] : '0;
      next[op] = '0;
    end
    count = NUM_OPS;
    for (int round = 0; round < NUM_OPS; round++) begin
      if (count > 2) begin
        int triples;
        int rest;
        triples = count / 3;
        rest = count % 3;
        for (int triple = 0; triple < (NUM_OPS + 2) / 3; triple++) begin
          if (triple < triples) begin
            next[2*triple] = work[3*triple] ^ work[3*triple+1] ^ work[3*triple+2];
            next[2*triple+1] = ((work[3*triple] & work[3*triple+1]) |
                                (work[3*triple] & work[3*triple+2]) |
                                (work[3*triple+1] & work[3*triple+2])) << 1;
          end
        end
        for (int left = 0; left < 2; left++) begin
          if (left < rest) begin
            next[2*triples+left] = work[3*triples+left];
          end
        end
        count = 2 * triples + rest;
        for (int op = 0; op < NUM_OPS + 2; op++) begin
          work[op] = (op < count) ? next[op] : '0;
        end
      end
    end
    save_sum   = work[0];
    save_carry = work[1];
  end

  always_ff @(posedge clk) begin
    if (save_load) begin
      out_sum   <= save_sum;
      out_carry <= save_carry;
    end
  end

endmodule
