// Port register of the sample stream: beats in order, at most two held, tready from the wish
// Checker code counts its failures in place and samples the reset in its
// assertions, which the RTL lint rules would flag
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dmn_stream_skid_checker
  import dmn_pkg::*;
#(
  localparam int unsigned BEAT_W = STREAM_W + 1
) (
  input logic                clk,
  input logic                rst_n,
  input logic                stream_enable,
  input logic                smp_tvalid,
  input logic                smp_tready,
  input logic [STREAM_W-1:0] smp_tdata,
  input logic                smp_tlast,
  input logic                port_valid,
  input logic [STREAM_W-1:0] port_data,
  input logic                port_last,
  input logic                port_ready,
  input logic                port_wanted,
  input logic                port_offered,
  input logic                frame_open,
  input logic                frame_room
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // Our account of the beats held: every beat taken with the stream enabled,
  // in order, until the front end takes it; a disabled stream drops them all
  logic [BEAT_W-1:0] beats[$];
  logic [BEAT_W-1:0] oldest;
  int unsigned       held;
  logic              last_held;
  logic              started_q;
  logic              taken;
  logic              wish;

  assign taken = smp_tvalid && smp_tready && stream_enable;
  assign wish  = !stream_enable
              || (port_wanted && (!port_valid || port_ready) && !(taken && smp_tlast)
                  && !last_held);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats.delete();
      started_q <= 1'b0;
    end else begin
      if (port_valid && port_ready && beats.size() != 0) begin
        void'(beats.pop_front());
      end
      if (!stream_enable) begin
        beats.delete();
      end
      if (taken) begin
        beats.push_back({smp_tlast, smp_tdata});
      end
      started_q <= 1'b1;
    end
    oldest    = (beats.size() != 0) ? beats[0] : '0;
    held      = beats.size();
    last_held = 1'b0;
    foreach (beats[index]) begin
      last_held |= beats[index][BEAT_W-1];
    end
  end

  // tready is low in reset and in the first cycle after it. From a random
  // initial state with the reset already low the flops only clear at the
  // first clock edge, so the reset check starts after it.
  logic first_edge_seen = 1'b0;

  always @(posedge clk) begin
    if (first_edge_seen && !rst_n) begin
      ready_in_reset : assert (!smp_tready)
      else begin
        failures++;
        $error("dmn_stream_skid_checker: smp_tready high in reset");
      end
    end
    first_edge_seen <= 1'b1;
  end

  ready_after_reset: assert property (@(posedge clk)
    rst_n && !started_q |-> !smp_tready)
    else begin
      failures++;
      $error("dmn_stream_skid_checker: smp_tready high in the first cycle after reset");
    end

  // No beat lost, duplicated or reordered: the front end sees the oldest
  // beat held, and only while one is held
  beats_in_order: assert property (@(posedge clk) disable iff (!rst_n)
    (port_valid == (held != 0)) && (!port_valid || ({port_last, port_data} == oldest)))
    else begin
      failures++;
      $error("dmn_stream_skid_checker: beat %0d %h last %0d, expected %0d held, oldest %h",
             port_valid, port_data, port_last, held, oldest);
    end

  at_most_two: assert property (@(posedge clk) disable iff (!rst_n)
    (held <= 2) && ((held != 2) || !smp_tready))
    else begin
      failures++;
      $error("dmn_stream_skid_checker: %0d beats held, tready %0d", held, smp_tready);
    end

  held_stable: assert property (@(posedge clk) disable iff (!rst_n)
    port_valid && !port_ready |=> port_valid && $stable({port_last, port_data}))
    else begin
      failures++;
      $error("dmn_stream_skid_checker: the held beat changed before the front end took it");
    end

  // tready follows the front end's wish one cycle late, and never lets in a
  // beat of the next frame while a tlast is held
  ready_from_wish: assert property (@(posedge clk) disable iff (!rst_n)
    started_q |-> smp_tready == $past(wish))
    else begin
      failures++;
      $error("dmn_stream_skid_checker: smp_tready %0d, the cycle before wished %0d",
             smp_tready, $past(wish));
    end

  one_frame_held: assert property (@(posedge clk) disable iff (!rst_n)
    last_held |-> !smp_tready)
    else begin
      failures++;
      $error("dmn_stream_skid_checker: smp_tready high with a tlast held");
    end

  offered_seen: assert property (@(posedge clk) disable iff (!rst_n)
    (port_valid || (stream_enable && $past(stream_enable && smp_tvalid))) |-> port_offered)
    else begin
      failures++;
      $error("dmn_stream_skid_checker: a beat offered or held, but port_offered low");
    end

  // Cover points
  cover_two_held : cover property (@(posedge clk) disable iff (!rst_n) held == 2);

  cover_disabled_drop : cover property (@(posedge clk) disable iff (!rst_n)
    smp_tvalid && smp_tready && !stream_enable);

  cover_held_at_disable : cover property (@(posedge clk) disable iff (!rst_n)
    port_valid && !stream_enable);

  // Both registers full, with the source still offering a beat
  cover_full_source_stalled : cover property (@(posedge clk) disable iff (!rst_n)
    stream_enable && (held == 2) && smp_tvalid && !smp_tready);

  // A beat left waiting because the builder has no room for the open frame.
  // We found no way for both registers to fill for this reason, because
  // tready follows the front end's wish, which already counts the room of
  // the next cycle. With one context the room never falls.
`ifndef DMN_ONE_CONTEXT
  cover_held_room_low : cover property (@(posedge clk) disable iff (!rst_n)
    stream_enable && (held != 0) && frame_open && !frame_room && !port_ready);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
