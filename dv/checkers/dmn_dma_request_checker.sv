// DMA client request: bursts cut at a 4 KB boundary
module dmn_dma_request_checker
  import dmn_pkg::*;
#(
  localparam int unsigned PAGE_BEATS_W = 12 - $clog2(BEAT_BYTES) + 1
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    burst_valid,
  input logic                    burst_ready,
  input logic                    burst_last,
  input logic [PAGE_BEATS_W-1:0] page_left,
  input logic [BEATS_W-1:0]      req_beats_q
);

  // Cover points
  logic burst_push;
  logic page_cut;

  assign burst_push = burst_valid && burst_ready;
  assign page_cut = (BEATS_W'(page_left) < req_beats_q) && (page_left < PAGE_BEATS_W'(BURST_MAX));

  cover_page_split : cover property (@(posedge clk) disable iff (!rst_n)
    burst_push && page_cut && !burst_last);

endmodule
