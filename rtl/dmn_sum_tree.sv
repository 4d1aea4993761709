// Pipelined complex sum of INPUTS words. Each stage compresses groups of up
// to GROUP vectors to two in carry-save form, and the last stage adds the pair.
// A part flagged in in_negate arrives as its complement, and the first stage
// adds the count of such parts in its group to complete the negation.
module dmn_sum_tree
  import dmn_pkg::*;
#(
  parameter int unsigned INPUTS  = LANES,
  parameter int unsigned LATENCY = 3
) (
  input  logic                       clk,
  input  logic    [LATENCY-1:0]      stage_load,
  input  t_word_t [ INPUTS-1:0]      in_word,
  input  logic    [ INPUTS-1:0][1:0] in_negate,
  output t_word_t                    out_sum
);

  localparam int unsigned GROUP = 16;

  // Vectors left after a compression stage
  function automatic int unsigned stage_vectors(int unsigned stage);
    int unsigned vectors;
    vectors = INPUTS;
    for (int unsigned step = 0; step < stage; step++) begin
      vectors = 2 * ((vectors + GROUP - 1) / GROUP);
    end
    return vectors;
  endfunction

  function automatic int unsigned compress_stages();
    int unsigned stages;
    stages = 0;
    while (stage_vectors(
        stages
    ) > 2) begin
      stages++;
    end
    return stages;
  endfunction

  localparam int unsigned STAGES = compress_stages();
  localparam int unsigned REGISTERS = STAGES + 1;

  if (LATENCY < REGISTERS || STAGES == 0) begin : g_latency_check
    $error("dmn_sum_tree: %0d inputs need a latency of %0d", INPUTS, REGISTERS);
  end

  // Stage 0 holds the inputs, one vector per word and part
  for (genvar stage = 0; stage <= STAGES; stage++) begin : g_stage
    localparam int unsigned VECTORS = stage_vectors(stage);

    logic [T_W-1:0] vector[2][VECTORS];

    if (stage == 0) begin : g_inputs
      for (genvar word = 0; word < INPUTS; word++) begin : g_word
        assign vector[0][word] = in_word[word].re;
        assign vector[1][word] = in_word[word].im;
      end
    end else begin : g_compress
      localparam int unsigned FROM = stage_vectors(stage - 1);

      for (genvar part = 0; part < 2; part++) begin : g_part
        for (genvar group = 0; group < VECTORS / 2; group++) begin : g_group
          localparam int unsigned FIRST = group * GROUP;
          localparam int unsigned MEMBERS = (FROM - FIRST < GROUP) ? FROM - FIRST : GROUP;

          logic [T_W-1:0] pair_sum;
          logic [T_W-1:0] pair_carry;
          logic [T_W-1:0] pair_sum_q;
          logic [T_W-1:0] pair_carry_q;

          // Rounds of 3:2 counters over all triples; sums are modulo 2^T_W
          always_comb begin
            logic [T_W-1:0] work[GROUP+1];
            logic [T_W-1:0] next[GROUP+1];
            int count;
            for (int member = 0; member <= GROUP; member++) begin
              work[member] = (member < MEMBERS) ? g_stage[stage-1].vector[part][FIRST+member] : '0;
              next[member] = '0;
            end
            count = MEMBERS;
            if (stage == 1) begin
              work[MEMBERS] = '0;
              for (int member = 0; member < MEMBERS; member++) begin
                work[MEMBERS] = work[MEMBERS] + T_W'(in_negate[FIRST+member][part]);
              end
              count = MEMBERS + 1;
            end
            for (int round = 0; round <= GROUP; round++) begin
              if (count > 2) begin
                int triples;
                int rest;
                triples = count / 3;
                rest = count % 3;
                for (int triple = 0; triple < (GROUP + 1) / 3; triple++) begin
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
                for (int member = 0; member <= GROUP; member++) begin
                  work[member] = (member < count) ? next[member] : '0;
                end
              end
            end
            pair_sum   = work[0];
            pair_carry = (count > 1) ? work[1] : '0;
          end

          always_ff @(posedge clk) begin
            if (stage_load[stage-1]) begin
              pair_sum_q   <= pair_sum;
              pair_carry_q <= pair_carry;
            end
          end

          assign vector[part][2*group]   = pair_sum_q;
          assign vector[part][2*group+1] = pair_carry_q;
        end
      end
    end
  end

  // Carry-propagate stage
  t_word_t total;
  t_word_t total_q;

  dmn_add_select #(
      .WIDTH   (T_W),
      .SEGMENTS(3)
  ) u_add_re (
    .in_a   (g_stage[STAGES].vector[0][0]),
    .in_b   (g_stage[STAGES].vector[0][1]),
    .out_sum(total.re)
  );

  dmn_add_select #(
      .WIDTH   (T_W),
      .SEGMENTS(3)
  ) u_add_im (
    .in_a   (g_stage[STAGES].vector[1][0]),
    .in_b   (g_stage[STAGES].vector[1][1]),
    .out_sum(total.im)
  );

  always_ff @(posedge clk) begin
    if (stage_load[STAGES]) begin
      total_q <= total;
    end
  end

  // Extra registers so that every tree has the same latency
  if (LATENCY > REGISTERS) begin : g_pad
    t_word_t pad_q[LATENCY-REGISTERS];

    always_ff @(posedge clk) begin
      for (int stage = 0; stage < LATENCY - REGISTERS; stage++) begin
        if (stage_load[REGISTERS+stage]) begin
          pad_q[stage] <= (stage == 0) ? total_q : pad_q[stage-1];
        end
      end
    end

    assign out_sum = pad_q[LATENCY-REGISTERS-1];
  end else begin : g_no_pad
    assign out_sum = total_q;
  end

endmodule
