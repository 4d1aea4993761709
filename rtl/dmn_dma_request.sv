// Request registers of one DMA client. A request is taken when the client
// has nothing left to cut, then cut into bursts of at most BURST_MAX beats
// that stay inside a 4 KB page, one burst a cycle while the burst queue
// has room. Every burst carries the request's context, and a flush of that
// context drops the rest of the request.
module dmn_dma_request
  import dmn_pkg::*;
#(
  parameter  int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  localparam int unsigned LEN_W    = $clog2(BURST_MAX)
) (
  input  logic               clk,
  input  logic               rst_n,

  // Client
  input  logic               req_valid,
  output logic               req_ready,
  input  logic [ADDR_W-1:0]  req_addr,
  input  logic [BEATS_W-1:0] req_beats,
  input  ctx_t               req_ctx,
  input  logic               req_hold,

  // Bursts to the queue
  output logic               burst_valid,
  input  logic               burst_ready,
  output logic [ADDR_W-1:0]  burst_addr,
  output logic [LEN_W-1:0]   burst_len,
  output logic               burst_last,
  output ctx_t               burst_ctx,

  input  logic [CONTEXTS-1:0] job_flush
);

  localparam int unsigned CUT_W = LEN_W + 1;
  localparam int unsigned PAGE_BEATS_W = 12 - $clog2(BEAT_BYTES) + 1;

  logic                    req_active_q;
  logic [ADDR_W-1:0]       req_addr_q;
  logic [BEATS_W-1:0]      req_beats_q;
  logic                    req_fire;
  logic                    burst_push;
  logic [PAGE_BEATS_W-1:0] page_left;
  logic [CUT_W-1:0]        cut;
  ctx_t                    req_ctx_in;
  ctx_t                    req_ctx_q;
  logic                    req_drop;

  assign req_ready = !req_active_q && !req_hold;
  assign req_fire  = req_valid && req_ready;

  // Beats to the next 4 KB boundary, 1 to 256
  assign page_left = PAGE_BEATS_W'(1 << (PAGE_BEATS_W - 1))
                     - PAGE_BEATS_W'(req_addr_q[11:$clog2(BEAT_BYTES)]);

  always_comb begin
    cut = CUT_W'(BURST_MAX);
    if (req_beats_q < BEATS_W'(BURST_MAX)) begin
      cut = CUT_W'(req_beats_q);
    end
    if (page_left < PAGE_BEATS_W'(cut)) begin
      cut = CUT_W'(page_left);
    end
  end

  assign burst_valid = req_active_q;
  assign burst_push  = req_active_q && burst_ready;
  assign burst_addr  = req_addr_q;
  assign burst_len   = LEN_W'(cut - 1'b1);
  assign burst_last  = (req_beats_q == BEATS_W'(cut));

  // Address and length take no flush, because a flush clears the valid bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_addr_q  <= '0;
      req_beats_q <= '0;
    end else if (burst_push) begin
      req_addr_q  <= req_addr_q + (ADDR_W'(cut) << $clog2(BEAT_BYTES));
      req_beats_q <= req_beats_q - BEATS_W'(cut);
    end else if (req_fire) begin
      req_addr_q  <= req_addr;
      req_beats_q <= req_beats;
    end
  end

  // Context of the request being cut
  if (CONTEXTS > 1) begin : g_ctx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_ctx_q <= '0;
      end else if (req_fire) begin
        req_ctx_q <= req_ctx;
      end
    end

    assign req_ctx_in = req_ctx;
  end else begin : g_one_ctx
    ctx_t req_ctx_unused;

    assign req_ctx_in     = '0;
    assign req_ctx_q      = '0;
    assign req_ctx_unused = req_ctx;
  end

  assign burst_ctx = req_ctx_q;

  // A request taken in its context's flush cycle is dropped at once
  assign req_drop = job_flush[req_active_q ? req_ctx_q : req_ctx_in];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_active_q <= 1'b0;
    end else if (req_drop) begin
      req_active_q <= 1'b0;
    end else if (burst_push) begin
      req_active_q <= !burst_last;
    end else if (req_fire) begin
      req_active_q <= (req_beats != '0);
    end
  end

endmodule
