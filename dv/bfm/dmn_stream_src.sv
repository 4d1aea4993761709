// AXI4-Stream source of sample frames, free running across a reset of the block
module dmn_stream_src #(
  parameter int unsigned DATA_W = 32
) (
  input  logic              clk,
  output logic              tvalid,
  input  logic              tready,
  output logic [DATA_W-1:0] tdata,
  output logic              tlast
);

  typedef struct {
    logic [DATA_W-1:0] data;
    logic              last;
  } beat_t;

  // Knobs: idle cycles between beats in percent, hold before the next
  // beat, and hold once the given number of beats has been sent
  int unsigned gap_pct = 0;
  bit          hold = 1'b0;
  longint      hold_at_beat = -1;

  // Counters
  longint beats_sent = 0;
  longint frames_sent = 0;
  longint lasts_queued = 0;
  int     beat_in_frame = 0;
  int     failures = 0;

  beat_t queue[$];

  initial begin
    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b0;
  end

  // Lines of "<tdata hex> <tlast>"; returns the number of beats queued
  function automatic int load_frame(string path);
    int fd;
    int got;
    int count;
    logic [DATA_W-1:0] data;
    int last;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      failures++;
      $error("dmn_stream_src: cannot open %s", path);
      return -1;
    end
    count = 0;
    while (!$feof(fd)) begin
      got = $fscanf(fd, "%h %d\n", data, last);
      if (got != 2) begin
        if (!$feof(fd)) begin
          failures++;
          $error("dmn_stream_src: bad line in %s", path);
        end
        break;
      end
      queue.push_back('{data: data, last: last != 0});
      lasts_queued += longint'(last != 0);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // Beats of random data, the last with or without tlast
  function automatic void push_random(int count, bit last);
    for (int i = 0; i < count; i++) begin
      queue.push_back('{data: DATA_W'($urandom), last: last && i == count - 1});
    end
    lasts_queued += longint'(last && count > 0);
  endfunction

  // Beats not yet offered
  function automatic int pending();
    return queue.size();
  endfunction

  function automatic bit idle();
    return queue.size() == 0 && !tvalid;
  endfunction

  function automatic bit held();
    return hold && !tvalid;
  endfunction

  // One beat a clock unless a gap is drawn or the test holds the source. A
  // beat once offered stays until it is taken, so a hold or a gap only acts
  // between beats.
  always @(posedge clk) begin
    if (tvalid && tready) begin
      beats_sent++;
      beat_in_frame++;
      if (hold_at_beat >= 0 && beats_sent >= hold_at_beat) begin
        hold = 1'b1;
        hold_at_beat = -1;
      end
      if (tlast) begin
        frames_sent++;
        beat_in_frame = 0;
      end
    end
    if (!tvalid || tready) begin
      if (queue.size() > 0 && !hold && $urandom_range(99) >= gap_pct) begin
        beat_t beat;
        beat = queue.pop_front();
        tvalid <= 1'b1;
        tdata <= beat.data;
        tlast <= beat.last;
      end else begin
        tvalid <= 1'b0;
      end
    end
  end

endmodule
