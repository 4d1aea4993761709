// Formal harness of dmn_stream_skid with any source and any front end:
// no beat lost, duplicated or reordered, at most two held, the held beat
// stable until taken, tready low in reset and in the first cycle after it,
// tready one cycle behind the front end's wish, and no beat taken while a
// tlast is held
module dmn_stream_skid_formal
  import dmn_pkg::*;
#(
  localparam int unsigned BEAT_W  = STREAM_W + 1,
  localparam int unsigned COUNT_W = 3
) (
  input logic                clk,
  input logic                rst_n,
  input logic                stream_enable,
  input logic                smp_tvalid,
  input logic [STREAM_W-1:0] smp_tdata,
  input logic                smp_tlast,
  input logic                port_ready,
  input logic                port_wanted,
  input logic                track_start
);

  logic                smp_tready;
  logic                port_valid;
  logic [STREAM_W-1:0] port_data;
  logic                port_last;
  logic                port_offered;

  dmn_stream_skid u_skid (
    .clk          (clk),
    .rst_n        (rst_n),
    .stream_enable(stream_enable),
    .smp_tvalid   (smp_tvalid),
    .smp_tready   (smp_tready),
    .smp_tdata    (smp_tdata),
    .smp_tlast    (smp_tlast),
    .port_valid   (port_valid),
    .port_data    (port_data),
    .port_last    (port_last),
    .port_ready   (port_ready),
    .port_wanted  (port_wanted),
    .port_offered (port_offered)
  );

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // Beats taken with the stream enabled, and taken by the front end. A
  // disabled stream drops what is held.
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] level_q;
  logic [COUNT_W-1:0] held;
  logic               tlast_held_q;
  logic               started_q;
  logic               wish_q;
  logic               waiting_q;
  logic [BEAT_W-1:0]  waiting_beat_q;
  logic               offer_q;

  assign push = smp_tvalid && smp_tready && stream_enable;
  assign pop  = port_valid && port_ready;
  assign held = COUNT_W'(u_skid.head_valid_q) + COUNT_W'(u_skid.spare_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q        <= '0;
      tlast_held_q   <= 1'b0;
      started_q      <= 1'b0;
      wish_q         <= 1'b0;
      waiting_q      <= 1'b0;
      waiting_beat_q <= '0;
      offer_q        <= 1'b0;
    end else begin
      if (!stream_enable) begin
        level_q      <= '0;
        tlast_held_q <= 1'b0;
      end else begin
        level_q <= level_q + COUNT_W'(push) - COUNT_W'(pop);
        if (push && smp_tlast) begin
          tlast_held_q <= 1'b1;
        end else if (pop && port_last) begin
          tlast_held_q <= 1'b0;
        end
      end
      started_q      <= 1'b1;
      wish_q         <= !stream_enable || (port_wanted && (!port_valid || port_ready)
                                           && !(push && smp_tlast) && !tlast_held_q);
      waiting_q      <= port_valid && !port_ready && stream_enable;
      waiting_beat_q <= {port_last, port_data};
      offer_q        <= stream_enable && smp_tvalid;
    end
  end

  // One beat, chosen freely among those taken
  logic               track_active;
  logic [BEAT_W-1:0]  track_data;
  logic [COUNT_W-1:0] track_ahead;

  dmn_formal_track #(
      .WIDTH   (BEAT_W),
      .COUNT_W (COUNT_W)
  ) u_track (
    .clk          (clk),
    .rst_n        (rst_n),
    .track_start  (track_start),
    .push         (push),
    .push_data    ({smp_tlast, smp_tdata}),
    .pop          (pop),
    .flush        (!stream_enable),
    .level        (level_q),
    .track_active (track_active),
    .track_data   (track_data),
    .track_ahead  (track_ahead)
  );

  always_comb begin
    if (!rst_n) begin
      ready_in_reset : assert (!smp_tready);
    end else begin
      ready_after_reset : assert (started_q || !smp_tready);
      level_matches : assert (held == level_q);
      at_most_two : assert ((level_q <= COUNT_W'(2)) && ((level_q != COUNT_W'(2)) || !smp_tready));
      valid_when_held : assert (port_valid == (level_q != '0));
      tracked_inside : assert (!track_active || (track_ahead < level_q));
      if (track_active && (track_ahead == '0)) begin
        order_kept : assert ({port_last, port_data} == track_data);
      end
      if (waiting_q) begin
        held_stable : assert (port_valid && ({port_last, port_data} == waiting_beat_q));
      end
      if (started_q) begin
        ready_from_wish : assert (smp_tready == wish_q);
      end
      if (tlast_held_q) begin
        one_frame_held : assert (!smp_tready);
      end
      if (port_valid || (stream_enable && offer_q)) begin
        offered_seen : assert (port_offered);
      end
    end
  end

`ifdef STREAM_SKID_COVER
  // Both registers in use, a tlast in the second, and the tracked beat taken
  // from the head after it waited there
  always_comb begin
    if (rst_n) begin
      cover (level_q == COUNT_W'(2));
      cover ((level_q == COUNT_W'(2)) && u_skid.spare_q.last && pop);
      cover (track_active && (track_ahead == '0) && pop && waiting_q);
    end
  end
`endif

endmodule
