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

  // Options, off by default. With back_to_back set, PSEL stays high from an
  // access phase straight into the next setup phase whenever the next
  // transfer is called before the falling edge that follows the completion.
  // read_pwdata is driven on PWDATA during reads.
  bit                back_to_back = 0;
  logic [DATA_W-1:0] read_pwdata = '0;
  bit                select_held = 0;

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
                          output logic [DATA_W-1:0] rdata, output logic slverr,
                          input logic [2:0] prot = 3'b000);
    int unsigned waited;
    wait (!busy);
    busy = 1;
    // Called at or after the falling edge that ends a held access phase: the
    // bus must go idle now, or the slave would see that access twice
    if (select_held && clk == 1'b0) begin
      release_select();
    end
    @(negedge clk);
    select_held = 0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : read_pwdata;
    pstrb = write ? strb : '0;
    pprot = prot;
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
    if (back_to_back) begin
      select_held = 1;
      busy = 0;
      return;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    busy = 0;
  endtask

  function automatic void release_select();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    select_held = 0;
  endfunction

  // Held access phase with no transfer waiting: the bus goes idle
  always @(negedge clk) begin
    if (select_held && !busy) begin
      release_select();
    end
  end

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
