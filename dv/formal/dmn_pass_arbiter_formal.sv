// Formal harness of dmn_pass_arbiter: whole passes that never overlap, a
// grant only to a requester whose pass ends before the next source pass, the
// builder told the truth about the pass in flight, and a grant within one
// pass (at most W + 1 = HALF + 1 cycles) for a context that keeps asking
// while no window is held
module dmn_pass_arbiter_formal
  import dmn_pkg::*;
#(
  parameter  int unsigned SOURCE_LEAD = 4,
  localparam int unsigned WAIT_W = PASS_LEN_W + 1,
  localparam int unsigned LONGEST = HALF + 1
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic [CONTEXTS-1:0]                  job_flush,
  input logic [CONTEXTS-1:0]                  pass_req,
  input logic [CONTEXTS-1:0][PASS_LEN_W-1:0]  pass_len,
  input logic                                 src_window_valid,
  input logic [FRAME_WINDOW_W-1:0]            src_window
);

  dmn_formal_start u_start (
    .clk  (clk),
    .rst_n(rst_n)
  );

  logic [CONTEXTS-1:0] pass_grant;
  logic                src_blocked;
  logic                src_room;

  dmn_pass_arbiter #(
      .CONTEXTS   (CONTEXTS),
      .SOURCE_LEAD(SOURCE_LEAD)
  ) u_arbiter (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_flush       (job_flush),
    .pass_req        (pass_req),
    .pass_len        (pass_len),
    .src_window_valid(src_window_valid),
    .src_window      (src_window),
    .src_blocked     (src_blocked),
    .src_room        (src_room),
    .pass_grant      (pass_grant)
  );

  // Issue slots of the granted pass still to come, as the sequencers use them
  logic [PASS_LEN_W-1:0] slots_q;
  logic [  CONTEXTS-1:0] owner_q;
  logic [CONTEXTS-1:0][WAIT_W-1:0] waited_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots_q <= '0;
      owner_q <= '0;
      waited_q <= '0;
    end else begin
      if (pass_grant != '0) begin
        owner_q <= pass_grant;
        for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
          if (pass_grant[ctx]) begin
            slots_q <= pass_len[ctx];
          end
        end
      end else if ((job_flush & owner_q) != '0) begin
        slots_q <= '0;
      end else if (slots_q != '0) begin
        slots_q <= slots_q - 1'b1;
      end
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (pass_req[ctx] && !pass_grant[ctx]) begin
          waited_q[ctx] <= waited_q[ctx] + 1'b1;
        end else begin
          waited_q[ctx] <= '0;
        end
      end
    end
  end

  // A sequencer asks for one pass with a length of one or more, keeps asking
  // until its grant, and asks nothing while its own pass issues
  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      assume (!pass_req[ctx] || pass_len[ctx] != '0);
      assume (pass_len[ctx] <= PASS_LEN_W'(LONGEST));
      if (rst_n && waited_q[ctx] != '0 && !job_flush[ctx]) begin
        assume (pass_req[ctx]);
      end
      if (owner_q[ctx] && slots_q > PASS_LEN_W'(1)) begin
        assume (!pass_req[ctx]);
      end
    end
`ifdef ARBITER_TURNS
    assume (!src_window_valid);
    assume (job_flush == '0);
`endif
  end

  always_comb begin
    if (rst_n) begin
      // One grant, to a requester, never inside another pass
      assert ((pass_grant & (pass_grant - 1'b1)) == '0);
      assert ((pass_grant & ~pass_req) == '0);
      if (pass_grant != '0) begin
        assert (slots_q <= PASS_LEN_W'(1));
      end
      // The pass and the scale token's read lead end before the source window
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (pass_grant[ctx] && src_window_valid) begin
          assert ((FRAME_WINDOW_W + 1)'(pass_len[ctx]) + (FRAME_WINDOW_W + 1)'(SOURCE_LEAD)
                  < (FRAME_WINDOW_W + 1)'(src_window));
        end
`ifdef ARBITER_TURNS
        // A waiting context is granted within one pass of the other
        assert (waited_q[ctx] <= WAIT_W'(LONGEST));
`endif
      end

      // The room is exact: the last slot of the pass in flight comes before
      // a build that starts src_window cycles from now
      assert (src_room == ((FRAME_WINDOW_W + 1)'(slots_q)
                           <= (FRAME_WINDOW_W + 1)'(src_window)));
      // A pass is reported stopped only by the window, with none granted
      if (src_blocked) begin
        assert (src_window_valid && (pass_grant == '0) && (slots_q <= PASS_LEN_W'(1)));
      end

      // Invariants that make the proofs inductive
      assert (u_arbiter.remain_q == slots_q);
      assert (slots_q <= PASS_LEN_W'(LONGEST));
      if (slots_q != '0) begin
        assert (owner_q != '0);
      end
      assert (int'(u_arbiter.last_q) < CONTEXTS);
      assert ((owner_q & (owner_q - 1'b1)) == '0);
      if (owner_q != '0) begin
        assert (owner_q[u_arbiter.last_q]);
      end
`ifdef ARBITER_TURNS
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (waited_q[ctx] != '0) begin
          assert (!owner_q[ctx] && (owner_q != '0));
          assert ((WAIT_W + 1)'(waited_q[ctx]) + (WAIT_W + 1)'(slots_q)
                  <= (WAIT_W + 1)'(LONGEST + 1));
        end
      end
`endif
    end
  end

endmodule
