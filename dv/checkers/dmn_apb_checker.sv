// APB4 transfer phases and slave outputs, checked at the register file
// Checker code counts its failures in place and samples the reset in its
// assertions, which the RTL lint rules would flag
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dmn_apb_checker
  import dmn_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  apb_psel,
  input logic                  apb_penable,
  input logic                  apb_pwrite,
  input logic [APB_ADDR_W-1:0] apb_paddr,
  input logic [APB_DATA_W-1:0] apb_pwdata,
  input logic [3:0]            apb_pstrb,
  input logic [2:0]            apb_pprot,
  input logic [APB_DATA_W-1:0] apb_prdata,
  input logic                  apb_pready,
  input logic                  apb_pslverr
);

  logic access;

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  assign access = apb_psel && apb_penable;

  // Phases
  setup_then_access: assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable)
    else begin
      failures++;
      $error("dmn_apb_checker: setup phase not followed by an access phase");
    end

  enable_needs_select: assert property (@(posedge clk) disable iff (!rst_n)
    apb_penable |-> apb_psel)
    else begin
      failures++;
      $error("dmn_apb_checker: PENABLE without PSEL");
    end

  enable_drops_after_ready: assert property (@(posedge clk) disable iff (!rst_n)
    access && apb_pready |=> !apb_penable)
    else begin
      failures++;
      $error("dmn_apb_checker: PENABLE still high after the transfer completed");
    end

  // Request held from setup through the last access cycle
  stable_into_access: assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> $stable({apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot}))
    else begin
      failures++;
      $error("dmn_apb_checker: request changed between setup and access");
    end

  stable_while_waiting: assert property (@(posedge clk) disable iff (!rst_n)
    access && !apb_pready |=> access
                              && $stable({apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot}))
    else begin
      failures++;
      $error("dmn_apb_checker: request changed or dropped during wait states");
    end

  // Slave outputs known when a transfer completes
  known_response: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({apb_psel, apb_penable, apb_pready})
    && (!(access && apb_pready) || !$isunknown(apb_pslverr))
    && (!(access && apb_pready && !apb_pwrite) || !$isunknown(apb_prdata)))
    else begin
      failures++;
      $error("dmn_apb_checker: unknown PREADY, PSLVERR or PRDATA");
    end

  // No transfer completes in reset. From a random initial state, a reset
  // that is already low at time zero gives the flops no edge, so they only
  // clear at the first clock edge; the check starts after it.
  logic first_edge_seen = 1'b0;

  always @(posedge clk) begin
    if (first_edge_seen && !rst_n && apb_pready) begin
      failures++;
      $error("dmn_apb_checker: PREADY high during reset");
    end
    first_edge_seen <= 1'b1;
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
