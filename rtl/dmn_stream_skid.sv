// Port register of the sample stream
//
// Every beat taken at the port lands in one of two registers before the
// front end sees it, and smp_tready comes from a flop. The front end says in
// each cycle whether it takes the head beat and whether it wants more, and
// tready follows that wish one cycle late, so the second register holds the
// beat that the late tready still lets in. After a tlast we stop the port
// until the front end has taken it, so the registers never hold beats of two
// frames. The registers run on the free clock and load only on a taken beat.
module dmn_stream_skid
  import dmn_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic                stream_enable,
  input  logic                smp_tvalid,
  output logic                smp_tready,
  input  logic [STREAM_W-1:0] smp_tdata,
  input  logic                smp_tlast,
  output logic                port_valid,
  output logic [STREAM_W-1:0] port_data,
  output logic                port_last,
  input  logic                port_ready,
  input  logic                port_wanted,
  output logic                port_offered
);

  typedef struct packed {
    logic                last;
    logic [STREAM_W-1:0] data;
  } beat_t;

  beat_t head_q;
  beat_t spare_q;
  beat_t smp_beat;
  logic  head_valid_q;
  logic  spare_valid_q;
  logic  ready_q;
  logic  offered_q;
  logic  smp_take;
  logic  head_free;
  logic  head_load;
  logic  spare_load;
  logic  tlast_held;
  logic  ready_next;

  assign smp_beat.last = smp_tlast;
  assign smp_beat.data = smp_tdata;

  // A beat taken while the stream is disabled is dropped here
  assign smp_take   = smp_tvalid && ready_q && stream_enable;
  assign head_free  = !head_valid_q || port_ready;
  assign head_load  = stream_enable && head_free && (spare_valid_q || smp_take);
  assign spare_load = smp_take && (spare_valid_q || !head_free);
  assign tlast_held = (head_valid_q && head_q.last) || (spare_valid_q && spare_q.last);

  // Beat registers. A disabled stream empties them, and the front end drops
  // what they held in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (!stream_enable) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid_q  <= spare_valid_q || smp_take;
        spare_valid_q <= spare_valid_q && smp_take;
      end else begin
        spare_valid_q <= spare_valid_q || smp_take;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      spare_q <= '0;
    end else begin
      if (head_load) begin
        head_q <= spare_valid_q ? spare_q : smp_beat;
      end
      if (spare_load) begin
        spare_q <= smp_beat;
      end
    end
  end

  // Ready. With the stream disabled every beat is taken and dropped.
  // Otherwise we take a beat next cycle if the front end wants beats now and
  // one register is then free: it takes the head in this cycle, or none is
  // held. A tlast taken or held stops the port until the front end has moved
  // on to the next frame's owner.
  assign ready_next = !stream_enable
                   || (port_wanted && head_free && !(smp_take && smp_tlast) && !tlast_held);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_next;
    end
  end

  // The source's offer as the window release sees it, one cycle late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else if (stream_enable) begin
      offered_q <= smp_tvalid;
    end
  end

  assign smp_tready   = ready_q;
  assign port_valid   = head_valid_q;
  assign port_data    = head_q.data;
  assign port_last    = head_q.last;
  assign port_offered = offered_q || head_valid_q;

endmodule
