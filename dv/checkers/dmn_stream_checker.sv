// AXI4-Stream rules on the sample port, and tready low while the block is in reset
// Checker code counts its failures in place and samples the reset in its
// assertions, which the RTL lint rules would flag
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dmn_stream_checker
  import dmn_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                smp_tvalid,
  input logic                smp_tready,
  input logic [STREAM_W-1:0] smp_tdata,
  input logic                smp_tlast
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  // The source is not reset with the block, so its rules hold in reset too
  tvalid_held: assert property (@(posedge clk)
    smp_tvalid && !smp_tready |=> smp_tvalid)
    else begin
      failures++;
      $error("dmn_stream_checker: TVALID dropped before TREADY");
    end

  beat_stable: assert property (@(posedge clk)
    smp_tvalid && !smp_tready |=> $stable({smp_tdata, smp_tlast}))
    else begin
      failures++;
      $error("dmn_stream_checker: TDATA or TLAST changed while waiting for TREADY");
    end

  known_beat: assert property (@(posedge clk)
    !$isunknown(smp_tvalid) && (!smp_tvalid || !$isunknown({smp_tdata, smp_tlast})))
    else begin
      failures++;
      $error("dmn_stream_checker: unknown TVALID, or TDATA or TLAST of a valid beat");
    end

  // TREADY known out of reset, and low in reset. From a random initial
  // state the flops only clear at the first clock edge, so the reset check
  // starts after it. The block leaves reset two cycles after rst_n rises and
  // registers TREADY, so TREADY is also low at the first three edges after
  // rst_n rises.
  logic        first_edge_seen = 1'b0;
  int unsigned edges_out_of_reset = 0;

  always @(posedge clk) begin
    if (first_edge_seen && !rst_n && smp_tready !== 1'b0) begin
      failures++;
      $error("dmn_stream_checker: TREADY not low during reset");
    end
    if (rst_n && $isunknown(smp_tready)) begin
      failures++;
      $error("dmn_stream_checker: unknown TREADY");
    end
    if (first_edge_seen && rst_n && edges_out_of_reset < 3 && smp_tready !== 1'b0) begin
      failures++;
      $error("dmn_stream_checker: TREADY high at edge %0d after rst_n rose", edges_out_of_reset);
    end
    first_edge_seen <= 1'b1;
    edges_out_of_reset <= rst_n ? edges_out_of_reset + 1 : 0;
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
