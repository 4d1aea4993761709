// APB4 master with blocking read and write tasks
module dmn_apb_master #(
  parameter int unsigned ADDR_W = 12,
  parameter int unsigned DATA_W = 32
) (
  input  logic                clk,
  output logic                psel,
  output logic                penable,
  output logic                pwrite,
  output logic [ADDR_W-1:0]   paddr,
  output logic [DATA_W-1:0]   pwdata,
  output logic [DATA_W/8-1:0] pstrb,
  output logic [2:0]          pprot,
  input  logic [DATA_W-1:0]   prdata,
  input  logic                pready,
  input  logic                pslverr
);

  // An expect_err of 2 accepts either response
  localparam int ERR_ANY = 2;

  int unsigned max_wait = 100000;
  int unsigned errors_seen = 0;
  int unsigned failures = 0;
  int unsigned transfers = 0;
  longint      last_done_cycle = 0;
  int unsigned last_waits = 0;
  longint      cycle = 0;
  bit          busy = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Signals change on the falling edge and are sampled on the rising edge.
  // Driving them with blocking writes there keeps the order of consecutive
  // writes to one signal in every simulator.
  task automatic transfer(input logic write, input logic [ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] wdata, input logic [DATA_W/8-1:0] strb,
                          output logic [DATA_W-1:0] rdata, output logic slverr);
    int unsigned waited;
    wait (!busy);
    busy = 1;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : '0;
    pstrb = write ? strb : '0;
    pprot = 3'b000;
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    forever begin
      @(posedge clk);
      if (pready) begin
        break;
      end
      waited++;
      if (waited > max_wait) begin
        failures++;
        $error("dmn_apb_master: no PREADY after %0d cycles at %h", waited, addr);
        break;
      end
    end
    rdata = prdata;
    slverr = pslverr;
    last_done_cycle = cycle;
    last_waits = waited;
    transfers++;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    busy = 0;
  endtask

  function automatic bit check_response(string kind, logic [ADDR_W-1:0] addr, logic slverr,
                                        int expect_err);
    if (slverr) begin
      errors_seen++;
    end
    if (expect_err != ERR_ANY && slverr != expect_err[0]) begin
      failures++;
      $error("dmn_apb_master: %s %h returned PSLVERR %0d, expected %0d", kind, addr, slverr,
             expect_err);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       input logic [DATA_W/8-1:0] strb = '1, input int expect_err = 0);
    logic [DATA_W-1:0] unused;
    logic slverr;
    transfer(1'b1, addr, data, strb, unused, slverr);
    void'(check_response("write", addr, slverr, expect_err));
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      input int expect_err = 0);
    logic slverr;
    transfer(1'b0, addr, '0, '0, data, slverr);
    void'(check_response("read", addr, slverr, expect_err));
  endtask

endmodule
