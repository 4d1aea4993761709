// Pass arbiter of the engine. Each context's sequencer asks for its next pass
// with the pass length, and a grant in the same cycle lets that pass issue one
// token a cycle from the next cycle on, so a context alone never waits. When
// both contexts wait, they take turns. While the covariance builder holds its
// window, a pass is granted only if its tokens, plus the lead of a scale
// token's Σ⁻¹ read, end before the next build or scale pass may issue. We tell
// the builder when the window stops a pass, and whether the pass in flight
// ends before a build that would start src_window cycles from now.
module dmn_pass_arbiter
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  parameter int unsigned SOURCE_LEAD = 4
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
  input  logic              [      CONTEXTS-1:0]   job_flush,
  input  logic              [      CONTEXTS-1:0]   pass_req,
  input  logic              [      CONTEXTS-1:0]
                            [    PASS_LEN_W-1:0]   pass_len,
  input  logic                                     src_window_valid,
  input  logic              [FRAME_WINDOW_W-1:0]   src_window,
  output logic                                     src_blocked,
  output logic                                     src_room,
  output logic              [      CONTEXTS-1:0]   pass_grant
);

  localparam int unsigned FIT_W = (PASS_LEN_W > FRAME_WINDOW_W ? PASS_LEN_W : FRAME_WINDOW_W) + 1;
  localparam int unsigned OWNER_W = CONTEXTS > 1 ? $clog2(CONTEXTS) : 1;

  // Issue slots still held by the granted pass, this cycle's included, and
  // the context granted last, which owns that pass
  logic [PASS_LEN_W-1:0] remain_q;
  logic [   OWNER_W-1:0] last_q;
  logic                  free;

  assign free = remain_q <= PASS_LEN_W'(1);

  // Passes that fit before the next source pass
  logic [CONTEXTS-1:0] fits;

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      fits[ctx] = !src_window_valid ||
          FIT_W'(pass_len[ctx]) + FIT_W'(SOURCE_LEAD) < FIT_W'(src_window);
    end
  end

  // Turns start after the context granted last
  logic [  CONTEXTS-1:0] candidate;
  logic [   OWNER_W-1:0] pick;
  logic                  pick_valid;

  assign candidate = pass_req & fits & ~job_flush;

  always_comb begin
    pick = last_q;
    pick_valid = 1'b0;
    for (int offset = CONTEXTS; offset >= 1; offset--) begin
      if (candidate[(int'(last_q) + offset) % CONTEXTS]) begin
        pick = OWNER_W'((int'(last_q) + offset) % CONTEXTS);
        pick_valid = 1'b1;
      end
    end
  end

  // A build token may follow the last token of the pass in flight in the
  // next cycle, so the room needs no read lead
  assign src_blocked = free && !pick_valid && ((pass_req & ~fits & ~job_flush) != '0);
  assign src_room    = FIT_W'(remain_q) <= FIT_W'(src_window);

  always_comb begin
    pass_grant = '0;
    if (free && pick_valid) begin
      pass_grant[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remain_q <= '0;
      last_q <= '0;
    end else begin
      if (free && pick_valid) begin
        remain_q <= pass_len[pick];
        last_q <= pick;
      end else if (job_flush[last_q]) begin
        remain_q <= '0;
      end else if (remain_q != '0) begin
        remain_q <= remain_q - PASS_LEN_W'(1);
      end
    end
  end

endmodule
