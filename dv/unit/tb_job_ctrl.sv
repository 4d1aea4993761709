// Job controller with two contexts against abstract units and a random DMA
//
// The real job controller and signature store run against units that answer
// after random delays: the Σ_y fill, the engine, the result writer, the
// descriptor, signature and completion clients of the DMA, and a host that
// queues descriptors, consumes completions and aborts and breaks jobs at
// random. Cell-free descriptors come with AP tables, some of them with a
// field out of range. A scoreboard matches every fetched descriptor with
// exactly one completion or a halt, checks the frames each job owes and the
// parameters it takes, and the bound checkers assert the job rules.
module tb_job_ctrl;
  import dmn_pkg::*;

  localparam int unsigned CONTEXTS = 2;
  localparam int unsigned RING_SIZE = 6;
  localparam int unsigned CQ_SIZE = 4;
  localparam logic [ADDR_W-1:0] RING_BASE = 32'h0000_1000;
  localparam logic [ADDR_W-1:0] CQ_BASE = 32'h0000_2000;
  localparam logic [ADDR_W-1:0] TABLE_BASE = 32'h0000_8000;
  localparam logic [ADDR_W-1:0] TABLE_STRIDE = 32'h0000_0100;
  localparam int unsigned SETS = 3;
  localparam int unsigned ERROR_LIMIT = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  int unsigned jobs_wanted = 200;
  int unsigned seed = 1;
  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void tb_fail(string message);
    tests_failed++;
    $error("tb_job_ctrl: %s", message);
    if (tests_failed > ERROR_LIMIT) begin
      $fatal(1, "tb_job_ctrl: over %0d errors, run stopped", ERROR_LIMIT);
    end
  endfunction

  // Random knobs of one run
  int unsigned abort_per_10000;
  int unsigned error_per_10000;
  int unsigned illegal_percent;
  int unsigned cpl_error_per_mille;
  int unsigned same_set_percent;
  int unsigned cell_free_percent;
  int unsigned table_error_percent;
  int unsigned stream_error_per_10000;
  bit          cell_free_goals;

  // Design under test
  host_cfg_t                     host_cfg;
  logic                          ring_reset = 1'b0;
  logic                          cq_reset = 1'b0;
  logic                          abort_valid;
  ring_ptr_t                     abort_ptr;
  logic                          halt_clear;
  logic                          enable_clear;
  host_status_t                  host_status;
  host_events_t                  host_events;
  ctx_status_t [CONTEXTS-1:0]    ctx_status;
  job_params_t [CONTEXTS-1:0]    ctx_params;
  job_params_t                   job_params;
  logic                          sig_load_start;
  ctx_t                          sig_load_ctx;
  logic [CONTEXTS-1:0]           sig_load_done;
  logic [CONTEXTS-1:0]           fill_start;
  logic [CONTEXTS-1:0]           fill_done;
  logic [CONTEXTS-1:0]           fill_saturated;
  logic [CONTEXTS-1:0]           fill_error;
  logic [CONTEXTS-1:0]           job_end;
  logic                          frame_push;
  logic                          frame_push_drop;
  ctx_t                          frame_push_ctx;
  logic [AP_WORD_B_W-1:0]        frame_push_count;
  logic [CONTEXTS-1:0]           banks_held;
  logic [CONTEXTS-1:0]           engine_start;
  logic [CONTEXTS-1:0]           engine_done;
  engine_stats_t [CONTEXTS-1:0]  engine_stats;
  logic [CONTEXTS-1:0]           results_start;
  logic [CONTEXTS-1:0]           results_done;
  logic [CONTEXTS-1:0][COUNT_W-1:0] results_active_count;
  logic [CONTEXTS-1:0][COUNT_W-1:0] results_list_count;
  logic [CONTEXTS-1:0]           results_overflow;
  logic [CONTEXTS-1:0]           ctx_flush;
  logic                          desc_req_valid;
  ctx_t                          desc_req_ctx;
  logic                          desc_req_ready;
  logic [ADDR_W-1:0]             desc_req_addr;
  logic [BEATS_W-1:0]            desc_req_beats;
  logic                          desc_data_valid;
  logic                          desc_data_ready;
  logic [DATA_W-1:0]             desc_data;
  logic                          desc_data_last;
  logic                          cpl_req_valid;
  ctx_t                          cpl_req_ctx;
  logic                          cpl_req_ready;
  logic [ADDR_W-1:0]             cpl_req_addr;
  logic [BEATS_W-1:0]            cpl_req_beats;
  logic                          cpl_data_valid;
  logic                          cpl_data_ready;
  logic [DATA_W-1:0]             cpl_data;
  logic [STRB_W-1:0]             cpl_strb;
  logic                          cpl_wr_idle;
  logic [CONTEXTS-1:0]           ctx_wr_idle;
  logic [CONTEXTS-1:0]           dma_error;
  logic [CONTEXTS-1:0]           dma_idle;
  logic [CONTEXTS-1:0]           dma_error_clear;

  dmn_job_ctrl #(
      .CONTEXTS(CONTEXTS)
  ) u_job_ctrl (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_cfg             (host_cfg),
    .ring_reset           (ring_reset),
    .cq_reset             (cq_reset),
    .abort_valid          (abort_valid),
    .abort_ptr            (abort_ptr),
    .halt_clear           (halt_clear),
    .enable_clear         (enable_clear),
    .host_status          (host_status),
    .host_events          (host_events),
    .ctx_status           (ctx_status),
    .ctx_params           (ctx_params),
    .job_params           (job_params),
    .sig_load_start       (sig_load_start),
    .sig_load_ctx         (sig_load_ctx),
    .sig_load_done        (sig_load_done),
    .fill_start           (fill_start),
    .fill_done            (fill_done),
    .fill_saturated       (fill_saturated),
    .fill_error           (fill_error),
    .job_end              (job_end),
    .frame_push           (frame_push),
    .frame_push_drop      (frame_push_drop),
    .frame_push_ctx       (frame_push_ctx),
    .frame_push_count     (frame_push_count),
    .banks_held           (banks_held),
    .engine_start         (engine_start),
    .engine_done          (engine_done),
    .engine_stats         (engine_stats),
    .results_start        (results_start),
    .results_done         (results_done),
    .results_active_count (results_active_count),
    .results_list_count   (results_list_count),
    .results_overflow     (results_overflow),
    .ctx_flush            (ctx_flush),
    .desc_req_valid       (desc_req_valid),
    .desc_req_ctx         (desc_req_ctx),
    .desc_req_ready       (desc_req_ready),
    .desc_req_addr        (desc_req_addr),
    .desc_req_beats       (desc_req_beats),
    .desc_data_valid      (desc_data_valid),
    .desc_data_ready      (desc_data_ready),
    .desc_data            (desc_data),
    .desc_data_last       (desc_data_last),
    .cpl_req_valid        (cpl_req_valid),
    .cpl_req_ctx          (cpl_req_ctx),
    .cpl_req_ready        (cpl_req_ready),
    .cpl_req_addr         (cpl_req_addr),
    .cpl_req_beats        (cpl_req_beats),
    .cpl_data_valid       (cpl_data_valid),
    .cpl_data_ready       (cpl_data_ready),
    .cpl_data             (cpl_data),
    .cpl_strb             (cpl_strb),
    .cpl_wr_idle          (cpl_wr_idle),
    .ctx_wr_idle          (ctx_wr_idle),
    .dma_error            (dma_error),
    .dma_idle             (dma_idle),
    .dma_error_clear      (dma_error_clear)
  );

  // Signature store with its read client
  logic                sig_busy;
  sig_set_t            sig_set;
  logic                sig_req_valid;
  ctx_t                sig_req_ctx;
  logic                sig_req_ready;
  logic [ADDR_W-1:0]   sig_req_addr;
  logic [BEATS_W-1:0]  sig_req_beats;
  logic                sig_data_valid;
  logic                sig_data_ready;
  logic [DATA_W-1:0]   sig_data;
  logic                sig_data_last;
  sig_word_t           sig_rd_data;

  dmn_sig_store #(
      .CONTEXTS(CONTEXTS)
  ) u_sig_store (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctx_params          (ctx_params),
    .load_start          (sig_load_start),
    .load_ctx            (sig_load_ctx),
    .job_flush           (ctx_flush),
    .sig_load_done       (sig_load_done),
    .sig_busy            (sig_busy),
    .sig_ram_quiet       (1'b0),
    .sig_set             (sig_set),
    .sig_req_valid       (sig_req_valid),
    .sig_req_ctx         (sig_req_ctx),
    .sig_req_ready       (sig_req_ready),
    .sig_req_addr        (sig_req_addr),
    .sig_req_beats       (sig_req_beats),
    .sig_data_valid      (sig_data_valid),
    .sig_data_ready      (sig_data_ready),
    .sig_data            (sig_data),
    .sig_data_last       (sig_data_last),
    .engine_sig_rd_valid (1'b0),
    .engine_sig_rd_user  ('0),
    .engine_sig_rd_data  (sig_rd_data)
  );

  // Register file, read over APB for the context banks' status and AP
  // registers only; the host's configuration above bypasses it
  logic                  apb_psel = 1'b0;
  logic                  apb_penable = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [31:0]           apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  host_cfg_t             regs_cfg_unused;
  logic                  ring_reset_unused;
  logic                  cq_reset_unused;
  logic                  abort_valid_unused;
  ring_ptr_t             abort_ptr_unused;
  logic                  halt_clear_unused;
  logic                  irq_unused;

  dmn_regs #(
      .CONTEXTS(CONTEXTS)
  ) u_regs (
    .clk          (clk),
    .rst_n        (rst_n),
    .apb_psel     (apb_psel),
    .apb_penable  (apb_penable),
    .apb_pwrite   (1'b0),
    .apb_paddr    (apb_paddr),
    .apb_pwdata   ('0),
    .apb_pstrb    ('0),
    .apb_pprot    ('0),
    .apb_prdata   (apb_prdata),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
    .build_sample (1'b0),
    .host_cfg     (regs_cfg_unused),
    .ring_reset   (ring_reset_unused),
    .cq_reset     (cq_reset_unused),
    .abort_valid  (abort_valid_unused),
    .abort_ptr    (abort_ptr_unused),
    .halt_clear   (halt_clear_unused),
    .enable_clear (1'b0),
    .host_status  (host_status),
    .host_events  ('0),
    .job_params   (job_params),
    .ctx_status   (ctx_status),
    .ctx_params   (ctx_params),
    .sig_set      (sig_set),
    .irq          (irq_unused)
  );

  // Reads of CTX_STATUS and CTX_JOB_APS, each compared with the controller's
  // outputs in its access cycle
  int unsigned aps_reads = 0;
  int unsigned bank_wait_reads = 0;
  int          apb_ctx = 0;
  bit          apb_aps = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_psel    <= 1'b0;
      apb_penable <= 1'b0;
    end else if (!apb_psel) begin
      if ($urandom_range(9) == 0) begin
        apb_ctx = $urandom_range(CONTEXTS - 1);
        apb_aps = $urandom_range(1);
        apb_psel  <= 1'b1;
        apb_paddr <= REG_CTX_BANK + APB_ADDR_W'(64 * apb_ctx)
                   + (apb_aps ? APB_ADDR_W'(REG_CTX_JOB_APS) : APB_ADDR_W'(REG_CTX_STATUS));
      end
    end else if (!apb_penable) begin
      apb_penable <= 1'b1;
    end else if (apb_pready) begin
      logic [31:0] expected;
      expected = '0;
      if (apb_aps) begin
        expected[2:0] = ctx_params[apb_ctx].num_aps;
        expected[9:8] = ctx_params[apb_ctx].first_bank;
        if (ctx_params[apb_ctx].num_aps != '0) aps_reads++;
      end else begin
        expected[0]   = ctx_status[apb_ctx].busy;
        expected[7:4] = ctx_status[apb_ctx].phase;
        if (ctx_status[apb_ctx].phase == PHASE_BANK_WAIT) bank_wait_reads++;
      end
      if (apb_pslverr || (apb_prdata != expected)) begin
        tb_fail($sformatf("context %0d register %s reads %h, expected %h", apb_ctx,
                          apb_aps ? "CTX_JOB_APS" : "CTX_STATUS", apb_prdata, expected));
      end
      apb_psel    <= 1'b0;
      apb_penable <= 1'b0;
    end
  end

  // Descriptors of the ring, made by the host. A cell-free descriptor has
  // its AP table in a slot of its own; error names the one field that the
  // host put out of range, if any.
  typedef enum int {
    ERROR_NONE,
    ERROR_ORDINARY,
    ERROR_APS_ABOVE_BANKS,
    ERROR_ADDRESS_WITHOUT_APS,
    ERROR_ANTENNAS_LOW,
    ERROR_ANTENNAS_HIGH,
    ERROR_INV_SIGMA2,
    ERROR_SAMPLE_SHIFT,
    ERROR_SY_BASE,
    ERROR_PITCH_ALIGN,
    ERROR_PITCH_SHORT,
    ERROR_WEIGHT_ZERO,
    ERROR_WEIGHT_HIGH,
    ERROR_BETA_BASE,
    ERROR_KINDS
  } desc_error_e;

  typedef struct {
    desc_t       desc;
    bit          legal;
    bit          desc_legal;
    desc_error_e error;
    logic [AP_HEADER_BYTES*8-1:0] header;
    ap_record_t  records[NBANKS_MAX];
  } host_desc_t;

  host_desc_t ring[RING_SIZE];

  function automatic ap_record_t make_record(int unsigned serial, int unsigned ap,
                                             int unsigned sig_len);
    ap_record_t record;
    record = '0;
    record.num_antennas = 16'($urandom_range(M_MAX, M_MIN));
    record.inv_m        = 16'($urandom());
    record.inv_sigma2   = $urandom_range(32'hffff_ffff, 1);
    record.weight       = 16'($urandom_range(32'h8000, 1));
    record.sample_shift = 8'($urandom_range(7));
    record.sy_base      = 32'h0050_0000 + 32'(serial % 64) * 32'h1_0000 + 32'(ap) * 32'h4000;
    record.sy_pitch     = 32'(4 * sig_len + 16 * $urandom_range(4) + 15) & ~32'hf;
    record.reserved_0b  = 8'($urandom());
    record.reserved_0c  = $urandom();
    record.reserved_18  = {$urandom(), $urandom()};
    if ($urandom_range(9) == 0) begin
      record.weight = WEIGHT_ONE;
    end
    return record;
  endfunction

  // Puts the chosen field out of range, in one random AP of a table
  function automatic void break_table(ref host_desc_t entry, input int unsigned aps);
    int unsigned ap;
    ap = $urandom_range(aps - 1);
    unique case (entry.error)
      ERROR_ANTENNAS_LOW: entry.records[ap].num_antennas = 16'($urandom_range(M_MIN - 1));
      ERROR_ANTENNAS_HIGH:
      entry.records[ap].num_antennas = 16'($urandom_range(32'hffff, M_MAX + 1));
      ERROR_INV_SIGMA2: entry.records[ap].inv_sigma2 = '0;
      ERROR_SAMPLE_SHIFT: entry.records[ap].sample_shift = 8'($urandom_range(255, 8));
      ERROR_SY_BASE: entry.records[ap].sy_base[3:0] = 4'($urandom_range(15, 1));
      ERROR_PITCH_ALIGN: entry.records[ap].sy_pitch[3:0] = 4'($urandom_range(15, 1));
      ERROR_PITCH_SHORT: entry.records[ap].sy_pitch = 32'(4 * entry.desc.sig_len - 16) & ~32'hf;
      ERROR_WEIGHT_ZERO: entry.records[ap].weight = '0;
      ERROR_WEIGHT_HIGH: entry.records[ap].weight = 16'($urandom_range(32'hffff, 32'h8001));
      ERROR_BETA_BASE: entry.header[3:0] = 4'($urandom_range(15, 1));
      default: ;
    endcase
  endfunction

  // A cell-free descriptor, with its table in the slot of its ring index.
  // Half of them carry descriptor fields that only an ordinary job checks
  // out of range.
  function automatic host_desc_t make_cell_free(int unsigned serial, int unsigned index,
                                                int unsigned set, bit broken);
    host_desc_t  entry;
    int unsigned aps;
    logic [ADDR_W-1:0] table_addr;
    entry.desc = make_desc(serial, 1'b1, set);
    entry.error = ERROR_NONE;
    aps = $urandom_range(NBANKS, 1);
    table_addr = TABLE_BASE + 32'(index) * TABLE_STRIDE;
    entry.desc.ap_word = table_addr | 32'(aps);
    if ($urandom_range(1) == 0) begin
      entry.desc.num_antennas = 16'($urandom_range(M_MIN - 1));
      entry.desc.inv_sigma2   = '0;
      entry.desc.sample_shift = 8'($urandom_range(255, 8));
      entry.desc.sy_base      = 32'h0020_0003;
      entry.desc.sy_pitch     = 32'h1;
    end
    entry.header = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                    $urandom(), 32'h0060_0000 + 32'(16 * $urandom_range(255))};
    for (int unsigned ap = 0; ap < NBANKS_MAX; ap++) begin
      entry.records[ap] = make_record(serial, ap, entry.desc.sig_len);
    end
    if (broken) begin
      entry.error = desc_error_e'($urandom_range(ERROR_KINDS - 1, ERROR_APS_ABOVE_BANKS));
      if (entry.error == ERROR_APS_ABOVE_BANKS) begin
        entry.desc.ap_word = table_addr | 32'($urandom_range(31, NBANKS + 1));
      end else if (entry.error == ERROR_ADDRESS_WITHOUT_APS) begin
        entry.desc.ap_word = table_addr;
      end else begin
        break_table(entry, aps);
      end
    end
    entry.desc_legal = !(entry.error inside {ERROR_APS_ABOVE_BANKS, ERROR_ADDRESS_WITHOUT_APS});
    entry.legal = entry.error == ERROR_NONE;
    return entry;
  endfunction

  function automatic int unsigned frames_named(desc_t desc);
    return (desc.ap_word[4:0] == '0) ? 1 : int'(desc.ap_word[4:0]);
  endfunction

  function automatic desc_t make_desc(int unsigned serial, bit legal, int unsigned set);
    desc_t desc;
    desc = '0;
    desc.job_tag = 32'h7000_0000 + serial;
    desc.num_users = legal ? 16'(K_MIN) : 16'(K_MIN + 1);
    desc.sig_len = 8'(L_MIN + 2 * set);
    desc.sweep_limit = 8'd1;
    desc.num_antennas = 16'(M_MIN);
    desc.inv_m = 16'h1000;
    desc.inv_sigma2 = 32'h2000_0000;
    desc.sig_tag = 32'h5100 + set;
    desc.sig_base = 32'h0010_0000 + 32'(set) * 32'h1000;
    desc.sy_base = 32'h0020_0000;
    desc.sy_pitch = 32'h100;
    desc.list_base = 32'h0030_0000;
    desc.list_capacity = 16'd8;
    desc.conv_base = 32'h0040_0000;
    desc.exit_threshold = 64'h10;
    desc.decision_threshold = 64'h100;
    return desc;
  endfunction

  // Host: ring tail, completion-queue head, enable, aborts
  ring_ptr_t   tail_q;
  ring_ptr_t   cq_head_q;
  logic        enable_q;
  int unsigned submitted = 0;
  int unsigned last_set = 0;
  bit          submitting = 1'b1;
  bit          breaking = 1'b1;

  function automatic ring_ptr_t next_ptr(ring_ptr_t ptr, int unsigned size);
    return ring_next(ptr, RING_IDX_W'(size));
  endfunction

  function automatic int unsigned ring_used(ring_ptr_t head, ring_ptr_t tail);
    if (tail.wrap == head.wrap) begin
      return tail.index - head.index;
    end
    return RING_SIZE - head.index + tail.index;
  endfunction

  always_comb begin
    host_cfg            = '0;
    host_cfg.enable     = enable_q;
    host_cfg.ring_base  = RING_BASE;
    host_cfg.ring_size  = RING_IDX_W'(RING_SIZE);
    host_cfg.ring_tail  = tail_q;
    host_cfg.cq_base    = CQ_BASE;
    host_cfg.cq_size    = RING_IDX_W'(CQ_SIZE);
    host_cfg.cq_head    = cq_head_q;
  end

  // Jobs fetched and not yet answered, by context
  typedef struct {
    bit        open;
    ring_ptr_t ptr;
    bit        legal;
    bit        named;
    bit        failed;
    bit        issued;
    logic [31:0] tag;
    desc_error_e error;
    int unsigned pushes;
    host_desc_t  entry;
  } job_track_t;

  job_track_t track[CONTEXTS];
  int unsigned completions = 0;
  int unsigned halts = 0;
  int unsigned halted_jobs = 0;
  int unsigned overlaps = 0;
  int unsigned set_waits = 0;
  int unsigned status_count[5];
  int unsigned error_count[ERROR_KINDS];
  int unsigned cell_free_ok = 0;
  int unsigned params_checked = 0;
  int unsigned frame_pushes = 0;
  int unsigned bank_waits = 0;
  int unsigned ordinary_behind_four = 0;
  int unsigned three_beside_ordinary = 0;
  int unsigned bank_and_set_waits = 0;
  int unsigned releases[5];
  int unsigned halt_releases = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_q      <= '0;
      cq_head_q   <= '0;
      enable_q    <= 1'b0;
      abort_valid <= 1'b0;
      abort_ptr   <= '0;
      halt_clear  <= 1'b0;
    end else begin
      abort_valid <= 1'b0;
      halt_clear  <= 1'b0;

      if (enable_clear) begin
        enable_q <= 1'b0;
      end else if (!host_status.halted) begin
        enable_q <= 1'b1;
      end

      // A halt is cleared some time after it was raised
      if (host_status.halted && ($urandom_range(99) < 5)) begin
        halt_clear <= 1'b1;
      end

      if (submitting && (submitted < jobs_wanted)
          && (ring_used(host_status.ring_head, tail_q) < RING_SIZE)
          && ($urandom_range(99) < 30)) begin
        bit legal;
        int unsigned set;
        host_desc_t entry;
        legal = $urandom_range(99) >= illegal_percent;
        set = ($urandom_range(99) < same_set_percent) ? last_set : $urandom_range(SETS - 1);
        last_set = set;
        if ($urandom_range(99) < cell_free_percent) begin
          entry = make_cell_free(submitted, tail_q.index, set,
                                 $urandom_range(99) < table_error_percent);
        end else begin
          entry.desc       = make_desc(submitted, legal, set);
          entry.legal      = legal;
          entry.desc_legal = legal;
          entry.error      = legal ? ERROR_NONE : ERROR_ORDINARY;
          entry.header     = '0;
          for (int unsigned ap = 0; ap < NBANKS_MAX; ap++) begin
            entry.records[ap] = '0;
          end
        end
        ring[tail_q.index] <= entry;
        tail_q <= next_ptr(tail_q, RING_SIZE);
        submitted++;
      end

      if ((host_status.cq_tail != cq_head_q) && ($urandom_range(99) < 20)) begin
        cq_head_q <= next_ptr(cq_head_q, CQ_SIZE);
      end

      // Aborts name a job that a context holds, or one that has just gone
      if (breaking && ($urandom_range(9999) < abort_per_10000)) begin
        int unsigned pick;
        pick = $urandom_range(CONTEXTS - 1);
        abort_valid <= 1'b1;
        abort_ptr   <= ctx_status[pick].job_ptr;
      end
    end
  end

  // Descriptor read client: descriptors from the ring, AP tables from their
  // slots. A table read may end in an error response, after which no beat
  // of it arrives.
  int unsigned desc_beats_left = 0;
  ring_ptr_t   desc_ptr;
  int unsigned desc_beat = 0;
  bit          table_read = 0;
  int          table_error_beat = -1;
  int unsigned table_bus_errors = 0;
  bit [CONTEXTS-1:0] desc_complete = '0;

  // The host may reuse a ring slot once the head has passed it, so a table
  // read is answered from the job's own copy of its descriptor
  function automatic logic [DATA_W-1:0] table_beat(ctx_t index, int unsigned beat);
    logic [AP_HEADER_BYTES*8-1:0] record_bits;
    if (beat < 2) begin
      return track[index].entry.header[DATA_W*beat+:DATA_W];
    end
    record_bits = track[index].entry.records[(beat - 2) / 2];
    return record_bits[DATA_W*(beat%2)+:DATA_W];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_req_ready  <= 1'b0;
      desc_data_valid <= 1'b0;
      desc_data_last  <= 1'b0;
      desc_beats_left = 0;
      table_error_beat = -1;
      desc_complete = '0;
    end else begin
      desc_req_ready <= $urandom_range(99) < 50;
      if (desc_req_valid && desc_req_ready) begin
        desc_beats_left = desc_req_beats;
        desc_beat = 0;
        table_read = desc_req_addr >= TABLE_BASE;
        table_error_beat = -1;
        if (table_read) begin
          if (desc_req_addr != {track[desc_req_ctx].entry.desc.ap_word[31:5], 5'd0}) begin
            tb_fail($sformatf("AP table read at %h, AP word %h", desc_req_addr,
                              track[desc_req_ctx].entry.desc.ap_word));
          end
          if (desc_req_beats != BEATS_W'(2 + 2 * frames_named(track[desc_req_ctx].entry.desc)))
          begin
            tb_fail($sformatf("AP table read of %0d beats, B = %0d", desc_req_beats,
                              frames_named(track[desc_req_ctx].entry.desc)));
          end
          if (breaking && ($urandom_range(99) < 4)) begin
            table_error_beat = $urandom_range(desc_req_beats - 1);
          end
        end else begin
          desc_ptr.index = RING_IDX_W'((desc_req_addr - RING_BASE) >> 6);
          desc_complete[desc_req_ctx] = 0;
          if (desc_req_beats != BEATS_W'(DESC_BEATS)) begin
            tb_fail($sformatf("descriptor read of %0d beats", desc_req_beats));
          end
        end
      end
      desc_data_valid <= 1'b0;
      desc_data_last  <= 1'b0;
      if ((desc_beats_left > 0) && ($urandom_range(99) < 60)) begin
        logic [DESC_BYTES*8-1:0] bits;
        bits = ring[desc_ptr.index].desc;
        if (table_read && (desc_beat == table_error_beat)) begin
          dma_error[desc_req_ctx] <= 1'b1;
          table_bus_errors++;
          desc_beats_left = 0;
        end else begin
          desc_data_valid <= 1'b1;
          desc_data       <= table_read ? table_beat(desc_req_ctx, desc_beat)
                                        : bits[DATA_W*desc_beat+:DATA_W];
          desc_data_last  <= desc_beats_left == 1;
          desc_beat++;
          desc_beats_left--;
          if (!table_read && (desc_beats_left == 0)) begin
            desc_complete[desc_req_ctx] = 1;
          end
        end
      end
      if (ctx_flush != '0) begin
        desc_beats_left = 0;
      end
    end
  end

  // Signature read client
  int unsigned sig_beats_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sig_req_ready  <= 1'b0;
      sig_data_valid <= 1'b0;
      sig_data_last  <= 1'b0;
      sig_beats_left = 0;
    end else begin
      sig_req_ready <= $urandom_range(99) < 50;
      if (sig_req_valid && sig_req_ready) begin
        sig_beats_left = sig_req_beats;
      end
      sig_data_valid <= 1'b0;
      sig_data_last  <= 1'b0;
      if ((sig_beats_left > 0) && ($urandom_range(99) < 70)) begin
        sig_data_valid <= 1'b1;
        sig_data       <= {4{$urandom()}};
        sig_data_last  <= sig_beats_left == 1;
        sig_beats_left--;
      end
      if (ctx_flush[sig_req_ctx]) begin
        sig_beats_left = 0;
      end
    end
  end

  // Units: fill, engine, result writer, each answering after a random delay
  int fill_left[CONTEXTS];
  int engine_left[CONTEXTS];
  int results_left[CONTEXTS];
  int drain_left[CONTEXTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_done        <= '0;
      engine_done      <= '0;
      results_done     <= '0;
      fill_error       <= '0;
      dma_error        <= '0;
      ctx_wr_idle      <= '1;
      fill_saturated   <= '0;
      results_overflow <= '0;
      for (int index = 0; index < CONTEXTS; index++) begin
        fill_left[index] = -1;
        engine_left[index] = -1;
        results_left[index] = -1;
        drain_left[index] = 0;
        engine_stats[index] = '0;
        results_active_count[index] = '0;
        results_list_count[index] = '0;
      end
    end else begin
      for (int index = 0; index < CONTEXTS; index++) begin
        fill_done[index]    <= 1'b0;
        engine_done[index]  <= 1'b0;
        results_done[index] <= 1'b0;
        fill_error[index]   <= 1'b0;

        if (fill_start[index]) fill_left[index] = $urandom_range(60, 5);
        if (engine_start[index]) engine_left[index] = $urandom_range(150, 20);
        if (results_start[index]) begin
          results_left[index] = $urandom_range(40, 3);
          ctx_wr_idle[index] <= 1'b0;
        end

        if (fill_left[index] == 0) fill_done[index] <= 1'b1;
        // A stream error ends a fill early
        if ((fill_left[index] > 0) && breaking
            && ($urandom_range(9999) < stream_error_per_10000)) begin
          fill_error[index] <= 1'b1;
          fill_left[index] = -1;
        end
        if (engine_left[index] == 0) begin
          engine_done[index] <= 1'b1;
          engine_stats[index].updates <= 32'($urandom_range(1000));
          engine_stats[index].sweeps <= 8'd1;
        end
        if (results_left[index] == 0) begin
          results_done[index] <= 1'b1;
          results_active_count[index] <= 16'(index + 1);
          results_list_count[index] <= 16'(index + 1);
        end
        if ((results_left[index] < 0) && !ctx_wr_idle[index] && ($urandom_range(99) < 20)) begin
          ctx_wr_idle[index] <= 1'b1;
        end
        if (fill_left[index] >= 0) fill_left[index]--;
        if (engine_left[index] >= 0) engine_left[index]--;
        if (results_left[index] >= 0) results_left[index]--;

        // Bus errors of a context's job while it has transfers, also on the
        // signature load it runs
        if (breaking && (ctx_status[index].phase inside {PHASE_FETCH, PHASE_LOAD, PHASE_SWEEP,
                                                          PHASE_RESULTS})
            && ($urandom_range(9999) < error_per_10000)) begin
          dma_error[index] <= 1'b1;
        end
        if (dma_error_clear[index]) begin
          dma_error[index] <= 1'b0;
        end

        if (ctx_flush[index]) begin
          fill_left[index] = -1;
          engine_left[index] = -1;
          results_left[index] = -1;
          ctx_wr_idle[index] <= 1'b1;
          drain_left[index] = $urandom_range(12);
        end else if (drain_left[index] > 0) begin
          drain_left[index]--;
        end
      end
    end
  end

  // Completion write client, with its response after a random delay
  int  cpl_response_left = -1;
  bit  cpl_beat_taken = 0;
  bit  cpl_addr_taken = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_req_ready  <= 1'b0;
      cpl_data_ready <= 1'b0;
      cpl_wr_idle    <= 1'b1;
      cpl_response_left = -1;
    end else begin
      cpl_req_ready  <= $urandom_range(99) < 60;
      cpl_data_ready <= $urandom_range(99) < 60;
      if (cpl_req_valid && cpl_req_ready) begin
        cpl_wr_idle <= 1'b0;
        cpl_addr_taken = 1;
      end
      if (cpl_data_valid && cpl_data_ready) begin
        cpl_beat_taken = 1;
        cpl_response_left = $urandom_range(20, 1);
      end
      if (cpl_response_left == 0) begin
        cpl_wr_idle <= 1'b1;
        cpl_addr_taken = 0;
        cpl_beat_taken = 0;
        if (breaking && ($urandom_range(999) < cpl_error_per_mille)) begin
          dma_error[cpl_req_ctx] <= 1'b1;
        end
      end
      if (cpl_response_left >= 0) cpl_response_left--;
    end
  end

  always_comb begin
    for (int index = 0; index < CONTEXTS; index++) begin
      dma_idle[index] = (drain_left[index] == 0)
                     && !((cpl_req_ctx == ctx_t'(index)) && !cpl_wr_idle)
                     && !(sig_req_ctx == ctx_t'(index) && (sig_beats_left > 0))
                     && !(desc_req_ctx == ctx_t'(index) && (desc_beats_left > 0));
    end
  end

  // Scoreboard
  logic desc_req_seen_q = 1'b0;

  function automatic logic same_set(job_params_t first, sig_set_t second);
    return second.valid && (first.sig_tag == second.tag) && (first.sig_base == second.base)
        && (first.num_users == second.num_users) && (first.sig_len == second.sig_len);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_req_valid) begin
        track[cpl_req_ctx].issued = 1;
      end
      if (holds_both()) overlaps++;
      for (int index = 0; index < CONTEXTS; index++) begin
        if (ctx_status[index].phase == PHASE_SET_WAIT) set_waits++;

        // A job runs from its descriptor request; its AP table read follows
        if (desc_req_valid && !desc_req_seen_q && (desc_req_ctx == ctx_t'(index))
            && (desc_req_addr < TABLE_BASE)) begin
          if (track[index].open && !track[index].issued) begin
            tb_fail($sformatf("context %0d fetches while its job %0d is open", index,
                              track[index].ptr.index));
          end
          track[index].open   = 1;
          track[index].ptr    = host_status.ring_head;
          track[index].legal  = ring[host_status.ring_head.index].legal;
          track[index].tag    = ring[host_status.ring_head.index].desc.job_tag;
          track[index].named  = 0;
          track[index].failed = 0;
          track[index].issued = 0;
          track[index].error  = ring[host_status.ring_head.index].error;
          track[index].pushes = 0;
          track[index].entry  = ring[host_status.ring_head.index];
        end
        if (abort_valid && track[index].open && (abort_ptr == track[index].ptr)
            && !track[index].issued) begin
          track[index].named = 1;
        end
        if (dma_error[index] || fill_error[index]) begin
          track[index].failed = 1;
        end

        // Sweeps need the job's set, resident and valid
        if (engine_start[index] && !same_set(ctx_params[index], sig_set)) begin
          tb_fail($sformatf("context %0d starts its sweeps without its signature set", index));
        end
      end

      desc_req_seen_q <= desc_req_valid;

      if (frame_push) begin
        check_frame_push(frame_push_ctx);
      end

      if (cpl_data_valid && cpl_data_ready) begin
        check_completion(completion_t'(cpl_data), cpl_req_ctx);
      end

      if (host_events.halt) begin
        halts++;
        for (int index = 0; index < CONTEXTS; index++) begin
          if (track[index].open) halted_jobs++;
          track[index].open = 0;
        end
      end
    end
  end

  // Watchdog: a job that holds a context must end within a bound
  localparam int unsigned STALL_LIMIT = 20000;

  int unsigned stall_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || host_events.completion || host_events.halt || !host_status.busy) begin
      stall_cycles <= 0;
    end else begin
      stall_cycles <= stall_cycles + 1;
      if (stall_cycles == STALL_LIMIT) begin
        $fatal(1, "tb_job_ctrl: no completion for %0d cycles, phases %0d and %0d, head %0d/%0d",
               STALL_LIMIT, ctx_status[0].phase, ctx_status[1].phase,
               host_status.ring_head.index, host_status.ring_head.wrap);
      end
    end
  end

  // A load, also one restarted after the other context's load failed, ends
  // well within this bound at these delays
  localparam int unsigned LOAD_LIMIT = 1500;

  int unsigned load_cycles[CONTEXTS];

  always @(posedge clk) begin
    for (int index = 0; index < CONTEXTS; index++) begin
      if (!rst_n || (ctx_status[index].phase != PHASE_LOAD)) begin
        load_cycles[index] <= 0;
      end else begin
        load_cycles[index] <= load_cycles[index] + 1;
        if (load_cycles[index] == LOAD_LIMIT) begin
          tb_fail($sformatf("context %0d loads for %0d cycles", index, LOAD_LIMIT));
        end
      end
    end
  end

  function automatic bit holds_both();
    return ctx_status[0].busy && ctx_status[1].busy;
  endfunction

  task automatic check_completion(completion_t entry, ctx_t index);
    job_track_t job;
    job = track[index];
    if (!job.open) begin
      tb_fail($sformatf("completion %0d/%0d from context %0d, which holds no job",
                        entry.desc_index, entry.desc_wrap, index));
      return;
    end
    if ((entry.desc_index != job.ptr.index) || (entry.desc_wrap != 8'(job.ptr.wrap))) begin
      tb_fail($sformatf("completion names %0d/%0d, context %0d holds %0d/%0d",
                        entry.desc_index, entry.desc_wrap, index, job.ptr.index, job.ptr.wrap));
    end
    unique case (entry.status)
      STATUS_OK: begin
        if (!job.legal || job.named || job.failed) begin
          tb_fail($sformatf("job %0d OK, legal %0d named %0d failed %0d", job.ptr.index,
                            job.legal, job.named, job.failed));
        end
        if (entry.job_tag != job.tag) begin
          tb_fail($sformatf("job %0d tag %h, descriptor has %h", job.ptr.index, entry.job_tag,
                            job.tag));
        end
      end
      STATUS_PARAM_ERROR: begin
        if (job.legal) tb_fail($sformatf("legal job %0d with a parameter error", job.ptr.index));
        error_count[job.error]++;
      end
      STATUS_STREAM_ERROR: begin
        if (!job.failed) tb_fail($sformatf("job %0d stream error without an error",
                                           job.ptr.index));
      end
      STATUS_ABORTED: begin
        if (!job.named) tb_fail($sformatf("job %0d aborted without an abort naming it",
                                          job.ptr.index));
      end
      STATUS_BUS_ERROR: begin
        if (!job.failed) tb_fail($sformatf("job %0d bus error without an error", job.ptr.index));
      end
      default: tb_fail($sformatf("job %0d with status %0d", job.ptr.index, entry.status));
    endcase
    if (job.pushes != 1) begin
      tb_fail($sformatf("job %0d pushed %0d frame owners", job.ptr.index, job.pushes));
    end
    if ((entry.status == STATUS_OK) && (job.error == ERROR_NONE)
        && (job.entry.desc.ap_word != '0)) begin
      cell_free_ok++;
    end
    status_count[entry.status]++;
    completions++;
    tests_passed++;
    track[index].open = 0;
  endtask

  // Frame owners: one push per fetched job. A job that passes its
  // descriptor check pushes its B frames (one for an ordinary job), a job
  // that fails in its check or on its descriptor drops the frames it names,
  // and one that fails before its descriptor is complete drops one.
  job_phase_e [CONTEXTS-1:0] phase_q;

  always @(posedge clk) begin
    for (int index = 0; index < CONTEXTS; index++) begin
      phase_q[index] <= ctx_status[index].phase;
    end
  end

  task automatic check_frame_push(ctx_t index);
    job_track_t  job;
    int unsigned expected;
    job = track[index];
    frame_pushes++;
    if (!job.open) begin
      tb_fail($sformatf("frame push of context %0d, which holds no job", index));
      return;
    end
    track[index].pushes++;
    expected = (phase_q[index] == PHASE_CHECK) ? frames_named(job.entry.desc) : 1;
    if (!frame_push_drop && ((phase_q[index] != PHASE_CHECK) || !job.entry.desc_legal)) begin
      tb_fail($sformatf("job %0d takes frames without passing its descriptor check",
                        job.ptr.index));
    end
    if (32'(frame_push_count) != expected) begin
      tb_fail($sformatf("job %0d pushes %0d frames (drop %0d), expected %0d", job.ptr.index,
                        frame_push_count, frame_push_drop, expected));
    end
  endtask

  // Parameters of a checked job, as its Σ_y fill starts
  task automatic check_params(int index);
    host_desc_t  entry;
    job_params_t params;
    int unsigned aps;
    entry  = track[index].entry;
    params = ctx_params[index];
    aps    = int'(entry.desc.ap_word[4:0]);
    params_checked++;
    if ((32'(params.num_aps) != aps) || (params.first_bank != job_bank(ctx_t'(index), '0))) begin
      tb_fail($sformatf("context %0d job %0d takes B = %0d, first bank %0d", index,
                        track[index].ptr.index, params.num_aps, params.first_bank));
    end
    if ((params.num_antennas != entry.desc.num_antennas[M_W-1:0])
        || (params.inv_sigma2 != entry.desc.inv_sigma2) || (params.sy_base != entry.desc.sy_base)
        || (params.sy_pitch != entry.desc.sy_pitch)) begin
      tb_fail($sformatf("context %0d job %0d: descriptor fields changed", index,
                        track[index].ptr.index));
    end
    for (int unsigned ap = 0; ap < NBANKS_MAX; ap++) begin
      ap_params_t expected;
      expected = '0;
      if (aps == 0 && ap == 0) begin
        expected.num_antennas = entry.desc.num_antennas[M_W-1:0];
        expected.inv_m        = entry.desc.inv_m;
        expected.inv_sigma2   = entry.desc.inv_sigma2;
        expected.weight       = WEIGHT_ONE;
        expected.sample_shift = entry.desc.sample_shift[3:0];
        expected.sy_base      = entry.desc.sy_base;
        expected.sy_pitch     = entry.desc.sy_pitch;
      end else if (ap < aps) begin
        expected.num_antennas = entry.records[ap].num_antennas[M_W-1:0];
        expected.inv_m        = entry.records[ap].inv_m;
        expected.inv_sigma2   = entry.records[ap].inv_sigma2;
        expected.weight       = entry.records[ap].weight;
        expected.sample_shift = entry.records[ap].sample_shift[3:0];
        expected.sy_base      = entry.records[ap].sy_base;
        expected.sy_pitch     = entry.records[ap].sy_pitch;
      end
      if (params.aps[ap] != expected) begin
        tb_fail($sformatf("context %0d job %0d AP %0d: %p, expected %p", index,
                          track[index].ptr.index, ap, params.aps[ap], expected));
      end
    end
    if (params.beta_base != ((aps == 0) ? '0 : entry.header[31:0])) begin
      tb_fail($sformatf("context %0d job %0d: β base %h", index, track[index].ptr.index,
                        params.beta_base));
    end
  endtask

  // Bank waits and releases
  logic [CONTEXTS-1:0] banks_held_q = '0;
  logic [CONTEXTS-1:0] bank_waited_q = '0;
  logic [CONTEXTS-1:0] set_wait_flag;
  status_e [CONTEXTS-1:0] seq_status;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_probe
    assign set_wait_flag[index] = u_job_ctrl.g_context[index].u_seq.seq_set_wait_q;
    assign seq_status[index]    = u_job_ctrl.g_context[index].u_seq.seq_status_q;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < CONTEXTS; index++) begin
        int other;
        other = 1 - index;
        if (fill_start[index]) begin
          check_params(index);
          if ((ctx_params[index].num_aps == 3) && !bank_waited_q[index] && banks_held[other]
              && (ctx_params[other].num_aps == 0)) begin
            three_beside_ordinary++;
          end
        end
        if (ctx_status[index].phase == PHASE_BANK_WAIT) begin
          bank_waits++;
          if (!bank_waited_q[index] && (ctx_params[index].num_aps == 0)
              && (ctx_params[other].num_aps == 4)) begin
            ordinary_behind_four++;
          end
          if (!bank_waited_q[index] && set_wait_flag[index]) begin
            bank_and_set_waits++;
          end
          bank_waited_q[index] <= 1'b1;
        end
        if (desc_req_valid && (desc_req_ctx == ctx_t'(index))) begin
          bank_waited_q[index] <= 1'b0;
        end
        if (banks_held_q[index] && !banks_held[index]) begin
          if (host_events.halt || u_job_ctrl.halt_request[index]
              || $past(u_job_ctrl.halt_request[index])) begin
            halt_releases++;
          end else begin
            releases[seq_status[index]]++;
          end
        end
      end
    end
    banks_held_q <= rst_n ? banks_held : '0;
  end

  // Run
  initial begin
    void'($value$plusargs("jobs=%d", jobs_wanted));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    abort_per_10000 = 20;
    error_per_10000 = 3;
    illegal_percent = 10;
    cpl_error_per_mille = 15;
    same_set_percent = 70;
    cell_free_percent = 0;
    table_error_percent = 30;
    stream_error_per_10000 = 0;
    cell_free_goals = $test$plusargs("cell_free_goals");
    void'($value$plusargs("cell_free_percent=%d", cell_free_percent));
    void'($value$plusargs("table_error_percent=%d", table_error_percent));
    void'($value$plusargs("stream_error_per_10000=%d", stream_error_per_10000));
    void'($value$plusargs("abort_per_10000=%d", abort_per_10000));
    void'($value$plusargs("error_per_10000=%d", error_per_10000));
    void'($value$plusargs("same_set_percent=%d", same_set_percent));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Traffic, then a clean end in which every queued job completes
    wait (submitted == jobs_wanted);
    breaking = 0;
    repeat (2000) @(posedge clk);
    fork
      begin
        wait ((host_status.ring_head == tail_q) && !host_status.busy && !host_status.halted
              && (host_status.cq_tail == cq_head_q));
      end
      begin
        repeat (200000) @(posedge clk);
        tb_fail("jobs left open at the end of the run");
      end
    join_any
    disable fork;
    repeat (20) @(posedge clk);

    for (int index = 0; index < CONTEXTS; index++) begin
      if (track[index].open) begin
        tb_fail($sformatf("context %0d job %0d never completed", index, track[index].ptr.index));
      end
    end
    if (completions + halted_jobs != submitted) begin
      tb_fail($sformatf("%0d descriptors, %0d completions and %0d jobs stopped by halts",
                        submitted, completions, halted_jobs));
    end
    if (overlaps == 0) tb_fail("no two jobs ran at once");
    if (set_waits == 0) tb_fail("no job waited for the other context's set");
    if (params_checked == 0) tb_fail("no job parameters checked");
    if (cell_free_goals) begin
      if (cell_free_ok == 0) tb_fail("no cell-free job completed");
      for (int kind = ERROR_APS_ABOVE_BANKS; kind < ERROR_KINDS; kind++) begin
        if (error_count[kind] == 0) begin
          desc_error_e error;
          error = desc_error_e'(kind);
          tb_fail($sformatf("no parameter error of kind %s", error.name()));
        end
      end
      if (table_bus_errors == 0) tb_fail("no error response on an AP table read");
      if (ordinary_behind_four == 0) tb_fail("no ordinary job waited behind a job of four APs");
      if (three_beside_ordinary == 0) tb_fail("no job of three APs ran beside an ordinary job");
      if (bank_and_set_waits == 0) tb_fail("no job waited for banks and its set at once");
      foreach (releases[status]) begin
        if ((releases[status] == 0) && (status != STATUS_PARAM_ERROR)) begin
          tb_fail($sformatf("no banks released by a job ending with status %0d", status));
        end
      end
      if (halt_releases == 0) tb_fail("no banks released at a halt");
      if (aps_reads == 0) tb_fail("CTX_JOB_APS never read with a cell-free job");
      if (bank_wait_reads == 0) tb_fail("CTX_STATUS never read in a bank wait");
    end

    $display("tb_job_ctrl: %0d jobs, %0d completions (ok %0d, param %0d, bus %0d, aborted %0d)",
             submitted, completions, status_count[STATUS_OK], status_count[STATUS_PARAM_ERROR],
             status_count[STATUS_BUS_ERROR], status_count[STATUS_ABORTED]);
    $display("tb_job_ctrl: %0d halts stopping %0d jobs, %0d of %0d cycles with two jobs, %0d with a set wait",
             halts, halted_jobs, overlaps, cycle, set_waits);
    $display("tb_job_ctrl: %0d cell-free jobs ok, %0d parameter sets checked, %0d frame pushes",
             cell_free_ok, params_checked, frame_pushes);
    $display("tb_job_ctrl: %0d bank-wait cycles, %0d ordinary behind four APs, %0d of three APs beside an ordinary job, %0d bank and set waits",
             bank_waits, ordinary_behind_four, three_beside_ordinary, bank_and_set_waits);
    $display("tb_job_ctrl: %0d reads of CTX_JOB_APS with a cell-free job, %0d of CTX_STATUS in a bank wait",
             aps_reads, bank_wait_reads);
    $display("tb_job_ctrl: %0d AP table bus errors, releases ok %0d bus %0d aborted %0d stream %0d halt %0d",
             table_bus_errors, releases[STATUS_OK], releases[STATUS_BUS_ERROR],
             releases[STATUS_ABORTED], releases[STATUS_STREAM_ERROR], halt_releases);
    for (int kind = ERROR_APS_ABOVE_BANKS; kind < ERROR_KINDS; kind++) begin
      desc_error_e error;
      error = desc_error_e'(kind);
      $display("tb_job_ctrl: parameter error %s: %0d", error.name(), error_count[kind]);
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
