// APB4 slave responses at the block's port
// Checker code counts its failures and events in place, which the RTL lint
// rules would flag
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module dmn_apb_port_checker #(
  parameter int unsigned DATA_W = 32,
  // Edges after rst_n rises on which the block is still in reset
  parameter int unsigned RELEASE_EDGES = 2
) (
  input logic              clk,
  input logic              rst_n,
  input logic              psel,
  input logic              penable,
  input logic              pwrite,
  input logic [DATA_W-1:0] prdata,
  input logic              pready,
  input logic              pslverr
);

  int unsigned release_edges = 0;
  logic        completed_last = 1'b0;
  logic        reset_last = 1'b1;
  logic        setup_out_of_reset = 1'b0;

  // Counts for the tests to show that their case was reached
  int unsigned failures = 0;
  int unsigned transfers = 0;
  int unsigned back_to_back = 0;
  int unsigned refused = 0;
  int unsigned setup_in_reset = 0;
  int unsigned setup_after_reset = 0;

  logic in_reset;
  logic access;
  logic completed;

  assign in_reset = !rst_n || release_edges < RELEASE_EDGES;
  assign access = psel && penable;
  assign completed = access && pready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= 0;
    end else if (release_edges < RELEASE_EDGES) begin
      release_edges <= release_edges + 1;
    end
  end

  // Zero wait states for a transfer set up out of reset. The interface
  // chapter gives no completion time for one set up in reset, which the
  // tests bound themselves. The testbench checks that PREADY is low in reset.
  always @(posedge clk) begin
    if (psel && !penable) begin
      setup_out_of_reset <= !in_reset;
    end
    if (access && setup_out_of_reset && !in_reset && pready !== 1'b1) begin
      failures++;
      $error("dmn_apb_port_checker: wait state (PREADY %b) in an access phase", pready);
    end
  end

  // Response known on the completing edge
  always @(posedge clk) begin
    if (completed && $isunknown(pslverr)) begin
      failures++;
      $error("dmn_apb_port_checker: PSLVERR unknown when a transfer completes");
    end
    if (completed && !pwrite && $isunknown(prdata)) begin
      failures++;
      $error("dmn_apb_port_checker: PRDATA %h unknown when a read completes", prdata);
    end
  end

  // Events
  always @(posedge clk) begin
    if (psel && !penable) begin
      if (completed_last) begin
        back_to_back++;
      end
      if (in_reset) begin
        setup_in_reset++;
      end
      if (reset_last && !in_reset) begin
        setup_after_reset++;
      end
    end
    if (completed) begin
      transfers++;
      if (pslverr === 1'b1) begin
        refused++;
      end
    end
    completed_last <= completed;
    reset_last <= in_reset;
  end

endmodule
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
