// ERROR.HALT against the halt of the job contexts, checked on the free clock of the core
module dmn_halt_checker
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  apb_psel,
  input logic                  apb_penable,
  input logic                  apb_pwrite,
  input logic [APB_ADDR_W-1:0] apb_paddr,
  input logic [31:0]           apb_pwdata,
  input logic [3:0]            apb_pstrb,
  input logic                  apb_pready,
  input logic                  apb_pslverr,
  input logic                  error_halt,
  input logic                  status_halted,
  input logic [CONTEXTS-1:0]   ctx_halted,
  input logic                  halt_release
);

  // A write of ERROR with bit 0 set, taken from the port
  logic halt_clear_write;

  assign halt_clear_write = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr
                         && ({apb_paddr[APB_ADDR_W-1:2], 2'b00} == REG_ERROR)
                         && apb_pstrb[0] && apb_pwdata[0];

  // The bit is set a cycle after the contexts halt and cleared a cycle
  // before they leave the halt, so it may lag the halt but never outlast it
  error_halt_while_halted :
  assert property (@(posedge clk) disable iff (!rst_n)
    error_halt |-> (ctx_halted == '1) && status_halted)
  else $error("dmn_halt_checker: ERROR.HALT set, contexts halted %b, STATUS.HALTED %b",
              ctx_halted, status_halted);

  release_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    halt_release |-> $past(halt_clear_write && error_halt) && !error_halt)
  else $error("dmn_halt_checker: halt released without a clear of a set ERROR.HALT");

  // A clear in the cycle between the halt and the bit, which must not act
  cover_clear_before_bit : cover property (@(posedge clk) disable iff (!rst_n)
    halt_clear_write && !error_halt && (ctx_halted == '1));

  cover_release : cover property (@(posedge clk) disable iff (!rst_n) halt_release);

endmodule

bind dmn_core dmn_halt_checker #(
  .CONTEXTS(CONTEXTS)
) u_halt_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .apb_psel     (apb_psel),
  .apb_penable  (apb_penable),
  .apb_pwrite   (apb_pwrite),
  .apb_paddr    (apb_paddr),
  .apb_pwdata   (apb_pwdata),
  .apb_pstrb    (apb_pstrb),
  .apb_pready   (apb_pready),
  .apb_pslverr  (apb_pslverr),
  .error_halt   (u_regs.regs_error_q[0]),
  .status_halted(ctrl_regs_status.halted),
  .ctx_halted   (u_job_ctrl.halted),
  .halt_release (u_job_ctrl.halt_release)
);
