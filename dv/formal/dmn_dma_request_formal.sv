// Formal harness of dmn_dma_request: bursts stay in their 4 KB page, follow
// each other without gap or overlap, add up to the request and carry its
// context, and only a flush of that context drops the request
module dmn_dma_request_formal
  import dmn_pkg::*;
#(
  parameter  int unsigned CONTEXTS = 2,
  localparam int unsigned LEN_W = $clog2(BURST_MAX),
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES)
) (
  input logic                clk,
  input logic                rst_n,
  input logic                req_valid,
  input logic [ADDR_W-1:0]   req_addr,
  input logic [BEATS_W-1:0]  req_beats,
  input ctx_t                req_ctx,
  input logic                req_hold,
  input logic                burst_ready,
  input logic [CONTEXTS-1:0] job_flush
);

  logic              req_ready;
  logic              burst_valid;
  logic [ADDR_W-1:0] burst_addr;
  logic [LEN_W-1:0]  burst_len;
  logic              burst_last;
  ctx_t              burst_ctx;

  dmn_dma_request #(
      .CONTEXTS (CONTEXTS)
  ) u_request (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .req_addr    (req_addr),
    .req_beats   (req_beats),
    .req_ctx     (req_ctx),
    .req_hold    (req_hold),
    .burst_valid (burst_valid),
    .burst_ready (burst_ready),
    .burst_addr  (burst_addr),
    .burst_len   (burst_len),
    .burst_last  (burst_last),
    .burst_ctx   (burst_ctx),
    .job_flush   (job_flush)
  );

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // Clients give beat-aligned addresses
  always_comb begin
    assume (req_addr[BEAT_SHIFT-1:0] == '0);
  end

  // Our account of the request: next address and beats left
  logic               req_fire;
  logic               burst_fire;
  logic [BEATS_W:0]   burst_beats;
  logic               open_q;
  logic [ADDR_W-1:0]  next_addr_q;
  logic [BEATS_W-1:0] left_q;
  ctx_t               ctx_q;
  ctx_t               req_ctx_in;

  assign req_ctx_in = (CONTEXTS > 1) ? req_ctx : '0;

  assign req_fire    = req_valid && req_ready;
  assign burst_fire  = burst_valid && burst_ready;
  assign burst_beats = (BEATS_W + 1)'(burst_len) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      next_addr_q <= '0;
      left_q      <= '0;
      ctx_q       <= '0;
    end else if (open_q && job_flush[ctx_q]) begin
      open_q <= 1'b0;
    end else if (burst_fire) begin
      open_q      <= !burst_last;
      next_addr_q <= next_addr_q + (ADDR_W'(burst_beats) << BEAT_SHIFT);
      left_q      <= left_q - BEATS_W'(burst_beats);
    end else if (req_fire) begin
      open_q      <= (req_beats != '0) && !job_flush[req_ctx_in];
      next_addr_q <= req_addr;
      left_q      <= req_beats;
      ctx_q       <= req_ctx_in;
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      valid_while_open : assert (burst_valid == open_q);
      ready_when_idle : assert (req_ready == (!open_q && !req_hold));
      if (burst_valid) begin
        in_page : assert (({1'b0, burst_addr[11:BEAT_SHIFT]} + burst_beats[8:0])
                          <= 9'(4096 / BEAT_BYTES));
        burst_contiguous : assert (burst_addr == next_addr_q);
        burst_within_request : assert ((BEATS_W + 1)'(left_q) >= burst_beats);
        last_on_last : assert (burst_last == ((BEATS_W + 1)'(left_q) == burst_beats));
        burst_aligned : assert (burst_addr[BEAT_SHIFT-1:0] == '0);
        burst_context : assert (burst_ctx == ctx_q);
      end
    end
  end

endmodule
