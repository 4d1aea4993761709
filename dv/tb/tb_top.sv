// Top-level testbench of the covariance variant
module tb_top;
  import dmn_pkg::*;

  // Clock and reset
  localparam int HALF_PERIOD = 1389;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic test_mode = 1'b0;
  logic irq;

  always #HALF_PERIOD clk = ~clk;

  // Power-on reset: a falling edge before the first clock edge, so the
  // asynchronous reset acts at once even from a random initial state
  initial #1 rst_n = 1'b0;

  // APB
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0]            apb_pstrb;
  logic [2:0]            apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;

  // AXI
  logic [AXI_ID_W-1:0] axi_awid;
  logic [ADDR_W-1:0]   axi_awaddr;
  logic [7:0]          axi_awlen;
  logic [2:0]          axi_awsize;
  logic [1:0]          axi_awburst;
  logic [3:0]          axi_awcache;
  logic [2:0]          axi_awprot;
  logic                axi_awvalid;
  logic                axi_awready;
  logic [DATA_W-1:0]   axi_wdata;
  logic [STRB_W-1:0]   axi_wstrb;
  logic                axi_wlast;
  logic                axi_wvalid;
  logic                axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0]          axi_bresp;
  logic                axi_bvalid;
  logic                axi_bready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [ADDR_W-1:0]   axi_araddr;
  logic [7:0]          axi_arlen;
  logic [2:0]          axi_arsize;
  logic [1:0]          axi_arburst;
  logic [3:0]          axi_arcache;
  logic [2:0]          axi_arprot;
  logic                axi_arvalid;
  logic                axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [DATA_W-1:0]   axi_rdata;
  logic [1:0]          axi_rresp;
  logic                axi_rlast;
  logic                axi_rvalid;
  logic                axi_rready;

  // Sample stream
  logic                smp_tvalid;
  logic                smp_tready;
  logic [STREAM_W-1:0] smp_tdata;
  logic                smp_tlast;

`ifdef DMN_SAMPLE_TOP
  localparam bit SAMPLE_TOP = 1'b1;

  dmn_top_sample dut (
    .smp_tvalid  (smp_tvalid),
    .smp_tready  (smp_tready),
    .smp_tdata   (smp_tdata),
    .smp_tlast   (smp_tlast),
`else
  localparam bit SAMPLE_TOP = 1'b0;

  assign smp_tready = 1'b0;

  dmn_top_covariance dut (
`endif
    .clk         (clk),
    .rst_n       (rst_n),
    .test_mode   (test_mode),
    .irq         (irq),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_paddr   (apb_paddr),
    .apb_pwdata  (apb_pwdata),
    .apb_pstrb   (apb_pstrb),
    .apb_pprot   (apb_pprot),
    .apb_prdata  (apb_prdata),
    .apb_pready  (apb_pready),
    .apb_pslverr (apb_pslverr),
    .axi_awid    (axi_awid),
    .axi_awaddr  (axi_awaddr),
    .axi_awlen   (axi_awlen),
    .axi_awsize  (axi_awsize),
    .axi_awburst (axi_awburst),
    .axi_awcache (axi_awcache),
    .axi_awprot  (axi_awprot),
    .axi_awvalid (axi_awvalid),
    .axi_awready (axi_awready),
    .axi_wdata   (axi_wdata),
    .axi_wstrb   (axi_wstrb),
    .axi_wlast   (axi_wlast),
    .axi_wvalid  (axi_wvalid),
    .axi_wready  (axi_wready),
    .axi_bid     (axi_bid),
    .axi_bresp   (axi_bresp),
    .axi_bvalid  (axi_bvalid),
    .axi_bready  (axi_bready),
    .axi_arid    (axi_arid),
    .axi_araddr  (axi_araddr),
    .axi_arlen   (axi_arlen),
    .axi_arsize  (axi_arsize),
    .axi_arburst (axi_arburst),
    .axi_arcache (axi_arcache),
    .axi_arprot  (axi_arprot),
    .axi_arvalid (axi_arvalid),
    .axi_arready (axi_arready),
    .axi_rid     (axi_rid),
    .axi_rdata   (axi_rdata),
    .axi_rresp   (axi_rresp),
    .axi_rlast   (axi_rlast),
    .axi_rvalid  (axi_rvalid),
    .axi_rready  (axi_rready)
  );

  // Job context of each address and response, taken from the DMA, so that
  // the memory model checks the addresses after an error for each context.
  // The AR and AW registers are loaded in the cycle a burst is granted.
  logic axi_arctx;
  logic axi_awctx;
  logic axi_rctx;
  logic axi_bctx;

`ifndef DMN_TB_NO_PROBES
  initial begin
    axi_arctx = 1'b0;
    axi_awctx = 1'b0;
  end

  always @(posedge clk) begin
    if (dut.u_core.u_dma.u_rd.grant_any) begin
      axi_arctx <= dut.u_core.u_dma.u_rd.burst_head_ctx[dut.u_core.u_dma.u_rd.grant_index];
    end
    if (dut.u_core.u_dma.u_wr.grant_any) begin
      axi_awctx <= dut.u_core.u_dma.u_wr.burst_head_ctx[dut.u_core.u_dma.u_wr.grant_index];
    end
  end

  assign axi_rctx = dut.u_core.u_dma.rd_bus_ctx;
  assign axi_bctx = dut.u_core.u_dma.wr_bus_ctx;
`else
  assign axi_arctx = 1'b0;
  assign axi_awctx = 1'b0;
  assign axi_rctx  = 1'b0;
  assign axi_bctx  = 1'b0;
`endif

  dmn_axi_mem #(
    .ADDR_W    (ADDR_W),
    .DATA_W    (DATA_W),
    .ID_W      (AXI_ID_W),
    .MAX_BEATS (BURST_MAX)
  ) mem (
    .clk     (clk),
    .rst_n   (rst_n),
    .awid    (axi_awid),
    .awaddr  (axi_awaddr),
    .awlen   (axi_awlen),
    .awsize  (axi_awsize),
    .awburst (axi_awburst),
    .awvalid (axi_awvalid),
    .awready (axi_awready),
    .wdata   (axi_wdata),
    .wstrb   (axi_wstrb),
    .wlast   (axi_wlast),
    .wvalid  (axi_wvalid),
    .wready  (axi_wready),
    .bid     (axi_bid),
    .bresp   (axi_bresp),
    .bvalid  (axi_bvalid),
    .bready  (axi_bready),
    .arid    (axi_arid),
    .araddr  (axi_araddr),
    .arlen   (axi_arlen),
    .arsize  (axi_arsize),
    .arburst (axi_arburst),
    .arvalid (axi_arvalid),
    .arready (axi_arready),
    .rid     (axi_rid),
    .rdata   (axi_rdata),
    .rresp   (axi_rresp),
    .rlast   (axi_rlast),
    .rvalid  (axi_rvalid),
    .rready  (axi_rready),
    .arctx   (axi_arctx),
    .awctx   (axi_awctx),
    .rctx    (axi_rctx),
    .bctx    (axi_bctx)
  );

  // The host's CTRL write that sets ENABLE ends a halt for the memory
  // model's check of addresses after an error response
  always @(posedge clk) begin
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_CTRL &&
        apb_pstrb[0] && apb_pwdata[0]) begin
      mem.host_resumed();
    end
  end

  dmn_apb_master #(
    .ADDR_W (APB_ADDR_W),
    .DATA_W (APB_DATA_W)
  ) apb (
    .clk     (clk),
    .psel    (apb_psel),
    .penable (apb_penable),
    .pwrite  (apb_pwrite),
    .paddr   (apb_paddr),
    .pwdata  (apb_pwdata),
    .pstrb   (apb_pstrb),
    .pprot   (apb_pprot),
    .prdata  (apb_prdata),
    .pready  (apb_pready),
    .pslverr (apb_pslverr)
  );

  dmn_stream_src #(
    .DATA_W (STREAM_W)
  ) src (
    .clk    (clk),
    .tvalid (smp_tvalid),
    .tready (smp_tready),
    .tdata  (smp_tdata),
    .tlast  (smp_tlast)
  );

  dmn_stream_checker stream_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .smp_tvalid (smp_tvalid),
    .smp_tready (smp_tready),
    .smp_tdata  (smp_tdata),
    .smp_tlast  (smp_tlast)
  );

  // ID register of this release, from the interface chapter
  localparam logic [31:0] ID_EXPECTED = 32'h444D_4E12;

  // Memory map of the rings
  localparam logic [31:0] RING_BASE_ADDR = 32'h0000_1000;
  localparam logic [31:0] CQ_BASE_ADDR = 32'h0008_0000;

  // One job: the generator's outputs and what the testbench expects
  typedef struct {
    string        dir;
    logic [31:0]  desc_addr;
    logic [31:0]  tag;
    logic [31:0]  sig_tag;
    logic [31:0]  sig_base;
    logic [31:0]  sy_base;
    int           sy_pitch;
    logic [31:0]  list_base;
    logic [31:0]  conv_base;
    int           list_capacity;
    int           sweep_limit;
    int           num_list;
    int           num_records;
    int           num_users;
    int           sig_len;
    int           sweeps;
    int           model_status;
    logic [127:0] completion;
    logic [127:0] list[$];
    logic [127:0] records[$];
    logic [7:0]   forced_status;
    bit           forced_zero_tag;
    bit           params_kept;
    int           num_antennas;
    int           frame_beats;
    string        frame_lengths;
    longint       frame_first;
    longint       frame_last;
    bit           pending;
    bit           tag_either;
    bit           collected_early;
    longint       completion_cycle;
    int           num_aps;
    int           users;
    logic [31:0]  ap_table;
    logic [31:0]  beta_base;
    logic [31:0]  ap_sy_base[NBANKS_MAX];
    string        bank_updates;
    string        bank_writes;
    string        pending_all;
  } job_t;

  job_t   jobs[$];
  bit     cell_free_queued = 1'b0;
  int     errors = 0;
  longint cycle = 0;
  longint budget = 0;
  string  test_name;
  string  case_dir;

  // Ring state as the host sees it
  int unsigned ring_size = 16;
  int unsigned cq_size = 16;
  int unsigned ring_tail = 0;
  int unsigned cq_head = 0;
  int          submitted = 0;
  int          completed = 0;
  int          cq_full_seen = 0;
  int          lost = 0;
  int          visible_at_clear = 0;
  logic [31:0] ctrl_run = 32'h1;

  function automatic void fail(string message);
    errors++;
    $error("tb_top: %s", message);
  endfunction

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (budget > 0 && cycle > budget) begin
      $error("tb_top: watchdog, test %s exceeded its budget of %0d cycles", test_name, budget);
      $display("TEST FAILED %s (watchdog)", test_name);
      $finish;
    end
  end

  // Bus rules that the memory model does not know
  // The first clock edge is left out: from a random initial state it is the
  // edge that clears flops whose reset was already low at time zero
  always @(posedge clk) begin
    if (!rst_n && cycle > 0) begin
      if (axi_arvalid || axi_awvalid || axi_wvalid || axi_rready || axi_bready) begin
        fail("AXI VALID or READY high in reset");
      end
      if (apb_pready) begin
        fail("PREADY high in reset");
      end
    end else if (rst_n) begin
      if (axi_arvalid && (axi_arcache != 4'b0011 || axi_arprot != 3'b000)) begin
        fail($sformatf("ARCACHE %b ARPROT %b", axi_arcache, axi_arprot));
      end
      if (axi_awvalid && (axi_awcache != 4'b0011 || axi_awprot != 3'b000)) begin
        fail($sformatf("AWCACHE %b AWPROT %b", axi_awcache, axi_awprot));
      end
      // β columns are read only for a cell-free job
      if (axi_arvalid && axi_arid == 2'(RD_BETA) && !cell_free_queued) begin
        fail("β read with no cell-free job queued");
      end
      if (axi_awvalid && axi_awid > 2'd1) begin
        fail($sformatf("write ID %0d", axi_awid));
      end
    end
  end

  // Read-only monitor state for the abort and performance tests
  longint completion_issue_cycle = -1;
  longint result_aw_count = 0;
  longint result_b_count = 0;
  bit     completion_armed = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_awvalid && axi_awready && axi_awid == 2'(WR_RESULT)) begin
        result_aw_count <= result_aw_count + 1;
      end
      if (axi_bvalid && axi_bready && axi_bid == 2'(WR_RESULT)) begin
        result_b_count <= result_b_count + 1;
      end
      if (completion_armed && completion_issue_cycle < 0 &&
          ((axi_awvalid && axi_awid == 2'(WR_COMPLETION)) ||
           (axi_wvalid && result_aw_count == result_b_count &&
            !(axi_awvalid && axi_awid == 2'(WR_RESULT))))) begin
        completion_issue_cycle <= cycle;
      end
    end
  end

  // Plusargs
  function automatic int arg_int(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) begin
      return value;
    end
    return default_value;
  endfunction

  function automatic string arg_str(string name, string default_value);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) begin
      return value;
    end
    return default_value;
  endfunction

  function automatic int parse_number(string text);
    int value;
    if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X")) begin
      void'($sscanf(text.substr(2, text.len() - 1), "%h", value));
    end else begin
      void'($sscanf(text, "%d", value));
    end
    return value;
  endfunction

  // Comma-separated integers, -1 where empty
  function automatic int list_item(string text, int index);
    int position;
    int start;
    int item;
    start = 0;
    item = 0;
    for (position = 0; position <= text.len(); position++) begin
      if (position == text.len() || text[position] == ",") begin
        if (item == index) begin
          if (position == start) begin
            return -1;
          end
          return parse_number(text.substr(start, position - 1));
        end
        item++;
        start = position + 1;
      end
    end
    return -1;
  endfunction

  // Generator outputs
  function automatic void read_job_file(ref job_t job);
    int fd;
    string line;
    string key;
    string value;
    int equals;
    fd = $fopen({job.dir, "/job.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", job.dir, "/job.txt"});
      return;
    end
    while ($fgets(line, fd) > 0) begin
      equals = -1;
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "=" && equals < 0) begin
          equals = i;
        end
      end
      if (equals <= 0) begin
        continue;
      end
      key = line.substr(0, equals - 1);
      value = line.substr(equals + 1, line.len() - 1);
      while (value.len() > 0 && (value[value.len() - 1] == "\n" ||
                                 value[value.len() - 1] == 8'd13 ||
                                 value[value.len() - 1] == " ")) begin
        value = value.substr(0, value.len() - 2);
      end
      case (key)
        "desc_addr":  job.desc_addr = parse_number(value);
        "K":          job.num_users = parse_number(value);
        "L":          job.sig_len = parse_number(value);
        "sweep_limit": job.sweep_limit = parse_number(value);
        "num_list":   job.num_list = parse_number(value);
        "num_records": job.num_records = parse_number(value);
        "sweeps":     job.sweeps = parse_number(value);
        "status":     job.model_status = parse_number(value);
        "M":          job.num_antennas = parse_number(value);
        "frame_beats": job.frame_beats = parse_number(value);
        "frame_lengths": job.frame_lengths = value;
        "aps", "num_aps": job.num_aps = parse_number(value);
        "users":      job.users = parse_number(value);
        "ap_table":   job.ap_table = parse_number(value);
        "beta_base":  job.beta_base = parse_number(value);
        "ap0_sy_base": job.ap_sy_base[0] = parse_number(value);
        "ap1_sy_base": job.ap_sy_base[1] = parse_number(value);
        "ap2_sy_base": job.ap_sy_base[2] = parse_number(value);
        "ap3_sy_base": job.ap_sy_base[3] = parse_number(value);
        "bank_updates": job.bank_updates = value;
        "bank_writes": job.bank_writes = value;
        "pending_all": job.pending_all = value;
        default: ;
      endcase
    end
    $fclose(fd);
  endfunction

  function automatic void read_expect_file(ref job_t job);
    int fd;
    int got;
    string kind;
    int index;
    logic [127:0] value;
    bit have_completion;
    have_completion = 0;
    fd = $fopen({job.dir, "/expect.hex"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", job.dir, "/expect.hex"});
      return;
    end
    while (!$feof(fd)) begin
      got = $fscanf(fd, "%s %d %h\n", kind, index, value);
      if (got != 3) begin
        if (!$feof(fd)) begin
          fail({"bad line in ", job.dir, "/expect.hex"});
        end
        break;
      end
      case (kind)
        "completion": begin
          job.completion = value;
          have_completion = 1;
        end
        "list": begin
          if (index != job.list.size()) begin
            fail($sformatf("list entry %0d out of order in %s", index, job.dir));
          end
          job.list.push_back(value);
        end
        "record": begin
          if (index != job.records.size()) begin
            fail($sformatf("record %0d out of order in %s", index, job.dir));
          end
          job.records.push_back(value);
        end
        "gamma": ;
        default: fail({"unknown line kind ", kind, " in ", job.dir, "/expect.hex"});
      endcase
    end
    $fclose(fd);
    if (!have_completion) begin
      fail({"no completion in ", job.dir, "/expect.hex"});
    end
  endfunction

  // Fields that the descriptor in the image gives
  task automatic read_descriptor(int index);
    logic [511:0] desc;
    job_t job;
    job = jobs[index];
    for (int beat = 0; beat < 4; beat++) begin
      desc[beat*128 +: 128] = mem.read_beat(job.desc_addr + 32'(16 * beat));
    end
    job.tag = desc[0 +: 32];
    job.num_users = int'(desc[32 +: 16]);
    job.sig_len = int'(desc[48 +: 8]);
    job.sweep_limit = int'(desc[56 +: 8]);
    job.sig_tag = desc[128 +: 32];
    job.sig_base = desc[160 +: 32];
    job.sy_base = desc[192 +: 32];
    job.sy_pitch = int'(desc[224 +: 32]);
    job.list_base = desc[256 +: 32];
    job.list_capacity = int'(desc[288 +: 16]);
    job.conv_base = desc[320 +: 32];
    jobs[index] = job;
  endtask

  task automatic load_job(int index);
    int beats;
    beats = mem.load_hex({jobs[index].dir, "/image.hex"});
    if (beats <= 0) begin
      fail({"empty image in ", jobs[index].dir});
    end
    read_descriptor(index);
    jobs[index].pending = 1'b1;
    jobs[index].collected_early = 1'b0;
    if (SAMPLE_TOP) begin
      queue_frame(index);
    end
  endtask

  function automatic void read_jobs();
    int count;
    count = arg_int("JOBS", 1);
    for (int i = 0; i < count; i++) begin
      job_t job;
      job.dir = $sformatf("%s/job%0d", case_dir, i);
      job.forced_status = 8'hff;
      job.forced_zero_tag = 0;
      job.frame_first = -1;
      job.frame_last = -1;
      job.params_kept = 0;
      job.pending = 0;
      job.tag_either = 0;
      job.collected_early = 0;
      job.completion_cycle = -1;
      job.num_aps = 0;
      job.users = 0;
      job.bank_updates = "";
      job.bank_writes = "";
      job.pending_all = "";
      read_job_file(job);
      read_expect_file(job);
      if (job.num_aps > 0) begin
        cell_free_queued = 1'b1;
      end
      jobs.push_back(job);
    end
  endfunction

  // Registers
  task automatic reg_write(logic [11:0] addr, logic [31:0] data, int expect_err = 0);
    apb.write(addr, data, 4'hf, expect_err);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    apb.read(addr, data, 0);
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask,
                            string name);
    logic [31:0] value;
    apb.read(addr, value, 0);
    if ((value & mask) !== (expected & mask)) begin
      fail($sformatf("%s reads %h, expected %h (mask %h)", name, value, expected, mask));
    end
  endtask

  function automatic logic [16:0] ring_pointer(int unsigned position, int unsigned size);
    return {1'(position / size), 16'(position % size)};
  endfunction

  // Context register banks. The names differ from the package's so that
  // the testbench builds with and without them.
  localparam logic [11:0] BANK_BASE = 12'h100;
  localparam logic [11:0] BANK_STRIDE = 12'h040;
  localparam logic [11:0] BANK_STATUS = 12'h00;
  localparam logic [11:0] BANK_JOB_INDEX = 12'h04;
  localparam logic [11:0] BANK_JOB_TAG = 12'h08;
  localparam logic [11:0] BANK_JOB_SHAPE = 12'h0c;
  localparam logic [11:0] BANK_JOB_ANTENNAS = 12'h10;
  localparam logic [11:0] BANK_JOB_INV_SIGMA2 = 12'h14;
  localparam logic [11:0] BANK_JOB_EXIT_LO = 12'h18;
  localparam logic [11:0] BANK_JOB_EXIT_HI = 12'h1c;
  localparam logic [11:0] BANK_JOB_DECIDE_LO = 12'h20;
  localparam logic [11:0] BANK_JOB_DECIDE_HI = 12'h24;
  localparam logic [11:0] BANK_JOB_SIGS = 12'h28;
  localparam int BANK_WORDS = 11;
  localparam logic [3:0] PHASE_WAITING_FOR_SET = 4'd10;

  // BUILD.CONTEXTS (bits 10:9) read zero in release 1.0, whose register file
  // has no context banks either
  localparam logic [31:0] BUILD_CONTEXTS_MASK = 32'h0000_0600;

  // Contexts as the register file reports them; one where it has no count
  bit ctx_regs_present = 1'b0;
  int design_contexts = 1;

  function automatic logic [11:0] ctx_reg(int context_index, logic [11:0] offset);
    return BANK_BASE + 12'(context_index) * BANK_STRIDE + offset;
  endfunction

  task automatic check_build_contexts();
    logic [31:0] build;
    reg_read(REG_BUILD, build);
    ctx_regs_present = build[10:9] != 0;
    design_contexts = ctx_regs_present ? int'(build[10:9]) : 1;
    if (!ctx_regs_present) begin
      $display("tb_top: BUILD has no context count, so the per-context registers are not checked");
      return;
    end
    if (int'(build[10:9]) != int'(CONTEXTS)) begin
      fail($sformatf("BUILD %h names %0d contexts, the build has %0d", build, build[10:9],
                     CONTEXTS));
    end
  endtask

  // The bank of the context that holds a ring pointer, -1 if none does
  task automatic find_context(logic [16:0] pointer, output int found);
    logic [31:0] status;
    logic [31:0] index;
    found = -1;
    for (int c = 0; c < int'(CONTEXTS); c++) begin
      reg_read(ctx_reg(c, BANK_STATUS), status);
      reg_read(ctx_reg(c, BANK_JOB_INDEX), index);
      if (status[0] && index[16:0] == pointer) begin
        found = c;
      end
    end
  endtask

  // Shadow parameters of the job a context holds
  task automatic check_context_shadow(int context_index, int index);
    logic [511:0] desc;
    logic [16:0] pointer;
    string name;
    for (int beat = 0; beat < 4; beat++) begin
      desc[beat*128 +: 128] = mem.read_beat(jobs[index].desc_addr + 32'(16 * beat));
    end
    pointer = jobs[index].completion[48:32];
    name = $sformatf("context %0d, job %0d: ", context_index, index);
    reg_expect(ctx_reg(context_index, BANK_STATUS), 32'h1, 32'h1, {name, "CTX_STATUS.BUSY"});
    reg_expect(ctx_reg(context_index, BANK_JOB_INDEX), 32'(pointer), 32'h1_ffff,
               {name, "CTX_JOB_INDEX"});
    reg_expect(ctx_reg(context_index, BANK_JOB_TAG), desc[31:0], '1, {name, "CTX_JOB_TAG"});
    reg_expect(ctx_reg(context_index, BANK_JOB_SHAPE), desc[63:32], '1, {name, "CTX_JOB_SHAPE"});
    reg_expect(ctx_reg(context_index, BANK_JOB_ANTENNAS), desc[95:64], '1,
               {name, "CTX_JOB_ANTENNAS"});
    reg_expect(ctx_reg(context_index, BANK_JOB_INV_SIGMA2), desc[127:96], '1,
               {name, "CTX_JOB_INV_SIGMA2"});
    reg_expect(ctx_reg(context_index, BANK_JOB_EXIT_LO), desc[415:384], '1,
               {name, "CTX_JOB_EXIT_LO"});
    reg_expect(ctx_reg(context_index, BANK_JOB_EXIT_HI), 32'(desc[422:416]), '1,
               {name, "CTX_JOB_EXIT_HI"});
    reg_expect(ctx_reg(context_index, BANK_JOB_DECIDE_LO), desc[479:448], '1,
               {name, "CTX_JOB_DECIDE_LO"});
    reg_expect(ctx_reg(context_index, BANK_JOB_DECIDE_HI), 32'(desc[486:480]), '1,
               {name, "CTX_JOB_DECIDE_HI"});
  endtask

  // After a completion no context may still hold the job, and a build with
  // one context reads zero in the second bank
  task automatic check_context_released(int index);
    int holder;
    if (!ctx_regs_present) begin
      return;
    end
    find_context(jobs[index].completion[48:32], holder);
    if (holder >= 0) begin
      fail($sformatf("context %0d still holds job %0d after its completion", holder, index));
    end
    if (CONTEXTS == 1) begin
      for (int word = 0; word < BANK_WORDS; word++) begin
        reg_expect(ctx_reg(1, 12'(4 * word)), 0, '1,
                   $sformatf("second context bank word %0d with one context", word));
      end
    end
  endtask

  // Reset and ring set-up
  task automatic apply_reset(int cycles = 5);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    stream_after_reset();
  endtask

  task automatic configure_rings();
    reg_write(REG_RING_BASE, RING_BASE_ADDR);
    reg_write(REG_RING_SIZE, ring_size);
    reg_write(REG_CQ_BASE, CQ_BASE_ADDR);
    reg_write(REG_CQ_SIZE, cq_size);
    reg_write(REG_INT_ENABLE, 32'h3);
    ring_tail = 0;
    cq_head = 0;
    if (SAMPLE_TOP) begin
      enable_stream();
    end
  endtask

  task automatic check_reset_values();
    logic [31:0] build;
    build = {16'(K_MAX), 2'd0, 3'(NBANKS), 2'd0, SAMPLE_TOP, 8'(LANES)};
    reg_expect(REG_ID, ID_EXPECTED, '1, "ID");
    reg_expect(REG_BUILD, build, ~BUILD_CONTEXTS_MASK, "BUILD");
    check_build_contexts();
    reg_expect(REG_CTRL, 0, '1, "CTRL");
    reg_expect(REG_STATUS, 32'h0001_0000, '1, "STATUS");
    reg_expect(REG_ERROR, 0, '1, "ERROR");
    reg_expect(REG_FLAGS, 0, '1, "FLAGS");
    reg_expect(REG_INT_STATUS, 0, '1, "INT_STATUS");
    reg_expect(REG_RING_HEAD, 0, '1, "RING_HEAD");
    reg_expect(REG_RING_TAIL, 0, '1, "RING_TAIL");
    reg_expect(REG_CQ_TAIL, 0, '1, "CQ_TAIL");
    reg_expect(REG_SIG_SHAPE, 0, 32'h8000_0000, "SIG_SHAPE.VALID");
    if (irq !== 1'b0) begin
      fail("irq high after reset");
    end
  endtask

  task automatic submit(int count);
    ring_tail += count;
    reg_write(REG_RING_TAIL, 32'(ring_pointer(ring_tail % (2 * ring_size), ring_size)));
    reg_write(REG_CTRL, ctrl_run);
    submitted += count;
  endtask

  // Expected completion entry of a job
  function automatic logic [127:0] expected_completion(job_t job);
    logic [127:0] entry;
    entry = job.completion;
    if (job.forced_status != 8'hff) begin
      entry[127:64] = '0;
      entry[63:56] = job.forced_status;
      if (job.forced_zero_tag) begin
        entry[31:0] = '0;
      end
    end
    return entry;
  endfunction

  // Results in memory
  task automatic check_results(int index);
    job_t job;
    logic [127:0] seen;
    job = jobs[index];
    for (int i = 0; i < job.list.size(); i++) begin
      seen = mem.read_beat(job.list_base + 32'(16 * i));
      if (seen !== job.list[i]) begin
        fail($sformatf("job %0d list entry %0d: %h, expected %h", index, i, seen, job.list[i]));
      end
    end
    if (mem.has_beat(job.list_base + 32'(16 * job.list.size()))) begin
      fail($sformatf("job %0d: list entry %0d written beyond the expected %0d", index,
                     job.list.size(), job.list.size()));
    end
    for (int i = 0; i < job.records.size(); i++) begin
      seen = mem.read_beat(job.conv_base + 32'(16 * i));
      if (seen !== job.records[i]) begin
        fail($sformatf("job %0d record %0d: %h, expected %h", index, i, seen, job.records[i]));
      end
    end
    if (mem.has_beat(job.conv_base + 32'(16 * job.records.size()))) begin
      fail($sformatf("job %0d: record %0d written beyond the expected %0d", index,
                     job.records.size(), job.records.size()));
    end
  endtask

  // Completion slot, checked against the job that should own it
  task automatic check_completion(int index, int slot);
    logic [127:0] seen;
    logic [127:0] expected;
    seen = mem.read_beat(CQ_BASE_ADDR + 32'(16 * slot));
    expected = expected_completion(jobs[index]);
    // An abort during the descriptor check may land before or after the tag
    if (jobs[index].tag_either && seen[31:0] === '0) begin
      expected[31:0] = '0;
    end
    if (seen !== expected) begin
      fail($sformatf("job %0d completion: %h, expected %h", index, seen, expected));
    end else begin
      $display("tb_top: job %0d completion %h (status %0d) matches", index, seen, seen[63:56]);
    end
    if (seen[63:56] == 8'(STATUS_OK) && jobs[index].forced_status == 8'hff) begin
      check_results(index);
    end
  endtask

  // Owner of a completion entry, by its ring pointer. The job the caller
  // waits for is taken first; otherwise the oldest loaded job not yet
  // collected that has the pointer.
  function automatic int entry_owner(int index, logic [127:0] seen);
    if (index >= 0 && index < jobs.size() &&
        expected_completion(jobs[index]) [48:32] == seen[48:32]) begin
      return index;
    end
    foreach (jobs[i]) begin
      if (jobs[i].pending && expected_completion(jobs[i]) [48:32] == seen[48:32]) begin
        return i;
      end
    end
    return -1;
  endfunction

  always @(negedge rst_n) begin
    foreach (jobs[i]) begin
      jobs[i].collected_early = 1'b0;
    end
  end

  // Waits until job index has its completion; every entry on the way is
  // checked against the job that owns its ring pointer and freed
  task automatic collect(int index, int hold_cycles = 0);
    int owner;
    if (index >= 0 && index < jobs.size() && jobs[index].collected_early) begin
      jobs[index].collected_early = 1'b0;
      return;
    end
    do begin
      collect_next(index, owner, hold_cycles);
      if (owner < 0) begin
        return;
      end
      if (owner != index) begin
        if (CONTEXTS == 1) begin
          fail($sformatf("job %0d completed ahead of job %0d with one context", owner, index));
        end
        jobs[owner].collected_early = 1'b1;
      end
    end while (owner != index);
  endtask

  // Where the block stands when a completion is long in coming
  longint waiting_since;

  task automatic report_waiting();
    logic [31:0] status;
    logic [31:0] context_status;
    logic [31:0] context_index;
    string text;
    reg_read(REG_STATUS, status);
    text = $sformatf("STATUS %h", status);
    if (ctx_regs_present) begin
      for (int c = 0; c < int'(CONTEXTS); c++) begin
        reg_read(ctx_reg(c, BANK_STATUS), context_status);
        reg_read(ctx_reg(c, BANK_JOB_INDEX), context_index);
        text = {text, $sformatf(", context %0d status %h index %h", c, context_status,
                                context_index)};
      end
    end
    $display("tb_top: no completion for %0d cycles: %s", cycle - waiting_since, text);
  endtask

  // Waits for the next completion entry, checks it and frees its slot
  task automatic collect_next(int hint, output int owner, input int hold_cycles = 0);
    logic [31:0] tail;
    logic [31:0] int_status;
    logic [127:0] seen;
    owner = -1;
    waiting_since = cycle;
    forever begin
      int distance;
      reg_read(REG_CQ_TAIL, tail);
      distance = (int'(tail[16]) * int'(cq_size) + int'(tail[15:0]) + 2 * int'(cq_size) -
                  completed % (2 * int'(cq_size))) % (2 * int'(cq_size));
      if (tail[15:0] >= cq_size || distance > int'(cq_size)) begin
        fail($sformatf("CQ_TAIL %h is not within %0d entries of %0d completions", tail,
                       cq_size, completed));
        return;
      end
      if (distance > 0) begin
        break;
      end
      if (cycle - waiting_since >= 100000 && (cycle - waiting_since) % 100000 < 64) begin
        report_waiting();
      end
      repeat (32) @(posedge clk);
    end
    seen = mem.read_beat(CQ_BASE_ADDR + 32'(16 * (completed % cq_size)));
    owner = entry_owner(hint, seen);
    if (owner < 0) begin
      fail($sformatf("completion %h names ring pointer %h, which no pending job holds", seen,
                     seen[48:32]));
      return;
    end
    jobs[owner].pending = 1'b0;
    jobs[owner].completion_cycle = cycle;
    // An entry that was already visible when the host last cleared DONE may
    // have had its DONE cleared with the earlier one
    if (completed >= visible_at_clear) begin
      reg_read(REG_INT_STATUS, int_status);
      if (!int_status[0]) begin
        fail("INT_STATUS.DONE not set after a completion");
      end
      if (irq !== 1'b1) begin
        fail("irq low with INT_STATUS.DONE set and enabled");
      end
    end
    check_completion(owner, completed % cq_size);
    if (hold_cycles > 0) begin
      logic [31:0] status;
      longint release_cycle;
      bit full;
      release_cycle = cycle + hold_cycles;
      full = 0;
      while (cycle < release_cycle) begin
        reg_read(REG_STATUS, status);
        full |= status[17];
        repeat (16) @(posedge clk);
      end
      if (full) begin
        cq_full_seen++;
      end
    end
    completed++;
    cq_head = completed % (2 * cq_size);
    reg_write(REG_INT_STATUS, 32'h1);
    reg_read(REG_CQ_TAIL, tail);
    visible_at_clear = completed + (int'(tail[16]) * int'(cq_size) + int'(tail[15:0]) +
                                    2 * int'(cq_size) - completed % (2 * int'(cq_size))) %
                                   (2 * int'(cq_size));
    reg_write(REG_CQ_HEAD, 32'(ring_pointer(cq_head, cq_size)));
  endtask

  // Registers that describe the last job, valid when it ran alone
  task automatic check_job_registers(int index);
    job_t job;
    logic [127:0] entry;
    logic [31:0] flags;
    job = jobs[index];
    entry = expected_completion(job);
    if (job.model_status == 0 && !job.forced_zero_tag && !job.params_kept) begin
      reg_expect(REG_JOB_TAG, job.tag, '1, "JOB_TAG");
      reg_expect(REG_JOB_SHAPE, {8'(job.sweep_limit), 8'(job.sig_len), 16'(job.num_users)},
                 '1, "JOB_SHAPE");
    end
    case (entry[63:56])
      8'(STATUS_PARAM_ERROR): reg_expect(REG_ERROR, 32'h4, 32'h4, "ERROR.PARAM");
      8'(STATUS_BUS_ERROR):   reg_expect(REG_ERROR, 32'h2, 32'h2, "ERROR.BUS");
      8'(STATUS_ABORTED):     reg_expect(REG_ERROR, 32'h8, 32'h8, "ERROR.ABORT");
      8'(STATUS_STREAM_ERROR): reg_expect(REG_ERROR, 32'h10, 32'h10, "ERROR.STREAM");
      default: ;
    endcase
    if (entry[63:56] == 8'(STATUS_OK)) begin
      reg_expect(REG_LAST_SWEEPS, 32'(entry[79:72]), 32'hff, "LAST_SWEEPS");
      reg_expect(REG_LAST_UPDATES, 32'(job.num_users * int'(entry[79:72])), '1, "LAST_UPDATES");
      reg_read(REG_FLAGS, flags);
      if ((flags[3:0] & entry[67:64]) != entry[67:64]) begin
        fail($sformatf("FLAGS %h lacks the completion flags %h", flags, entry[67:64]));
      end
    end
    check_job_shadow(index);
    check_context_released(index);
    reg_write(REG_FLAGS, 32'hf);
    reg_write(REG_ERROR, 32'h1f);
  endtask

  // Regions every job may write, from its descriptor
  function automatic void check_write_regions();
    foreach (mem.wr_log[i]) begin
      logic [31:0] first;
      logic [31:0] last;
      bit allowed;
      first = mem.wr_log[i].addr;
      last = first + 32'(16 * mem.wr_log[i].len - 1);
      allowed = 0;
      if (mem.wr_log[i].id == 2'(WR_COMPLETION)) begin
        allowed = first >= CQ_BASE_ADDR && last < CQ_BASE_ADDR + 32'(16 * cq_size);
      end else begin
        foreach (jobs[j]) begin
          if ((first >= jobs[j].list_base &&
               last < jobs[j].list_base + 32'(16 * jobs[j].list_capacity)) ||
              (first >= jobs[j].conv_base &&
               last < jobs[j].conv_base + 32'(16 * jobs[j].sweep_limit))) begin
            allowed = 1;
          end
        end
      end
      if (!allowed) begin
        fail($sformatf("write id %0d at %h, %0d beats, outside every result region",
                       mem.wr_log[i].id, first, mem.wr_log[i].len));
      end
    end
  endfunction

  function automatic void set_knobs();
    int stall;
    int latency;
    stall = arg_int("STALL", 0);
    latency = arg_int("LAT", 2);
    mem.set_stalls(stall, stall, stall, stall, stall);
    mem.set_latency(arg_int("LAT_MIN", 1), latency, arg_int("LAT_MIN", 1), latency);
    mem.reorder = arg_int("REORDER", 1) != 0;
    mem.interleave = arg_int("INTERLEAVE", 1) != 0;
    mem.ready_toggle = arg_int("READY_TOGGLE", 0) != 0;
    mem.completion_id = WR_COMPLETION;
    // Outstanding limits of the AXI4 master with two bursts a read client
    mem.rd_beats_limit = 2 * BURST_MAX;
    mem.rd_bursts_limit = 8;
    mem.wr_bursts_limit = 8;
  endfunction

  function automatic longint job_budget(job_t job);
    longint per_update;
    per_update = 6 * job.sig_len + 200;
    return longint'(job.num_users) * job.sweep_limit * per_update + 4 * job.num_users +
           4 * job.sig_len * job.sig_len + 20000;
  endfunction

  function automatic void set_budget(int factor);
    longint total;
    total = 20000;
    foreach (jobs[i]) begin
      total += job_budget(jobs[i]);
    end
    total = total * factor * (1 + arg_int("STALL", 0) / 20);
    budget = cycle + longint'(arg_int("BUDGET", int'(total)));
  endfunction

  // Signature read beats expected per job, -1 where unchecked
  string sig_beats_text;

  function automatic void check_sig_beats(int index, longint baseline);
    int expected;
    expected = list_item(sig_beats_text, index);
    if (sig_beats_text.len() == 0 || expected < 0) begin
      return;
    end
    if (expected == 0 && mem.rd_beats[RD_SIG] - baseline != 0 ||
        expected == 1 && mem.rd_beats[RD_SIG] - baseline != 2 * jobs[index].num_users) begin
      fail($sformatf("job %0d read %0d signature beats, expected %0s", index,
                     mem.rd_beats[RD_SIG] - baseline,
                     expected == 0 ? "none" : $sformatf("%0d", 2 * jobs[index].num_users)));
    end else begin
      $display("tb_top: job %0d read %0d signature beats", index, mem.rd_beats[RD_SIG] - baseline);
    end
  endfunction

  // Normal flow: load, submit in windows of QUEUE jobs, collect in order
  task automatic run_jobs(int first, int window, int cq_hold = 0);
    int next;
    longint sig_before[$];
    next = first;
    while (completed < jobs.size()) begin
      while (next < jobs.size() && next - completed < window) begin
        load_job(next);
        sig_before.push_back(mem.rd_beats[RD_SIG]);
        submit(1);
        next++;
        if (window == 1) begin
          break;
        end
      end
      begin
        int owner;
        collect_next(completed, owner, cq_hold);
        if (owner < 0) begin
          return;
        end
        if (CONTEXTS == 1 && owner != completed - 1) begin
          fail($sformatf("job %0d completed out of ring order with one context", owner));
        end
        check_sig_beats(owner, sig_before[owner - first]);
        if (window == 1) begin
          check_job_registers(owner);
        end
      end
    end
  endtask

  // Tests
  task automatic test_jobs();
    int window;
    int cq_hold;
    window = arg_int("QUEUE", 1);
    cq_hold = arg_int("CQ_HOLD", 0);
    set_budget(1);
    run_jobs(0, window, cq_hold);
    if (window > int'(cq_size) && cq_hold > 0) begin
      if (cq_full_seen == 0) begin
        fail("STATUS.CQ_FULL never seen while the host held the queue");
      end else begin
        $display("tb_top: completion queue seen full %0d times", cq_full_seen);
      end
    end
  endtask

  // Bus error in one phase of one job, the others run clean
  task automatic test_bus_error();
    string error_on;
    string channel;
    int id;
    int skip;
    int target;
    logic [1:0] resp;
    longint baseline;
    channel = arg_str("ERR_CHANNEL", "rd");
    id = arg_int("ERR_ID", 0);
    skip = arg_int("ERR_SKIP", 0);
    target = arg_int("ERR_JOB", 0);
    resp = (arg_str("ERR_RESP", "slverr") == "decerr") ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    error_on = arg_str("ERR_ON", "");
    set_budget(1);
    for (int i = 0; i < jobs.size(); i++) begin
      if (i == target) begin
        jobs[i].forced_status = 8'(STATUS_BUS_ERROR);
        jobs[i].forced_zero_tag = channel == "rd" && id == RD_DESC && error_on == "";
        if (error_on == "" && channel == "rd") begin
          mem.fail_read_burst(id, skip, resp);
        end else if (error_on == "") begin
          mem.fail_write_burst(id, skip, resp);
        end
      end
      load_job(i);
      // Cell-free tables, by address: the AP table, or β column ERR_COLUMN
      if (i == target && error_on != "") begin
        logic [31:0] ap_word;
        logic [31:0] table_base;
        logic [31:0] word_24;
        logic [31:0] column;
        logic [31:0] first;
        ap_word = mem.read_word(jobs[i].desc_addr + 32'h2c);
        word_24 = mem.read_word(jobs[i].desc_addr + 32'h24);
        table_base = ap_word & ~32'h1f;
        column = 32'(2 * (jobs[i].num_users >> word_24[31:24]));
        first = mem.read_word(table_base) + column * 32'(arg_int("ERR_COLUMN", 0));
        // A job whose AP table never arrived has not passed its check
        jobs[i].params_kept = error_on == "ap_table";
        case (error_on)
          "ap_table": mem.add_read_error_range(table_base, table_base + 32'(32 * ap_word[4:0] + 31),
                                               resp);
          "beta": mem.add_read_error_range(first, first + column - 1, resp);
          default: fail({"unknown ERR_ON ", error_on});
        endcase
      end
      baseline = mem.rd_beats[RD_SIG];
      submit(1);
      collect(i);
      if (i != target) begin
        check_sig_beats(i, baseline);
      end
      check_job_registers(i);
    end
    if (channel == "rd" && mem.rd_errors == 0 || channel == "wr" && mem.wr_errors == 0) begin
      fail("the planned error response was never given");
    end
  endtask

  // Completion write error halts the engine; the host clears and re-enables
  task automatic test_completion_error();
    logic [31:0] value;
    logic [31:0] tail;
    set_budget(1);
    mem.fail_write_burst(WR_COMPLETION, 0, AXI_RESP_SLVERR);
    load_job(0);
    submit(1);
    do begin
      repeat (32) @(posedge clk);
      reg_read(REG_ERROR, value);
    end while (!value[0]);
    reg_expect(REG_CTRL, 0, 32'h1, "CTRL.ENABLE after halt");
    reg_expect(REG_STATUS, 32'h0000_0092, 32'h0000_00f2, "STATUS after halt");
    reg_expect(REG_INT_STATUS, 32'h2, 32'h2, "INT_STATUS.ERROR after halt");
    if (irq !== 1'b1) begin
      fail("irq low after a halt");
    end
    reg_read(REG_CQ_TAIL, tail);
    if (tail != 0) begin
      fail($sformatf("CQ_TAIL %h advanced after a failed completion write", tail));
    end
    reg_write(REG_ERROR, 32'h1);
    reg_write(REG_INT_STATUS, 32'h3);
    reg_expect(REG_STATUS, 0, 32'h2, "STATUS.HALTED after clear");
    reg_write(REG_CTRL, ctrl_run);

    // The failed entry is not retried, so the next job takes slot 0 again
    lost = 1;
    if (jobs.size() < 2) begin
      fail("the completion error test needs a second job");
      return;
    end
    load_job(1);
    submit(1);
    collect(1);
    check_job_registers(1);
    for (int i = 2; i < jobs.size(); i++) begin
      load_job(i);
      submit(1);
      collect(i);
    end
  endtask

  // Abort of one job in mid-sweep or mid-load, or with a stale pointer
  task automatic test_abort();
    string phase;
    int delay;
    int target;
    bit stale;
    logic [31:0] status;
    logic [31:0] request;
    longint baseline;
    phase = arg_str("ABORT_AT", "sweep");
    delay = arg_int("ABORT_DELAY", 100);
    stale = arg_int("ABORT_STALE", 0) != 0;
    target = arg_int("ABORT_JOB", 0);
    set_budget(1);
    for (int i = 0; i < jobs.size(); i++) begin
      load_job(i);
      baseline = mem.rd_beats[RD_SIG];
      submit(1);
      if (i == target) begin
        if (phase == "load") begin
          wait (mem.rd_beats[RD_SIG] - baseline >= longint'(delay));
        end else if (phase == "pending") begin
          cf_wait_pending(i, 0);
        end else begin
          do begin
            reg_read(REG_STATUS, status);
          end while (status[7:4] != 4'(PHASE_SWEEP));
          repeat (delay) @(posedge clk);
        end
        request = {1'b1, 14'd0, ring_pointer(i % (2 * ring_size), ring_size)};
        if (stale) begin
          request[16] = ~request[16];
        end else begin
          jobs[i].forced_status = 8'(STATUS_ABORTED);
        end
        reg_write(REG_ABORT, request);
        if (phase == "pending") begin
          cf_pending_landed();
        end
      end
      collect(i);
      if (i != target) begin
        check_sig_beats(i, baseline);
      end
      check_job_registers(i);
    end
  endtask

  // Abort accepted a few cycles before, at and after the completion write is
  // issued. Job 1 follows on the next descriptor and is aborted by the same
  // stale request, which must not touch it.
  int last_aborted_offset;
  int completed_before_issue;

  task automatic test_abort_completion();
    int low;
    int high;
    longint start;
    longint issue_offset;
    logic [31:0] request;
    low = arg_int("OFFSET_LOW", -3);
    high = arg_int("OFFSET_HIGH", 3);
    if (jobs.size() != 2) begin
      fail("the abort-at-completion test needs two jobs");
      return;
    end
    mem.set_stalls(0, 0, 0, 0, 0);
    mem.set_latency(4, 4, 4, 4);
    mem.reorder = 0;
    mem.interleave = 0;
    set_budget(2 * (high - low + 2));
    last_aborted_offset = low - 1;
    completed_before_issue = 0;
    request = {1'b1, 14'd0, ring_pointer(0, ring_size)};

    // Calibration run
    load_job(0);
    completion_armed = 1;
    completion_issue_cycle = -1;
    start = cycle;
    submit(1);
    collect(0);
    completion_armed = 0;
    if (completion_issue_cycle < 0) begin
      fail("calibration run saw no completion write");
      return;
    end
    issue_offset = completion_issue_cycle - start;
    $display("tb_top: completion write issued %0d cycles after the tail write", issue_offset);

    for (int offset = low; offset <= high; offset++) begin
      longint target;
      longint accepted;
      logic [127:0] seen;
      apply_reset();
      rings_after_reset();
      mem.clear_counters();
      completed = 0;
      visible_at_clear = 0;
      submitted = 0;
      load_job(0);
      load_job(1);
      jobs[0].forced_status = 8'hff;
      completion_armed = 1;
      completion_issue_cycle = -1;
      start = cycle;
      submit(1);

      // The abort's access phase ends on the target edge
      target = start + issue_offset + offset;
      while (cycle < target - 2) begin
        @(negedge clk);
      end
      reg_write(REG_ABORT, request);
      accepted = apb.last_done_cycle;
      wait (completion_issue_cycle >= 0);
      submit(1);
      reg_write(REG_ABORT, request);

      // An abort at or after the issue has no effect. One before it may
      // still find the job past its last abort point, so either status is
      // taken there, but the change from aborted to complete happens once.
      seen = '0;
      wait (mem.wr_log.size() > 0 && mem.wr_log[mem.wr_log.size() - 1].id == 2'(WR_COMPLETION));
      seen = mem.read_beat(CQ_BASE_ADDR);
      $display("tb_top: abort accepted %0d cycles from the completion issue: status %0d",
               accepted - completion_issue_cycle, seen[63:56]);
      if (accepted >= completion_issue_cycle || seen[63:56] != 8'(STATUS_ABORTED)) begin
        if (accepted < completion_issue_cycle) begin
          completed_before_issue++;
        end
        if (last_aborted_offset > offset) begin
          fail("an abort completed a job after a later abort had aborted it");
        end
      end else begin
        jobs[0].forced_status = 8'(STATUS_ABORTED);
        last_aborted_offset = offset;
        if (completed_before_issue > 0) begin
          fail($sformatf("abort at offset %0d aborted the job after an earlier one did not",
                         offset));
        end
      end
      collect(0);
      collect(1);
      completion_armed = 0;
    end
    $display("MEASURE abort_window last_aborted_offset=%0d ignored_before_issue=%0d",
             last_aborted_offset, completed_before_issue);
  endtask

  // Reset in mid-traffic, then clean jobs
  task automatic test_reset();
    int delay;
    delay = arg_int("RESET_DELAY", 2000);
    set_budget(2);
    load_job(0);
    submit(1);
    repeat (delay) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check_reset_values();
    configure_rings();
    mem.clear_counters();
    submitted = 0;
    completed = 0;
    visible_at_clear = 0;
    jobs.delete(0);
    run_jobs(0, 1);
  endtask

  // APB setup phase at several edges around the end of reset
  task automatic test_apb_after_reset();
    for (int offset = 0; offset < 5; offset++) begin
      logic [31:0] value;
      logic slverr;
      @(negedge clk);
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      repeat (offset) @(negedge clk);
      apb.read(REG_ID, value, 0);
      if (value != ID_EXPECTED) begin
        fail($sformatf("ID read with setup %0d cycles after reset release: %h", offset, value));
      end
      apb.write(REG_INT_ENABLE, 32'h3, 4'hf, 0);
      reg_expect(REG_INT_ENABLE, 32'h3, '1, "INT_ENABLE after early write");
    end
    apply_reset();
    configure_rings();
    if (jobs.size() > 0) begin
      set_budget(1);
      run_jobs(0, 1);
    end
  endtask

  // Register rules: read-only, configuration while enabled, strobes, unmapped
  task automatic test_registers();
    reg_write(REG_ID, 0, 1);
    reg_write(REG_RING_HEAD, 0, 1);
    reg_write(12'h0fc, 0, 1);
    begin
      logic [31:0] value;
      apb.read(12'h0fc, value, 1);
      if (value != 0) begin
        fail($sformatf("unmapped read returned %h", value));
      end
    end
    apb.write(REG_INT_ENABLE, 32'h0000_0002, 4'h1, 0);
    reg_expect(REG_INT_ENABLE, 32'h2, '1, "INT_ENABLE after strobed write");
    apb.write(REG_INT_ENABLE, 32'h0000_0001, 4'h2, 0);
    reg_expect(REG_INT_ENABLE, 32'h2, '1, "INT_ENABLE after a write with byte 0 off");
    apb.write(REG_ABORT, 32'h8000_0000, 4'h3, 1);
    reg_write(REG_CTRL, 1);
    reg_write(REG_RING_BASE, 32'h0000_2000, 1);
    reg_expect(REG_RING_BASE, RING_BASE_ADDR, '1, "RING_BASE after a refused write");
    reg_write(REG_CTRL, 0);
    configure_rings();
    if (jobs.size() > 0) begin
      set_budget(1);
      run_jobs(0, 1);
    end
  endtask

  // Sample variant: frames, stream rules and the Σ_y triangle before the sweeps
  bit     drop_all_expected = 1'b0;
  bit     stream_in_frame = 1'b0;
  longint stream_bubbles = 0;
  longint drop_all_faults = 0;
  longint reset_release_cycle = -1;
  longint ready_delay = -1;
  longint pready_delay = -1;

  // A frame's tlast is known by its count among the tlast beats queued,
  // because the source sends every beat in order and never loses one
  function automatic void queue_frame(int index);
    int beats;
    longint lasts_before;
    lasts_before = src.lasts_queued;
    beats = src.load_frame({jobs[index].dir, "/frame.txt"});
    jobs[index].frame_first = src.lasts_queued > lasts_before ? lasts_before + 1 : -1;
    jobs[index].frame_last = src.lasts_queued > lasts_before ? src.lasts_queued : -1;
    if (beats <= 0) begin
      fail({"no frame in ", jobs[index].dir});
    end else if (beats != jobs[index].frame_beats) begin
      fail($sformatf("job %0d frame has %0d beats, the generator wrote %0d", index, beats,
                     jobs[index].frame_beats));
    end
  endfunction

  // Reset clears STREAM_ENABLE, so every beat is dropped until it is set again
  function automatic void stream_after_reset();
    ctrl_run = 32'h1;
    drop_all_expected = SAMPLE_TOP;
  endfunction

  task automatic enable_stream();
    if (src.tvalid || src.beat_in_frame != 0) begin
      fail("STREAM_ENABLE set with the source not stopped at a frame boundary");
    end
    drop_all_expected = 1'b0;
    reg_write(REG_CTRL, 32'h2);
    ctrl_run = 32'h3;
  endtask

  task automatic expect_ready(logic value, int cycles, string what);
    int faults;
    faults = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (smp_tready !== value) begin
        faults++;
      end
    end
    if (faults != 0) begin
      fail($sformatf("smp_tready not %0b in %0d of %0d cycles: %s", value, faults, cycles, what));
    end
  endtask

  // Bubbles count cycles with tready low inside a frame that has begun. Out
  // of reset and with STREAM_ENABLE clear, tready must be high throughout.
  always @(posedge clk) begin
    if (rst_n) begin
      if (stream_in_frame && !smp_tready) begin
        stream_bubbles++;
      end
      if (drop_all_expected && reset_release_cycle >= 0 && cycle > reset_release_cycle + 3 &&
          smp_tready !== 1'b1) begin
        if (drop_all_faults < 5) begin
          $error("tb_top: smp_tready low with STREAM_ENABLE clear");
        end
        drop_all_faults++;
      end
    end
    if (smp_tvalid && smp_tready) begin
      stream_in_frame <= !smp_tlast;
    end
  end

  // First cycle with tready and with PREADY high after rst_n rises

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_release_cycle <= -1;
      ready_delay <= -1;
      pready_delay <= -1;
    end else if (reset_release_cycle < 0) begin
      reset_release_cycle <= cycle;
      if (smp_tready) begin
        ready_delay <= 0;
      end
      if (apb_pready) begin
        pready_delay <= 0;
      end
    end else begin
      if (smp_tready && ready_delay < 0) begin
        ready_delay <= cycle - reset_release_cycle;
      end
      if (apb_pready && pready_delay < 0) begin
        pready_delay <= cycle - reset_release_cycle;
      end
    end
  end

`ifndef DMN_TB_NO_PROBES
  localparam bit SY_PROBES = 1'b1;
  logic [CONTEXTS-1:0]                           probe_sy_ctx_write;
  logic [CONTEXTS-1:0][WL_W-1:0]                 probe_sy_ctx_wordline;
  logic [CONTEXTS-1:0][LANES-1:0][1:0][SY_W-1:0] probe_sy_ctx_line;
  logic                                          probe_sy_write;
  logic [WL_W-1:0]                               probe_sy_wordline;
  logic [LANES-1:0][1:0][SY_W-1:0]               probe_sy_line;
  wire [CONTEXTS-1:0]             probe_sy_ctx_sweeping = dut.u_core.u_engine.gamma_wr_valid;
  wire                            probe_sy_sweeping = |probe_sy_ctx_sweeping;

  // Σ_y write port of every context's bank
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_sy_probe
    localparam int unsigned BANK = job_bank(ctx_t'(c), '0);

    assign probe_sy_ctx_write[c]    = dut.u_core.u_engine.g_sy_mem[BANK].u_sy_mem.wr_valid;
    assign probe_sy_ctx_wordline[c] = dut.u_core.u_engine.g_sy_mem[BANK].u_sy_mem.wr_wordline;
    assign probe_sy_ctx_line[c]     = dut.u_core.u_engine.g_sy_mem[BANK].u_sy_mem.wr_line;
  end

  // One fill runs at a time, so the writing context is taken alone; two
  // contexts writing in one cycle fail the check below
  always_comb begin
    probe_sy_write    = 1'b0;
    probe_sy_wordline = '0;
    probe_sy_line     = '0;
    for (int c = 0; c < int'(CONTEXTS); c++) begin
      if (probe_sy_ctx_write[c] && !probe_sy_write) begin
        probe_sy_write    = 1'b1;
        probe_sy_wordline = probe_sy_ctx_wordline[c];
        probe_sy_line     = probe_sy_ctx_line[c];
      end
    end
  end
`else
  localparam bit SY_PROBES = 1'b0;
  wire [CONTEXTS-1:0]             probe_sy_ctx_write = '0;
  wire                            probe_sy_write = 1'b0;
  wire [WL_W-1:0]                 probe_sy_wordline = '0;
  wire [LANES-1:0][1:0][SY_W-1:0] probe_sy_line = '0;
  wire [CONTEXTS-1:0]             probe_sy_ctx_sweeping = '0;
  wire                            probe_sy_sweeping = 1'b0;
`endif

  // Σ_y writes belong to the job whose completion is the next one on the bus.
  // A job is closed when its completion's data is seen, so that it is judged
  // by the status it really ended with, also when the write then fails.
  // An abort stops the datapath at once, but the specification names no
  // cycle, so a write in the cycle after the abort acts is still allowed.
  localparam int SY_ABORT_SLACK = 1;

  bit     sy_check = 1'b0;
  int     sy_job = -1;
  bit     sy_loaded = 1'b0;
  int     sy_len = 0;
  int     sy_re[LANES][LANES];
  int     sy_im[LANES][LANES];
  int     sy_writes[HALF];
  bit     sy_sweeping = 1'b0;
  int     sy_late = 0;
  int     sy_job_value_errors = 0;
  string  sy_value_report = "";
  int     sy_value_errors = 0;
  int     sy_jobs_closed = 0;
  int     sy_status_count[8];
  longint sy_first_write_cycle = -1;
  longint sy_last_write_cycle = -1;
  longint sy_error_cycle = -1;
  longint sy_abort_cycles[$];
  logic [16:0] sy_abort_pointers[$];
  longint sy_abort_lag = -1;
  longint tlast_cycles[$];

  // With two contexts in the sample top, the next job's frame can be built
  // while the job ahead still sweeps, and completions leave ring order. The
  // writes then go to the job whose frame ended last, and a completion closes
  // the job with its ring pointer. A job's counts are parked while another
  // job writes, and its context is the one whose Σ_y set it wrote.
  typedef struct {
    int     writes[HALF];
    bit     sweeping;
    int     late;
    int     value_errors;
    string  report;
    longint first_write;
    longint last_write;
  } sy_parked_t;

  sy_parked_t sy_parked[int];
  bit         sy_closed[int];
  int         sy_context[int];
  int         sy_holder[CONTEXTS];

  function automatic void sy_open(int index);
    int fd;
    int row;
    int column;
    int real_part;
    int imag_part;
    sy_job = index;
    sy_loaded = 1'b0;
    sy_sweeping = 1'b0;
    sy_late = 0;
    sy_job_value_errors = 0;
    sy_value_report = "";
    sy_first_write_cycle = -1;
    sy_last_write_cycle = -1;
    foreach (sy_writes[w]) begin
      sy_writes[w] = 0;
    end
    if (index < 0 || index >= jobs.size()) begin
      return;
    end
    sy_len = jobs[index].sig_len;
    fd = $fopen({jobs[index].dir, "/sigma_y.txt"}, "r");
    if (fd == 0) begin
      return;
    end
    while ($fscanf(fd, "%d %d %d %d\n", row, column, real_part, imag_part) == 4) begin
      if (row >= 0 && row < LANES && column >= 0 && column < LANES) begin
        sy_re[row][column] = real_part;
        sy_im[row][column] = imag_part;
      end
    end
    $fclose(fd);
    sy_loaded = 1'b1;
  endfunction

  // Make a job the one the Σ_y state belongs to, parking the job before
  function automatic void sy_select(int index);
    if (index == sy_job) begin
      return;
    end
    if (sy_job >= 0) begin
      sy_parked[sy_job] = '{sy_writes, sy_sweeping, sy_late, sy_job_value_errors,
                            sy_value_report, sy_first_write_cycle, sy_last_write_cycle};
    end
    sy_open(index);
    if (sy_parked.exists(index)) begin
      sy_writes = sy_parked[index].writes;
      sy_sweeping = sy_parked[index].sweeping;
      sy_late = sy_parked[index].late;
      sy_job_value_errors = sy_parked[index].value_errors;
      sy_value_report = sy_parked[index].report;
      sy_first_write_cycle = sy_parked[index].first_write;
      sy_last_write_cycle = sy_parked[index].last_write;
      sy_parked.delete(index);
    end
  endfunction

  // Job whose frames include the given tlast, and the AP of that frame
  function automatic int frame_job(longint tlasts, output int ap);
    ap = 0;
    foreach (jobs[i]) begin
      if (jobs[i].frame_first > 0 && tlasts >= jobs[i].frame_first &&
          tlasts <= jobs[i].frame_last) begin
        ap = int'(tlasts - jobs[i].frame_first);
        return i;
      end
    end
    return -1;
  endfunction

  // Job of the frame that ended last, or the open job
  function automatic int sy_writer();
    int ap;
    int owner;
    owner = frame_job(longint'(tlast_cycles.size()), ap);
    return owner >= 0 ? owner : sy_job;
  endfunction

  // The Σ_y check follows the first bank of each context, which holds AP 0
  // of the context's job. A cell-free job in context 0 may also fill the
  // first bank of context 1 with a later AP, so such a write is not counted
  // here, but its bank must be the one of that AP.
  function automatic bit sy_other_ap(int context_index);
    int ap;
    int owner;
    owner = frame_job(longint'(tlast_cycles.size()), ap);
    if (owner < 0 || ap == 0) begin
      return 1'b0;
    end
    check_later_ap_bank(owner, ap, context_index,
                        sy_context.exists(owner) ? sy_context[owner] : -1);
    return 1'b1;
  endfunction

  // A Σ_y write of AP ap > 0, seen on the first bank of context_index, must
  // follow its job's AP 0 (written by owner_context, -1 if not yet) and land
  // in the bank of that AP
  function automatic void check_later_ap_bank(int owner, int ap, int context_index,
                                              int owner_context);
    if (owner_context < 0) begin
      fail($sformatf("job %0d: Σ_y of AP %0d written before that of AP 0", owner, ap));
    end else if (job_bank(ctx_t'(owner_context), AP_BANK_W'(ap)) !=
                 job_bank(ctx_t'(context_index), '0)) begin
      fail($sformatf("job %0d in context %0d: Σ_y of AP %0d written into bank %0d", owner,
                     owner_context, ap, job_bank(ctx_t'(context_index), '0)));
    end
  endfunction

  // Covariance top: a context's Σ_y writes belong to the job it holds until
  // that job's triangle is complete, and then to the job whose Σ_y rows were
  // read last, because one fill runs at a time
  int sy_last_reader = -1;

  function automatic int sy_fill_writer(int context_index);
    int holder;
    int written;
    holder = sy_holder[context_index];
    if (holder < 0 || sy_closed.exists(holder)) begin
      return sy_last_reader;
    end
    written = 0;
    for (int w = 0; w < int'(HALF); w++) begin
      written += holder == sy_job ? sy_writes[w] :
                 sy_parked.exists(holder) ? sy_parked[holder].writes[w] : 0;
    end
    return written < (jobs[holder].sig_len < int'(HALF) ? jobs[holder].sig_len : int'(HALF)) ?
        holder : sy_last_reader;
  endfunction

  // Oldest job not yet closed whose ring pointer the entry carries
  function automatic int sy_job_of(logic [127:0] entry);
    foreach (jobs[i]) begin
      if (!sy_closed.exists(i) && jobs[i].completion[48:32] == entry[48:32]) begin
        return i;
      end
    end
    foreach (jobs[i]) begin
      if (!sy_closed.exists(i)) begin
        return i;
      end
    end
    return jobs.size();
  endfunction

  function automatic void sy_mark_sweeping(int index);
    if (index == sy_job) begin
      sy_sweeping = 1'b1;
    end else if (sy_parked.exists(index)) begin
      sy_parked[index].sweeping = 1'b1;
    end
  endfunction

  task automatic sy_start(int first);
    sy_check = arg_int("SY_CHECK", int'(SAMPLE_TOP)) != 0;
    if (sy_check && !SY_PROBES) begin
      fail("the Σ_y check needs the engine probes");
      sy_check = 1'b0;
    end
    sy_jobs_closed = 0;
    foreach (sy_status_count[i]) begin
      sy_status_count[i] = 0;
    end
    sy_parked.delete();
    sy_closed.delete();
    sy_context.delete();
    foreach (sy_holder[c]) begin
      sy_holder[c] = -1;
    end
    sy_last_reader = -1;
    sy_error_cycle = -1;
    sy_abort_cycles.delete();
    sy_abort_pointers.delete();
    sy_open(first);
  endtask

  // Mismatches are reported when the job closes, because a job whose results
  // turn out undefined may have written anything
  function automatic void sy_compare(int row, int column, int seen, int expected, string part);
    if (seen != expected) begin
      sy_job_value_errors++;
      if (sy_job_value_errors <= 10) begin
        sy_value_report = {sy_value_report, $sformatf("\n  Σ_y(%0d, %0d) %s part written as %0d, expected %0d",
                                                      row, column, part, seen, expected)};
      end
    end
  endfunction

  // Folded layout: wordline w holds row w in lanes w and up and row
  // LANES-1-w reflected into lanes below w. The two diagonals share lane w,
  // with the reflected row's diagonal in the imaginary half.
  function automatic void sy_write(int wordline, logic [LANES-1:0][1:0][SY_W-1:0] line);
    int reflected_row;
    sy_writes[wordline]++;
    if (sy_first_write_cycle < 0) begin
      sy_first_write_cycle = cycle;
    end
    sy_last_write_cycle = cycle;
    if (sy_sweeping) begin
      sy_late++;
    end
    if (!sy_loaded || jobs[sy_job].model_status == int'(STATUS_STREAM_ERROR)) begin
      return;
    end
    reflected_row = LANES - 1 - wordline;
    for (int lane = 0; lane < LANES; lane++) begin
      int real_part;
      int imag_part;
      int column;
      real_part = int'($signed(line[lane][0]));
      imag_part = int'($signed(line[lane][1]));
      if (lane == wordline) begin
        if (wordline < sy_len) begin
          sy_compare(wordline, wordline, real_part, sy_re[wordline][wordline], "real");
        end
        if (reflected_row < sy_len) begin
          sy_compare(reflected_row, reflected_row, imag_part,
                     sy_re[reflected_row][reflected_row], "real (imaginary half)");
        end
      end else if (lane > wordline) begin
        if (lane < sy_len) begin
          sy_compare(wordline, lane, real_part, sy_re[wordline][lane], "real");
          sy_compare(wordline, lane, imag_part, sy_im[wordline][lane], "imaginary");
        end
      end else begin
        column = LANES - 1 - lane;
        if (column < sy_len) begin
          sy_compare(reflected_row, column, real_part, sy_re[reflected_row][column], "real");
          sy_compare(reflected_row, column, imag_part, sy_im[reflected_row][column],
                     "imaginary");
        end
      end
    end
  endfunction

  // What each status allows. A job that was not run writes nothing. Σ_y is
  // written by the scale pass after the last beat of the job's first frame
  // (AP 0), so a sample job that fails before that tlast is taken writes
  // none. A job that ran, or reached its sweeps before it failed, writes
  // every present wordline exactly once before its first γ̂ write. An aborted job writes nothing later than the
  // cycle after the abort acts. A stream error may leave the frame and the triangle out of step,
  // so only its count is reported.
  function automatic void sy_close(logic [127:0] entry);
    int status;
    int wordlines;
    int written;
    int limit;
    bit complete;
    bit values_count;
    string name;
    longint abort_act;
    longint frame_first;
    longint frame_last;
    longint tlast_cycle;
    if (sy_job < 0 || sy_job >= jobs.size()) begin
      return;
    end
    status = int'(entry[63:56]);
    name = $sformatf("job %0d (status %0d)", sy_job, status);
    wordlines = sy_len < int'(HALF) ? sy_len : int'(HALF);
    written = 0;
    foreach (sy_writes[w]) begin
      written += sy_writes[w];
    end
    sy_jobs_closed++;
    if (status < 8) begin
      sy_status_count[status]++;
    end
    // The last request that names the pointer counts, because an earlier one
    // may have named it while no job held it, which has no effect
    abort_act = -1;
    foreach (sy_abort_cycles[i]) begin
      if (sy_abort_pointers[i] == entry[48:32]) begin
        abort_act = sy_abort_cycles[i] + 1;
      end
    end
    if (status == int'(STATUS_ABORTED) && abort_act >= 0 && sy_last_write_cycle >= 0) begin
      sy_abort_lag = sy_last_write_cycle - abort_act > sy_abort_lag ?
          sy_last_write_cycle - abort_act : sy_abort_lag;
    end
    frame_last = jobs[sy_job].frame_last;
    frame_first = jobs[sy_job].frame_first;
    tlast_cycle = frame_first > 0 && tlast_cycles.size() >= frame_first ?
        tlast_cycles[frame_first - 1] : -1;
    $display("MEASURE sigma_y_writes job=%0d status=%0d writes=%0d wordlines=%0d sweeps_reached=%0d first=%0d last=%0d tlast=%0d abort_acts=%0d first_error=%0d",
             sy_job, status, written, wordlines, sy_sweeping, sy_first_write_cycle,
             sy_last_write_cycle, tlast_cycle, abort_act, sy_error_cycle);

    // A Σ_y read that ends in an error response may deliver any data
    values_count = status != int'(STATUS_STREAM_ERROR) &&
                   !(status == int'(STATUS_BUS_ERROR) && !SAMPLE_TOP);
    if (values_count && sy_job_value_errors != 0) begin
      errors += sy_job_value_errors;
      sy_value_errors += sy_job_value_errors;
      $error("tb_top: %s has %0d Σ_y values unlike the model's triangle:%s", name,
             sy_job_value_errors, sy_value_report);
    end

    case (status)
      int'(STATUS_STREAM_ERROR): return;
      int'(STATUS_PARAM_ERROR): begin
        if (written != 0) begin
          fail($sformatf("%s was not run but wrote Σ_y %0d times", name, written));
        end
        return;
      end
      int'(STATUS_OK), int'(STATUS_BUS_ERROR), int'(STATUS_ABORTED): ;
      default: begin
        fail($sformatf("%s: no Σ_y rule for this status", name));
        return;
      end
    endcase

    if (!sy_loaded && (status == int'(STATUS_OK) || written != 0)) begin
      fail($sformatf("%s has no Σ_y triangle to check", name));
      return;
    end
    complete = status == int'(STATUS_OK) || sy_sweeping;
    for (int w = 0; w < int'(HALF); w++) begin
      limit = w < wordlines ? 1 : 0;
      if (sy_writes[w] > limit || complete && sy_writes[w] != limit) begin
        fail($sformatf("%s: Σ_y wordline %0d written %0d times, expected %0s%0d", name, w,
                       sy_writes[w], complete ? "" : "at most ", limit));
      end
    end
    if (sy_late != 0) begin
      fail($sformatf("%s: %0d Σ_y writes after the first γ̂ write", name, sy_late));
    end
    if (SAMPLE_TOP && frame_last > 0 && written != 0 &&
        (tlast_cycle < 0 || sy_first_write_cycle <= tlast_cycle)) begin
      fail($sformatf("%s: Σ_y written from cycle %0d, before its frame's last beat was taken (%0s)",
                     name, sy_first_write_cycle,
                     tlast_cycle < 0 ? "not yet" : $sformatf("cycle %0d", tlast_cycle)));
    end
    if (status == int'(STATUS_ABORTED)) begin
      if (abort_act < 0) begin
        fail($sformatf("%s: aborted, but no abort request named its ring pointer %h", name,
                       entry[48:32]));
      end else if (sy_last_write_cycle > abort_act + SY_ABORT_SLACK) begin
        fail($sformatf("%s: Σ_y written in cycle %0d, after the abort acted in cycle %0d", name,
                       sy_last_write_cycle, abort_act));
      end
    end
  endfunction

  // Completion data on the bus: write data follows the order of the write
  // addresses, so the n-th burst of data belongs to the n-th address
  logic [1:0]   bus_aw_ids[$];
  logic [127:0] bus_w_first[$];
  bit           bus_w_inside = 1'b0;
  bit           sy_skip = 1'b0;

  always @(posedge clk) begin
    if (smp_tvalid && smp_tready && smp_tlast) begin
      tlast_cycles.push_back(cycle);
    end
    if (!rst_n) begin
      bus_aw_ids.delete();
      bus_w_first.delete();
      bus_w_inside = 1'b0;
    end else begin
      if (sy_check) begin
        if ($countones(probe_sy_ctx_write) > 1) begin
          fail($sformatf("Σ_y written by two contexts in one cycle (%b)", probe_sy_ctx_write));
        end
        if (axi_arvalid && axi_arready && axi_arid == 2'(RD_SY)) begin
          foreach (jobs[i]) begin
            if (in_sigma_y(i, axi_araddr)) begin
              sy_last_reader = i;
            end
          end
        end
        if (CONTEXTS > 1) begin
          for (int c = 0; c < int'(CONTEXTS); c++) begin
            if (probe_sy_ctx_sweeping[c] && sy_holder[c] >= 0) begin
              sy_mark_sweeping(sy_holder[c]);
            end
          end
          for (int c = 0; c < int'(CONTEXTS); c++) begin
            if (probe_sy_ctx_write[c] && SAMPLE_TOP && sy_other_ap(c)) begin
              sy_skip = 1'b1;
            end else if (probe_sy_ctx_write[c]) begin
              sy_select(SAMPLE_TOP ? sy_writer() : sy_fill_writer(c));
              if (sy_context.exists(sy_job) && sy_context[sy_job] != c) begin
                fail($sformatf("job %0d: Σ_y written by context %0d and by context %0d", sy_job,
                               sy_context[sy_job], c));
              end
              sy_context[sy_job] = c;
              sy_holder[c] = sy_job;
            end
          end
        end else if (probe_sy_sweeping) begin
          sy_sweeping = 1'b1;
        end
        if (probe_sy_write && !sy_skip) begin
          sy_write(int'(probe_sy_wordline), probe_sy_line);
        end
        sy_skip = 1'b0;
        if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_ABORT &&
            apb_pstrb == 4'hf && apb_pwdata[31]) begin
          sy_abort_cycles.push_back(cycle);
          sy_abort_pointers.push_back(apb_pwdata[16:0]);
        end
        if (sy_error_cycle < 0 &&
            (axi_rvalid && axi_rready && axi_rresp != AXI_RESP_OKAY ||
             axi_bvalid && axi_bready && axi_bresp != AXI_RESP_OKAY &&
             axi_bid != 2'(WR_COMPLETION))) begin
          sy_error_cycle = cycle;
        end
      end
      if (axi_awvalid && axi_awready) begin
        bus_aw_ids.push_back(axi_awid);
      end
      if (axi_wvalid && axi_wready) begin
        if (!bus_w_inside) begin
          bus_w_first.push_back(axi_wdata);
        end
        bus_w_inside = !axi_wlast;
      end
      while (bus_aw_ids.size() > 0 && bus_w_first.size() > 0) begin
        logic [1:0]   id;
        logic [127:0] data;
        id = bus_aw_ids.pop_front();
        data = bus_w_first.pop_front();
        if (sy_check && id == 2'(WR_COMPLETION)) begin
          if (CONTEXTS > 1) begin
            // The other context's job may still be aborted, so only the
            // aborts naming this entry's ring pointer are dropped
            sy_select(sy_job_of(data));
            sy_close(data);
            sy_closed[sy_job] = 1'b1;
            for (int i = sy_abort_pointers.size() - 1; i >= 0; i--) begin
              if (sy_abort_pointers[i] == data[48:32]) begin
                sy_abort_pointers.delete(i);
                sy_abort_cycles.delete(i);
              end
            end
          end else begin
            sy_close(data);
            sy_open(sy_job + 1);
            sy_abort_cycles.delete();
            sy_abort_pointers.delete();
          end
          sy_error_cycle = -1;
        end
      end
    end
  end

  function automatic void sy_finish();
    if (!sy_check) begin
      return;
    end
    $display("MEASURE sigma_y_check jobs=%0d ok=%0d param=%0d bus=%0d aborted=%0d stream=%0d value_errors=%0d abort_lag=%0d",
             sy_jobs_closed, sy_status_count[STATUS_OK], sy_status_count[STATUS_PARAM_ERROR],
             sy_status_count[STATUS_BUS_ERROR], sy_status_count[STATUS_ABORTED],
             sy_status_count[STATUS_STREAM_ERROR], sy_value_errors, sy_abort_lag);
    if (sy_jobs_closed != completed + lost) begin
      fail($sformatf("the Σ_y check closed %0d jobs, the test saw %0d completions",
                     sy_jobs_closed, completed + lost));
    end
  endfunction

  // Stream checks at the end of a test
  task automatic stream_finish();
    longint waited;
    if (!SAMPLE_TOP) begin
      return;
    end
    waited = 0;
    while (!src.idle() && !src.held() && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (!src.idle()) begin
      fail($sformatf("%0d beats left in the stream source", src.pending() + int'(src.tvalid)));
    end
    if (mem.rd_bursts[RD_SY] != 0) begin
      fail($sformatf("%0d Σ_y read bursts in the sample variant", mem.rd_bursts[RD_SY]));
    end
    $display("MEASURE stream beats=%0d frames=%0d bubbles=%0d", src.beats_sent,
             src.frames_sent, stream_bubbles);
    if (arg_int("NO_BUBBLE", 0) != 0 && stream_bubbles != 0) begin
      fail($sformatf("smp_tready low in %0d cycles inside frames", stream_bubbles));
    end
    if (arg_int("BUBBLES", -1) >= 0 && stream_bubbles != arg_int("BUBBLES", -1)) begin
      fail($sformatf("smp_tready low in %0d cycles inside frames, expected %0d", stream_bubbles,
                     arg_int("BUBBLES", -1)));
    end
    if (drop_all_faults != 0) begin
      fail($sformatf("smp_tready low in %0d cycles with STREAM_ENABLE clear", drop_all_faults));
    end
    errors += src.failures + stream_checker.failures;
  endtask

  // Frames held until job SMP_RELEASE is reached: jobs that fail their
  // checks complete first, and the frames they owe must be dropped
  task automatic test_stream_hold();
    int release_at;
    release_at = arg_int("SMP_RELEASE", 1);
    set_budget(1);
    src.hold = 1'b1;
    for (int i = 0; i < jobs.size(); i++) begin
      load_job(i);
      submit(1);
    end
    for (int i = 0; i < jobs.size(); i++) begin
      if (i == release_at) begin
        if (arg_int("OWED", 0) > 0) begin
          expect_ready(1'b1, 64, "frames owed with the source held");
        end
        src.hold = 1'b0;
      end
      collect(i);
    end
    check_job_registers(jobs.size() - 1);
    expect_ready(1'b0, 64, "no job filling and nothing owed");
  endtask

  // Abort of job 0 at a point of its frame, then clean jobs on the same stream.
  // ABORT_AT=beat aborts once ABORT_BEAT beats were taken, with the source
  // stalled there when STALL=1; ABORT_AT=scale aborts at the first Σ_y write.
  task automatic test_stream_abort();
    string point;
    int abort_beat;
    int delay;
    bit stall;
    bit owed;
    point = arg_str("ABORT_AT", "beat");
    abort_beat = arg_int("ABORT_BEAT", 0);
    delay = arg_int("ABORT_DELAY", 0);
    stall = arg_int("STALL_SOURCE", 0) != 0;
    set_budget(1);
    if (stall) begin
      if (abort_beat == 0) begin
        src.hold = 1'b1;
      end else begin
        src.hold_at_beat = src.beats_sent + abort_beat;
      end
    end
    load_job(0);
    submit(1);

    // The source is polled on the clock rather than waited on, because a
    // wait on its state was never woken in the build under Verilator
    if (point == "scale") begin
      while (sy_first_write_cycle < 0) begin
        @(posedge clk);
      end
    end else begin
      while (src.beats_sent < abort_beat || stall && !src.held()) begin
        @(posedge clk);
      end
    end
    repeat (delay) @(posedge clk);
    jobs[0].forced_status = 8'(STATUS_ABORTED);
    reg_write(REG_ABORT, {1'b1, 14'd0, ring_pointer(0, ring_size)});
    $display("MEASURE abort beats_taken=%0d frame_beats=%0d sigma_y_writes_started=%0d",
             src.beats_sent, jobs[0].frame_beats, sy_first_write_cycle >= 0);
    owed = src.beats_sent < jobs[0].frame_beats;
    collect(0);
    check_job_registers(0);

    // Idle with the source held, then optionally released while nothing is
    // queued, so that the owed frame is dropped before the next job exists.
    // Neither of the source's gated clocks may tick in the pause, and the
    // drop ticks the front end's once, for the tlast.
    if (stall) begin
      source_edges_start();
      expect_ready(owed, arg_int("OWED_IDLE", 64),
                   owed ? "frame owed after the abort" : "nothing owed after the abort");
      source_edges_check("pause", 0, 0);
      if (arg_int("RELEASE_IDLE", 0) != 0) begin
        source_edges_start();
        src.hold = 1'b0;
        while (src.frames_sent < 1) begin
          @(posedge clk);
        end
        expect_ready(1'b0, arg_int("OWED_IDLE", 64), "idle with nothing owed");
        source_edges_check("drop", owed ? 1 : 0, 0);
      end
    end
    for (int i = 1; i < jobs.size(); i++) begin
      load_job(i);
      submit(1);
      if (i == 1 && src.hold) begin
        repeat (arg_int("RELEASE_DELAY", 200)) @(posedge clk);
        src.hold = 1'b0;
      end
      collect(i);
      check_job_registers(i);
    end
  endtask

  // A frame of the wrong length. Job 0's stream error clears STREAM_ENABLE,
  // so the rest of its frame is dropped and a job queued before software
  // realigns the stream (job 1 when there are three) ends at once with a
  // stream error. Software then waits for the frame boundary and enables the
  // stream, and the last job takes its own frame.
  task automatic test_stream_error();
    logic [31:0] ctrl;
    set_budget(1);
    load_job(0);
    submit(1);
    collect(0);
    check_job_registers(0);
    reg_read(REG_CTRL, ctrl);
    if (ctrl[1] !== 1'b0) begin
      fail("STREAM_ENABLE still set after a stream error");
    end
    ctrl_run = 32'h1;
    drop_all_expected = SAMPLE_TOP;
    while (!src.idle()) begin
      @(posedge clk);
    end
    for (int i = 1; i < jobs.size(); i++) begin
      if (i == jobs.size() - 1) begin
        enable_stream();
      end else begin
        jobs[i].forced_status = 8'(STATUS_STREAM_ERROR);
      end
      load_job(i);
      submit(1);
      collect(i);
      check_job_registers(i);
      while (!src.idle()) begin
        @(posedge clk);
      end
    end
  endtask

  // Reset in mid-frame with the source left running. The rest of the old
  // frame is dropped, the source stops at the frame boundary, STREAM_ENABLE
  // is set and the remaining jobs each take their own frame.
  task automatic test_stream_reset();
    int reset_beat;
    longint taken;
    reset_beat = arg_int("RESET_BEAT", 100);
    set_budget(2);
    load_job(0);
    submit(1);
    while (src.beats_sent < reset_beat) begin
      @(posedge clk);
    end
    @(negedge clk);
    rst_n = 1'b0;
    taken = src.beats_sent;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    stream_after_reset();
    if (src.idle()) begin
      fail("the old frame ended before the reset");
    end
    check_reset_values();
    while (!src.idle()) begin
      @(posedge clk);
    end
    $display("MEASURE reset_frame beats_before_reset=%0d beats_dropped_after=%0d", taken,
             src.beats_sent - taken);
    configure_rings();
    mem.clear_counters();
    submitted = 0;
    completed = 0;
    visible_at_clear = 0;
    jobs.delete(0);
    sy_start(0);
    run_jobs(0, arg_int("QUEUE", 1));
  endtask

  // A beat offered through reset, and an APB access at several edges after
  // it. No port may take a transfer in reset, and with STREAM_ENABLE clear
  // the beat must be taken and dropped from the first cycle after it.
  task automatic test_stream_after_reset();
    for (int offset = 0; offset < 5; offset++) begin
      logic [31:0] value;
      src.hold = 1'b1;
      src.push_random(4, 1'b1);
      @(negedge clk);
      rst_n = 1'b0;
      src.hold = 1'b0;
      repeat (4) @(negedge clk);
      if (!src.tvalid) begin
        fail("no beat offered during reset");
      end
      rst_n = 1'b1;
      stream_after_reset();
      repeat (offset) @(negedge clk);
      apb.read(REG_ID, value, 0);
      if (value != ID_EXPECTED) begin
        fail($sformatf("ID read with setup %0d cycles after reset release: %h", offset, value));
      end
      while (!src.idle()) begin
        @(posedge clk);
      end
      $display("MEASURE after_reset offset=%0d ready_delay=%0d pready_delay=%0d", offset,
               ready_delay, pready_delay);
      // The block leaves reset two cycles after rst_n rises, so the first
      // edge that may complete an APB access is the third; smp_tready is
      // registered and first takes a beat at the fourth
      if (ready_delay != 3) begin
        fail($sformatf("smp_tready first high at edge %0d after rst_n rose, expected 3",
                       ready_delay));
      end
      if (pready_delay >= 0 && pready_delay < 2) begin
        fail($sformatf("PREADY high at edge %0d after rst_n rose", pready_delay));
      end
    end
    configure_rings();
    if (jobs.size() > 0) begin
      set_budget(1);
      run_jobs(0, 1);
    end
  endtask

`ifndef DMN_TB_NO_PROBES
  // Steady-state update interval and Σ⁻¹ accesses, from the engine's probes.
  // A read token counts whether the macro or the written flag serves it.
  localparam int W_MAX = HALF;

  // The engine's γ̂ write is one bit a context; a release-1.0 engine has one
  wire [CONTEXTS-1:0] probe_gamma_writes = dut.u_core.u_engine.gamma_wr_valid;
  wire             probe_gamma_write = |probe_gamma_writes;
  wire             probe_si_read = dut.u_core.u_engine.u_si_mem.rd_token.valid;
  wire [WL_W-1:0]  probe_si_read_wordline = dut.u_core.u_engine.u_si_mem.rd_token.wordline;
  wire [CTX_W-1:0] probe_si_read_ctx = dut.u_core.u_engine.u_si_mem.rd_token.ctx;
  wire [2:0]       probe_si_read_mode = dut.u_core.u_engine.u_si_mem.rd_token.mode;
  wire             probe_si_write = dut.u_core.u_engine.u_si_mem.wr_valid;
  wire [WL_W-1:0]  probe_si_write_wordline = dut.u_core.u_engine.u_si_mem.wr_wordline;

  longint gamma_writes = 0;
  longint last_gamma_cycle = -1;
  longint intervals[$];
  int     reads_in_update[W_MAX];
  int     writes_in_update[W_MAX];
  int     updates_seen = 0;
  int     updates_with_writes = 0;
  int     access_faults = 0;
  bit     measure = 1'b0;
  // Cleared where a cluster's fused passes run back to back, because the
  // last writes of one pass then land after the next pass has read wordline 0
  bit     whole_update_accesses = 1'b1;
  int     passes = 0;

  function automatic void close_update(int wordlines);
    int reads;
    int writes;
    reads = 0;
    writes = 0;
    for (int w = 0; w < W_MAX; w++) begin
      if (w < wordlines && reads_in_update[w] != 1 || w >= wordlines && reads_in_update[w] != 0) begin
        if (access_faults < 10) begin
          $error("tb_top: update %0d read wordline %0d %0d times", passes, w, reads_in_update[w]);
        end
        access_faults++;
      end
      if (writes_in_update[w] > 1) begin
        if (access_faults < 10) begin
          $error("tb_top: update %0d wrote wordline %0d %0d times", passes, w,
                 writes_in_update[w]);
        end
        access_faults++;
      end
      writes += writes_in_update[w];
      reads_in_update[w] = 0;
      writes_in_update[w] = 0;
    end
    if (writes != 0 && writes != wordlines) begin
      if (access_faults < 10) begin
        $error("tb_top: update %0d wrote %0d of %0d wordlines", passes, writes, wordlines);
      end
      access_faults++;
    end
    if (writes != 0) begin
      updates_with_writes++;
    end
    passes++;
  endfunction

  int active_wordlines = W_MAX;

  always @(posedge clk) begin
    if (rst_n && measure) begin
      if (probe_gamma_write) begin
        if (last_gamma_cycle >= 0) begin
          intervals.push_back(cycle - last_gamma_cycle);
        end
        last_gamma_cycle = cycle;
        gamma_writes++;
      end
      if (probe_si_read && whole_update_accesses) begin
        if (probe_si_read_wordline == 0 && updates_seen > 0) begin
          close_update(active_wordlines);
        end
        if (probe_si_read_wordline == 0) begin
          updates_seen++;
        end
        reads_in_update[probe_si_read_wordline]++;
      end
      if (probe_si_write && whole_update_accesses) begin
        writes_in_update[probe_si_write_wordline]++;
      end
    end
  end

  // Update interval and access counts of one job, in a full-size build
  task automatic test_perf();
    longint sorted[$];
    longint worst;
    longint median;
    int skip;
    int limit;
    int expected_writes;
    job_t job;
    set_budget(1);
    load_job(0);
    job = jobs[0];
    active_wordlines = job.sig_len < HALF ? job.sig_len : HALF;
    measure = 1;
    submit(1);
    collect(0);
    measure = 0;
    if (updates_seen > 0) begin
      close_update(active_wordlines);
    end

    // Skip the first updates of the job, which start from an empty pipeline
    skip = 4;
    for (int i = skip; i < intervals.size(); i++) begin
      sorted.push_back(intervals[i]);
    end
    sorted.sort();
    if (sorted.size() == 0) begin
      fail("no steady-state update intervals measured");
      return;
    end
    worst = sorted[sorted.size() - 1];
    median = sorted[sorted.size() / 2];
    limit = arg_int("CYCLE_TARGET", 0);
    $display("MEASURE update_cycles L=%0d K=%0d updates=%0d min=%0d median=%0d max=%0d target=%0d",
             job.sig_len, job.num_users, gamma_writes, sorted[0], median, worst, limit);
    if (limit > 0 && worst > limit) begin
      fail($sformatf("steady-state update takes up to %0d cycles, target %0d", worst, limit));
    end
    if (gamma_writes != longint'(job.num_users) * job.sweeps) begin
      fail($sformatf("%0d γ̂ writes for %0d updates", gamma_writes,
                     job.num_users * job.sweeps));
    end

    // Updates whose pending rank-1 term is non-zero, from the generator's trace
    expected_writes = arg_int("EXPECT_WRITES", -1);
    $display("MEASURE sigma_inv W=%0d updates=%0d with_writes=%0d faults=%0d expected_writes=%0d",
             active_wordlines, passes, updates_with_writes, access_faults, expected_writes);
    if (passes != job.num_users * job.sweeps) begin
      fail($sformatf("%0d fused passes for %0d updates", passes, job.num_users * job.sweeps));
    end
    if (access_faults != 0) begin
      fail($sformatf("%0d Σ⁻¹ access faults", access_faults));
    end
    if (expected_writes >= 0 && expected_writes != updates_with_writes) begin
      fail($sformatf("%0d updates wrote Σ⁻¹, the model has %0d with a pending term",
                     updates_with_writes, expected_writes));
    end
  endtask
`else
  task automatic test_perf();
    fail("the performance test needs the engine probes");
  endtask
`endif

  // Whole-job cycle count of full-size jobs
  task automatic test_fullsize();
    logic [31:0] cycles;
    set_budget(1);
    for (int i = 0; i < jobs.size(); i++) begin
      load_job(i);
      submit(1);
      collect(i);
      check_job_registers(i);
      reg_read(REG_LAST_CYCLES, cycles);
      $display("MEASURE job_cycles job=%0d K=%0d L=%0d sweeps=%0d cycles=%0d", i,
               jobs[i].num_users, jobs[i].sig_len, jobs[i].sweeps, cycles);
      if (arg_int("CYCLE_LIMIT", 0) > 0 && cycles > 32'(arg_int("CYCLE_LIMIT", 0))) begin
        fail($sformatf("job %0d took %0d cycles, target %0d", i, cycles,
                       arg_int("CYCLE_LIMIT", 0)));
      end
    end
  endtask

`include "tb_power.svh"

`include "tb_tests_cov.svh"

`include "tb_tests_apb.svh"

`include "tb_tests_ctx.svh"

`include "tb_tests_ctx_sample.svh"

`include "tb_tests_ctx_extra.svh"

`include "tb_tests_stream.svh"

`include "tb_tests_ctx_faults.svh"

`include "tb_tests_sample_halt.svh"

`include "tb_tests_sigs.svh"

`include "tb_tests_cellfree.svh"

  initial begin
    test_name = arg_str("TEST", "jobs");
    test_mode = arg_int("TEST_MODE", 0) != 0;
    case_dir = arg_str("CASE", "");
    ring_size = arg_int("RING_SIZE", 16);
    cq_size = arg_int("CQ_SIZE", 16);
    sig_beats_text = arg_str("SIG_BEATS", "");
    if (case_dir.len() > 0) begin
      read_jobs();
    end
    set_knobs();
    src.gap_pct = arg_int("SMP_GAP", 0);
    budget = 200000;

    apply_reset();
    check_reset_values();
    configure_rings();
    sy_start(0);

    case (test_name)
      "jobs":             test_jobs();
      "bus_error":        test_bus_error();
      "completion_error": test_completion_error();
      "abort":            test_abort();
      "abort_completion": test_abort_completion();
      "reset":            test_reset();
      "apb_after_reset":  test_apb_after_reset();
      "registers":        test_registers();
      "perf":             test_perf();
      "fullsize":         test_fullsize();
      "abort_phase":      test_abort_phase();
      "completion_error_queued": test_completion_error_queued();
      "reset_phase":      test_reset_phase();
      "stream":           test_stream();
      "idle":             test_idle();
      "gate_wake":        test_gate_wake();
      "gate_close":       test_gate_close();
      "isolation":        test_isolation();
      "stream_hold":      test_stream_hold();
      "stream_abort":     test_stream_abort();
      "stream_reset":     test_stream_reset();
      "stream_error":     test_stream_error();
      "stream_after_reset": test_stream_after_reset();
      "apb_back_to_back": test_apb_back_to_back();
      "apb_strobes":      test_apb_strobes();
      "apb_reset_edge":   test_apb_reset_edge();
      "apb_walking":      test_apb_walking();
      "apb_random":       test_apb_random();
      default: begin
        bit known;
        run_ctx_test(test_name, known);
        if (!known) begin
          run_sample_ctx_test(test_name, known);
        end
        if (!known) begin
          run_ctx_extra_test(test_name, known);
        end
        if (!known) begin
          run_ctx_fault_test(test_name, known);
        end
        if (!known) begin
          run_sample_halt_test(test_name, known);
        end
        if (!known) begin
          run_sigs_test(test_name, known);
        end
        if (!known) begin
          run_cellfree_test(test_name, known);
        end
        if (!known) begin
          fail({"unknown test ", test_name});
        end
      end
    endcase

    repeat (20) @(posedge clk);
    if (completed + lost != jobs.size() && test_name != "abort_completion") begin
      fail($sformatf("%0d of %0d jobs completed", completed + lost, jobs.size()));
    end
    check_write_regions();
    stream_finish();
    sy_finish();
    gate_share_finish();
    if (mem.pending_reads() != 0 || mem.pending_writes() != 0) begin
      fail("transfers still outstanding at the end");
    end
    errors += apb.failures + mem.failures;
    $display("tb_top: %0d cycles, %0d APB transfers", cycle, apb.transfers);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s (%0d errors)", test_name, errors);
    end
    $finish;
  end

endmodule
