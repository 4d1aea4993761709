// Reset of a netlist from unknown state: every control output known
//
// Nothing in the netlist, its cells or the macro models starts with a value.
// The bench holds every input idle and known, asserts rst_n, and checks the
// control outputs on every clock edge from the second cycle of reset to 200
// cycles after its release. DMN_SAMPLE_TOP selects the sample top.
module tb_gate_reset;
  import dmn_pkg::*;

  localparam int HALF_PERIOD = 1389;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #HALF_PERIOD clk = ~clk;

  // Idle inputs
  logic                  test_mode = 1'b0;
  logic                  apb_psel = 1'b0;
  logic                  apb_penable = 1'b0;
  logic                  apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [3:0]            apb_pstrb = '0;
  logic [2:0]            apb_pprot = '0;
  logic                  axi_awready = 1'b0;
  logic                  axi_wready = 1'b0;
  logic [AXI_ID_W-1:0]   axi_bid = '0;
  logic [1:0]            axi_bresp = '0;
  logic                  axi_bvalid = 1'b0;
  logic                  axi_arready = 1'b0;
  logic [AXI_ID_W-1:0]   axi_rid = '0;
  logic [DATA_W-1:0]     axi_rdata = '0;
  logic [1:0]            axi_rresp = '0;
  logic                  axi_rlast = 1'b0;
  logic                  axi_rvalid = 1'b0;
  logic                  smp_tvalid = 1'b0;
  logic [STREAM_W-1:0]   smp_tdata = '0;
  logic                  smp_tlast = 1'b0;

  // Outputs
  logic                  irq;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic [AXI_ID_W-1:0]   axi_awid;
  logic [ADDR_W-1:0]     axi_awaddr;
  logic [7:0]            axi_awlen;
  logic [2:0]            axi_awsize;
  logic [1:0]            axi_awburst;
  logic [3:0]            axi_awcache;
  logic [2:0]            axi_awprot;
  logic                  axi_awvalid;
  logic [DATA_W-1:0]     axi_wdata;
  logic [STRB_W-1:0]     axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_wvalid;
  logic                  axi_bready;
  logic [AXI_ID_W-1:0]   axi_arid;
  logic [ADDR_W-1:0]     axi_araddr;
  logic [7:0]            axi_arlen;
  logic [2:0]            axi_arsize;
  logic [1:0]            axi_arburst;
  logic [3:0]            axi_arcache;
  logic [2:0]            axi_arprot;
  logic                  axi_arvalid;
  logic                  axi_rready;
  logic                  smp_tready;

  // Every port of the top has a signal of its own name here
`ifdef DMN_SAMPLE_TOP
  localparam string TOP_NAME = "dmn_top_sample";

  dmn_top_sample dut (.*);
`else
  localparam string TOP_NAME = "dmn_top_covariance";

  assign smp_tready = 1'b0;

  dmn_top_covariance dut (.*);
`endif

  // Control outputs, one bit each
  localparam int NUM_CONTROLS = 9;

  function automatic string control_name(int index);
    case (index)
      0: return "apb_pready";
      1: return "apb_pslverr";
      2: return "axi_awvalid";
      3: return "axi_wvalid";
      4: return "axi_bready";
      5: return "axi_arvalid";
      6: return "axi_rready";
      7: return "smp_tready";
      8: return "irq";
      default: return "none";
    endcase
  endfunction

  logic [NUM_CONTROLS-1:0] controls;

  assign controls = {
    irq,
    smp_tready,
    axi_rready,
    axi_arvalid,
    axi_bready,
    axi_wvalid,
    axi_awvalid,
    apb_pslverr,
    apb_pready
  };

  int checks = 0;
  int faults = 0;

  task automatic check_controls(string phase, int cycle);
    for (int index = 0; index < NUM_CONTROLS; index++) begin
      checks++;
      if ($isunknown(controls[index])) begin
        if (faults < 20) begin
          $error("tb_gate_reset: %s is unknown in cycle %0d of %s", control_name(index), cycle,
                 phase);
        end
        faults++;
      end
    end
  endtask

  initial begin
    #1 rst_n = 1'b0;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle >= 1) begin
        check_controls("reset", cycle);
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      check_controls("the run after reset", cycle);
    end
    $display("%s from unknown state: %0d control checks, %0d unknown", TOP_NAME, checks, faults);
    if (checks != (RESET_CYCLES - 1 + RUN_CYCLES) * NUM_CONTROLS) begin
      $error("tb_gate_reset: %0d checks made", checks);
    end
    if (faults == 0) begin
      $display("gate_reset: %0d passed, 0 failed", checks);
    end else begin
      $display("gate_reset: %0d passed, %0d failed", checks - faults, faults);
      $error("tb_gate_reset: control outputs unknown");
    end
    $finish;
  end

endmodule
