// AXI4 memory slave model with random stalls, reordering and injected errors
//
// Parameters: ADDR_W, DATA_W, ID_W, WBUF_DEPTH (write beats held ahead of
// their address), MAX_BEATS (longest burst accepted without an error).
// Knobs (plain variables, set by hierarchy or set_stalls/set_latency):
//   ar_stall_pct, r_stall_pct, aw_stall_pct, w_stall_pct, b_stall_pct,
//   rd_lat_min, rd_lat_max, wr_lat_min, wr_lat_max, interleave, reorder,
//   write_on_error, rd_hold and b_hold (bit per ID: no read data or write
//   response of that ID starts), offer_in_reset (every ready and the R and B
//   valids stay high while rst_n is low), ready_toggle (ARREADY, AWREADY and
//   WREADY high every other cycle, in place of the random stalls),
//   completion_id (write ID of completion entries, which turns on the check
//   of addresses after an error response), rd_beats_limit (read beats
//   outstanding per ID), rd_bursts_limit and wr_bursts_limit (bursts
//   outstanding, a write until its response). A limit of 0 is not checked.
// Job context of each address and response (arctx, awctx, rctx, bctx), from
//   the master when it runs two jobs at once; the check of addresses after an
//   error response then holds for each context on its own.
// Backdoor: load_hex(file), write_beat, read_beat, write_word, read_word,
//   has_beat, clear_memory.
// Errors: add_read_error_range, add_write_error_range (lo, hi, resp),
//   fail_read_burst, fail_write_burst (id or -1, bursts to skip, resp),
//   clear_errors.
// Counters: rd_bursts[id], rd_beats[id], wr_bursts[id], wr_beats[id],
//   rd_errors, wr_errors, clear_counters; write log wr_log (one per burst);
//   failures (checks of its own that failed).
module dmn_axi_mem #(
  parameter int unsigned ADDR_W = 32,
  parameter int unsigned DATA_W = 128,
  parameter int unsigned ID_W = 2,
  parameter int unsigned WBUF_DEPTH = 32,
  parameter int unsigned MAX_BEATS = 256
) (
  input  logic                clk,
  input  logic                rst_n,

  input  logic [ID_W-1:0]     awid,
  input  logic [ADDR_W-1:0]   awaddr,
  input  logic [7:0]          awlen,
  input  logic [2:0]          awsize,
  input  logic [1:0]          awburst,
  input  logic                awvalid,
  output logic                awready,

  input  logic [DATA_W-1:0]   wdata,
  input  logic [DATA_W/8-1:0] wstrb,
  input  logic                wlast,
  input  logic                wvalid,
  output logic                wready,

  output logic [ID_W-1:0]     bid,
  output logic [1:0]          bresp,
  output logic                bvalid,
  input  logic                bready,

  input  logic [ID_W-1:0]     arid,
  input  logic [ADDR_W-1:0]   araddr,
  input  logic [7:0]          arlen,
  input  logic [2:0]          arsize,
  input  logic [1:0]          arburst,
  input  logic                arvalid,
  output logic                arready,

  output logic [ID_W-1:0]     rid,
  output logic [DATA_W-1:0]   rdata,
  output logic [1:0]          rresp,
  output logic                rlast,
  output logic                rvalid,
  input  logic                rready,

  input  logic                arctx = 1'b0,
  input  logic                awctx = 1'b0,
  input  logic                rctx = 1'b0,
  input  logic                bctx = 1'b0
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BYTES);
  localparam int unsigned NUM_ID = 1 << ID_W;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
    int              len;
    int              beat;
    logic [1:0]      resp;
    longint          ready_cycle;
  } burst_t;

  typedef struct {
    data_t               data;
    logic [BYTES-1:0]    strb;
    logic                last;
  } wbeat_t;

  typedef struct {
    addr_t      lo;
    addr_t      hi;
    logic [1:0] resp;
  } range_t;

  typedef struct {
    int         id;
    int         skip;
    logic [1:0] resp;
  } inject_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
    int              len;
    logic [1:0]      resp;
    longint          cycle;
  } wlog_t;

  // Knobs
  int unsigned ar_stall_pct = 0;
  int unsigned r_stall_pct = 0;
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned b_stall_pct = 0;
  int unsigned rd_lat_min = 2;
  int unsigned rd_lat_max = 2;
  int unsigned wr_lat_min = 1;
  int unsigned wr_lat_max = 1;
  bit          interleave = 0;
  bit          reorder = 0;
  bit          write_on_error = 0;
  logic [NUM_ID-1:0] rd_hold = '0;
  logic [NUM_ID-1:0] b_hold = '0;
  bit          offer_in_reset = 0;
  bit          ready_toggle = 0;
  int          completion_id = -1;
  int unsigned rd_beats_limit = 0;
  int unsigned rd_bursts_limit = 0;
  int unsigned wr_bursts_limit = 0;

  // Storage, one entry a beat
  data_t mem[addr_t];

  // Counters and log
  longint unsigned rd_bursts[NUM_ID];
  longint unsigned rd_beats[NUM_ID];
  longint unsigned wr_bursts[NUM_ID];
  longint unsigned wr_beats[NUM_ID];
  longint unsigned rd_errors;
  longint unsigned wr_errors;
  int unsigned     failures = 0;
  wlog_t           wr_log[$];

  // Error plans
  range_t  rd_ranges[$];
  range_t  wr_ranges[$];
  inject_t rd_injects[$];
  inject_t wr_injects[$];

  // Transfer state
  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  wbeat_t wbuf[$];
  int     r_sel;
  int     r_lock;
  int     b_sel;
  longint cycle;

  // Backdoor
  function automatic addr_t beat_index(addr_t addr);
    return addr >> BEAT_SHIFT;
  endfunction

  function automatic void write_beat(addr_t addr, data_t data);
    mem[beat_index(addr)] = data;
  endfunction

  function automatic data_t read_beat(addr_t addr);
    if (mem.exists(beat_index(addr))) begin
      return mem[beat_index(addr)];
    end
    return '0;
  endfunction

  function automatic bit has_beat(addr_t addr);
    return mem.exists(beat_index(addr)) ? 1'b1 : 1'b0;
  endfunction

  function automatic void write_word(addr_t addr, logic [31:0] value);
    data_t beat;
    int lane;
    beat = read_beat(addr);
    lane = (addr % BYTES) / 4;
    beat[lane*32 +: 32] = value;
    write_beat(addr, beat);
  endfunction

  function automatic logic [31:0] read_word(addr_t addr);
    data_t beat;
    int lane;
    beat = read_beat(addr);
    lane = (addr % BYTES) / 4;
    return beat[lane*32 +: 32];
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  // Lines of "<addr hex> <beat hex>"; returns the number of beats read
  function automatic int load_hex(string path);
    int fd;
    int count;
    int got;
    addr_t addr;
    data_t data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      failures++;
      $error("dmn_axi_mem: cannot open %s", path);
      return -1;
    end
    count = 0;
    while (!$feof(fd)) begin
      got = $fscanf(fd, "%h %h\n", addr, data);
      if (got == 2) begin
        write_beat(addr, data);
        count++;
      end else if (got > 0 || !$feof(fd)) begin
        failures++;
        $error("dmn_axi_mem: bad line in %s after %0d beats", path, count);
        break;
      end
    end
    $fclose(fd);
    return count;
  endfunction

  // Knob setters
  function automatic void set_stalls(int unsigned ar, int unsigned r, int unsigned aw,
                                     int unsigned w, int unsigned b);
    ar_stall_pct = ar;
    r_stall_pct = r;
    aw_stall_pct = aw;
    w_stall_pct = w;
    b_stall_pct = b;
  endfunction

  function automatic void set_latency(int unsigned rd_min, int unsigned rd_max,
                                      int unsigned wr_min, int unsigned wr_max);
    rd_lat_min = rd_min;
    rd_lat_max = (rd_max < rd_min) ? rd_min : rd_max;
    wr_lat_min = wr_min;
    wr_lat_max = (wr_max < wr_min) ? wr_min : wr_max;
  endfunction

  // Error plans
  function automatic void add_read_error_range(addr_t lo, addr_t hi, logic [1:0] resp);
    range_t entry;
    entry.lo = lo;
    entry.hi = hi;
    entry.resp = resp;
    rd_ranges.push_back(entry);
  endfunction

  function automatic void add_write_error_range(addr_t lo, addr_t hi, logic [1:0] resp);
    range_t entry;
    entry.lo = lo;
    entry.hi = hi;
    entry.resp = resp;
    wr_ranges.push_back(entry);
  endfunction

  // The burst after `skip` matching bursts fails; id -1 matches every ID
  function automatic void fail_read_burst(int id, int skip, logic [1:0] resp);
    inject_t entry;
    entry.id = id;
    entry.skip = skip;
    entry.resp = resp;
    rd_injects.push_back(entry);
  endfunction

  function automatic void fail_write_burst(int id, int skip, logic [1:0] resp);
    inject_t entry;
    entry.id = id;
    entry.skip = skip;
    entry.resp = resp;
    wr_injects.push_back(entry);
  endfunction

  function automatic void clear_errors();
    rd_ranges.delete();
    wr_ranges.delete();
    rd_injects.delete();
    wr_injects.delete();
  endfunction

  function automatic void clear_counters();
    for (int i = 0; i < NUM_ID; i++) begin
      rd_bursts[i] = 0;
      rd_beats[i] = 0;
      wr_bursts[i] = 0;
      wr_beats[i] = 0;
    end
    rd_errors = 0;
    wr_errors = 0;
    wr_log.delete();
  endfunction

  function automatic int pending_reads();
    return rd_q.size();
  endfunction

  function automatic int pending_writes();
    return aw_q.size() + b_q.size() + wbuf.size();
  endfunction

  // Helpers
  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99, 0) < pct) ? 1'b1 : 1'b0;
  endfunction

  function automatic longint pick_latency(int unsigned lo, int unsigned hi);
    return longint'(lo + $urandom_range(hi - lo, 0));
  endfunction

  function automatic logic [1:0] range_resp(ref range_t ranges[$], input addr_t addr, input int len);
    addr_t last;
    last = addr + addr_t'(len * BYTES - 1);
    foreach (ranges[i]) begin
      if (addr <= ranges[i].hi && last >= ranges[i].lo) begin
        return ranges[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function automatic logic [1:0] inject_resp(ref inject_t plans[$], input int id);
    logic [1:0] resp;
    resp = 2'b00;
    for (int i = 0; i < plans.size(); i++) begin
      if (plans[i].id < 0 || plans[i].id == id) begin
        if (plans[i].skip == 0) begin
          if (resp == 2'b00) begin
            resp = plans[i].resp;
          end
          plans.delete(i);
          i--;
        end else begin
          plans[i].skip--;
        end
      end
    end
    return resp;
  endfunction

  function automatic void check_request(string channel, logic [ID_W-1:0] id, addr_t addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    addr_t last;
    last = addr + addr_t'((int'(len) + 1) * BYTES - 1);
    if (size != 3'(BEAT_SHIFT)) begin
      failures++;
      $error("dmn_axi_mem: %s id %0d addr %h: unsupported size %0d", channel, id, addr, size);
    end
    if (burst != BURST_INCR) begin
      failures++;
      $error("dmn_axi_mem: %s id %0d addr %h: unsupported burst type %0d", channel, id, addr,
             burst);
    end
    if (addr % BYTES != 0) begin
      failures++;
      $error("dmn_axi_mem: %s id %0d addr %h: unaligned address", channel, id, addr);
    end
    if ((addr >> 12) != (last >> 12)) begin
      failures++;
      $error("dmn_axi_mem: %s id %0d addr %h len %0d crosses a 4 KB boundary", channel, id,
             addr, len);
    end
    if (int'(len) + 1 > MAX_BEATS) begin
      failures++;
      $error("dmn_axi_mem: %s id %0d addr %h: %0d beats exceed %0d", channel, id, addr,
             int'(len) + 1, MAX_BEATS);
    end
  endfunction

  // Oldest burst of each ID that is due; returns a random one or -1
  function automatic int choose(ref burst_t q[$], input bit any_order,
                                input logic [NUM_ID-1:0] held = '0);
    int candidates[$];
    bit seen[NUM_ID];
    for (int i = 0; i < NUM_ID; i++) begin
      seen[i] = 1'b0;
    end
    foreach (q[i]) begin
      if (!seen[q[i].id]) begin
        seen[q[i].id] = 1'b1;
        if (q[i].ready_cycle <= cycle && !held[q[i].id]) begin
          candidates.push_back(i);
        end
      end
      if (!any_order) begin
        break;
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  // Read channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q.delete();
      r_sel = -1;
      r_lock = -1;
      arready <= offer_in_reset;
      rvalid <= offer_in_reset;
      rid <= '0;
      rdata <= offer_in_reset ? '1 : '0;
      rresp <= '0;
      rlast <= offer_in_reset;
    end else begin
      burst_t req;
      data_t beat_data;

      // Address accepted
      if (arvalid && arready) begin
        check_request("AR", arid, araddr, arlen, arsize, arburst);
        req.id = arid;
        req.addr = araddr;
        req.len = int'(arlen) + 1;
        req.beat = 0;
        req.resp = range_resp(rd_ranges, araddr, req.len);
        begin
          logic [1:0] planned;
          planned = inject_resp(rd_injects, int'(arid));
          if (req.resp == 2'b00) begin
            req.resp = planned;
          end
        end
        req.ready_cycle = cycle + pick_latency(rd_lat_min, rd_lat_max);
        rd_q.push_back(req);
        rd_bursts[arid]++;
      end

      // Data beat accepted; a beat offered in reset has no burst behind it
      if (rvalid && rready && r_sel >= 0) begin
        rd_beats[rd_q[r_sel].id]++;
        if (rd_q[r_sel].resp != 2'b00) begin
          rd_errors++;
        end
        rd_q[r_sel].beat++;
        if (rd_q[r_sel].beat == rd_q[r_sel].len) begin
          rd_q.delete(r_sel);
          r_lock = -1;
        end else if (!interleave) begin
          r_lock = r_sel;
        end
        r_sel = -1;
      end

      // Next beat
      if (r_sel < 0) begin
        if (r_lock >= 0) begin
          r_sel = r_lock;
        end else begin
          r_sel = choose(rd_q, reorder, rd_hold);
        end
        if (r_sel >= 0 && chance(r_stall_pct)) begin
          r_sel = -1;
        end
        if (r_sel >= 0) begin
          beat_data = read_beat(rd_q[r_sel].addr + addr_t'(rd_q[r_sel].beat * BYTES));
          rvalid <= 1'b1;
          rid <= rd_q[r_sel].id;
          rresp <= rd_q[r_sel].resp;
          rdata <= (rd_q[r_sel].resp == 2'b00) ? beat_data : '0;
          rlast <= (rd_q[r_sel].beat == rd_q[r_sel].len - 1);
        end else begin
          rvalid <= 1'b0;
        end
      end

      arready <= ready_toggle ? ready_phase : !chance(ar_stall_pct);
    end
  end

  // Write channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      b_q.delete();
      wbuf.delete();
      b_sel = -1;
      awready <= offer_in_reset;
      wready <= offer_in_reset;
      bvalid <= offer_in_reset;
      bid <= '0;
      bresp <= '0;
    end else begin
      burst_t req;
      wbeat_t beat;
      wlog_t entry;

      if (awvalid && awready) begin
        check_request("AW", awid, awaddr, awlen, awsize, awburst);
        req.id = awid;
        req.addr = awaddr;
        req.len = int'(awlen) + 1;
        req.beat = 0;
        req.resp = range_resp(wr_ranges, awaddr, req.len);
        begin
          logic [1:0] planned;
          planned = inject_resp(wr_injects, int'(awid));
          if (req.resp == 2'b00) begin
            req.resp = planned;
          end
        end
        req.ready_cycle = 0;
        aw_q.push_back(req);
        wr_bursts[awid]++;
      end

      if (wvalid && wready) begin
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        wbuf.push_back(beat);
      end

      // Match data with addresses in order
      while (aw_q.size() > 0 && wbuf.size() > 0) begin
        addr_t addr;
        data_t merged;
        beat = wbuf.pop_front();
        addr = aw_q[0].addr + addr_t'(aw_q[0].beat * BYTES);
        if (beat.last != (aw_q[0].beat == aw_q[0].len - 1)) begin
          failures++;
          $error("dmn_axi_mem: WLAST %0d on beat %0d of a %0d-beat burst (id %0d addr %h)",
                 beat.last, aw_q[0].beat, aw_q[0].len, aw_q[0].id, aw_q[0].addr);
        end
        if (aw_q[0].resp == 2'b00 || write_on_error) begin
          merged = read_beat(addr);
          for (int i = 0; i < BYTES; i++) begin
            if (beat.strb[i]) begin
              merged[i*8 +: 8] = beat.data[i*8 +: 8];
            end
          end
          write_beat(addr, merged);
        end
        wr_beats[aw_q[0].id]++;
        aw_q[0].beat++;
        if (aw_q[0].beat == aw_q[0].len) begin
          req = aw_q.pop_front();
          req.ready_cycle = cycle + pick_latency(wr_lat_min, wr_lat_max);
          b_q.push_back(req);
          entry.id = req.id;
          entry.addr = req.addr;
          entry.len = req.len;
          entry.resp = req.resp;
          entry.cycle = cycle;
          wr_log.push_back(entry);
        end
      end

      // Response accepted
      if (bvalid && bready && b_sel >= 0) begin
        if (b_q[b_sel].resp != 2'b00) begin
          wr_errors++;
        end
        b_q.delete(b_sel);
        b_sel = -1;
      end

      if (b_sel < 0) begin
        b_sel = choose(b_q, reorder, b_hold);
        if (b_sel >= 0 && chance(b_stall_pct)) begin
          b_sel = -1;
        end
        if (b_sel >= 0) begin
          bvalid <= 1'b1;
          bid <= b_q[b_sel].id;
          bresp <= b_q[b_sel].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      awready <= ready_toggle ? ready_phase : !chance(aw_stall_pct);
      wready <= (wbuf.size() < WBUF_DEPTH - 1) &&
                (ready_toggle ? ready_phase : !chance(w_stall_pct));
    end
  end

  // Cycle count and handshake rules
  logic [ID_W-1:0]   ar_id_held;
  addr_t             ar_addr_held;
  logic [7:0]        ar_len_held;
  logic [2:0]        ar_size_held;
  logic [1:0]        ar_burst_held;
  logic              ar_waiting;
  logic [ID_W-1:0]   aw_id_held;
  addr_t             aw_addr_held;
  logic [7:0]        aw_len_held;
  logic [2:0]        aw_size_held;
  logic [1:0]        aw_burst_held;
  logic              aw_waiting;
  data_t             w_data_held;
  logic [BYTES-1:0]  w_strb_held;
  logic              w_last_held;
  logic              w_waiting;
  bit                ready_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
      w_waiting <= 1'b0;
      ready_phase <= 1'b1;
    end else begin
      cycle <= cycle + 1;
      ready_phase <= !ready_phase;
      if (ar_waiting && (!arvalid || arid != ar_id_held || araddr != ar_addr_held ||
                         arlen != ar_len_held || arsize != ar_size_held ||
                         arburst != ar_burst_held)) begin
        failures++;
        $error("dmn_axi_mem: AR changed or dropped before ARREADY");
      end
      if (aw_waiting && (!awvalid || awid != aw_id_held || awaddr != aw_addr_held ||
                         awlen != aw_len_held || awsize != aw_size_held ||
                         awburst != aw_burst_held)) begin
        failures++;
        $error("dmn_axi_mem: AW changed or dropped before AWREADY");
      end
      if (w_waiting && (!wvalid || wdata != w_data_held || wstrb != w_strb_held ||
                        wlast != w_last_held)) begin
        failures++;
        $error("dmn_axi_mem: W changed or dropped before WREADY");
      end
      ar_waiting <= arvalid && !arready;
      ar_id_held <= arid;
      ar_addr_held <= araddr;
      ar_len_held <= arlen;
      ar_size_held <= arsize;
      ar_burst_held <= arburst;
      aw_waiting <= awvalid && !awready;
      aw_id_held <= awid;
      aw_addr_held <= awaddr;
      aw_len_held <= awlen;
      aw_size_held <= awsize;
      aw_burst_held <= awburst;
      w_waiting <= wvalid && !wready;
      w_data_held <= wdata;
      w_strb_held <= wstrb;
      w_last_held <= wlast;
    end
  end

  // Addresses after an error response. The first SLVERR or DECERR of a job
  // opens a window for the job's context: one new AR and one new AW of that
  // context may still appear in the next cycle, later only the job's
  // completion write, and that only once every transfer the context started
  // has completed. The completion's write response closes the window. A
  // failed completion write halts the block, so it opens the window of every
  // context, and that stays open until the testbench calls host_resumed().
  localparam int unsigned NUM_CTX = 2;

  bit          err_open[NUM_CTX];
  bit          err_halt[NUM_CTX];
  bit          err_completion_issued[NUM_CTX];
  longint      err_cycle[NUM_CTX];
  longint      ar_taken[NUM_CTX];
  longint      aw_taken[NUM_CTX];
  longint      r_bursts_done[NUM_CTX];
  longint      w_bursts_done[NUM_CTX];
  longint      b_taken[NUM_CTX];
  bit          w_in_burst;
  bit          w_ctx_queue[$];
  bit          w_done_ctx;
  int          w_lead;
  longint      ar_last_taken;
  longint      aw_last_taken;
  longint      rd_open_beats[NUM_ID];
  longint      ar_all;
  longint      aw_all;
  longint      r_all;
  longint      b_all;
  int unsigned err_windows = 0;
  int unsigned err_next_ar = 0;
  int unsigned err_next_aw = 0;
  int unsigned err_completions = 0;
  longint      ar_gap_min = -1;
  longint      aw_gap_min = -1;

  function automatic void host_resumed();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (err_open[ctx] && err_halt[ctx]) begin
        err_open[ctx] = 1'b0;
        err_halt[ctx] = 1'b0;
      end
    end
  endfunction

  // Closest issue of two addresses on one channel
  function automatic void note_issue(ref longint last_taken, ref longint gap_min);
    if (last_taken >= 0 && (gap_min < 0 || cycle - last_taken < gap_min)) begin
      gap_min = cycle - last_taken;
    end
    last_taken = cycle;
  endfunction

  function automatic void open_window(int ctx, bit halt);
    if (!err_open[ctx]) begin
      err_open[ctx] = 1'b1;
      err_halt[ctx] = halt;
      err_completion_issued[ctx] = 1'b0;
      err_cycle[ctx] = cycle;
    end
  endfunction

  function automatic void error_window_fail(int ctx, string message);
    failures++;
    $error("dmn_axi_mem: cycle %0d, %0d cycles after the error response of cycle %0d (context %0d): %s",
           cycle, cycle - err_cycle[ctx], err_cycle[ctx], ctx, message);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        err_open[ctx] = 1'b0;
        err_halt[ctx] = 1'b0;
        err_completion_issued[ctx] = 1'b0;
        ar_taken[ctx] = 0;
        aw_taken[ctx] = 0;
        r_bursts_done[ctx] = 0;
        w_bursts_done[ctx] = 0;
        b_taken[ctx] = 0;
      end
      w_in_burst = 1'b0;
      w_ctx_queue.delete();
      w_lead = 0;
      ar_all = 0;
      aw_all = 0;
      r_all = 0;
      b_all = 0;
      ar_last_taken = -1;
      aw_last_taken = -1;
      for (int i = 0; i < NUM_ID; i++) begin
        rd_open_beats[i] = 0;
      end
    end else begin
      bit ar_new;
      bit aw_new;
      bit completion_response;
      int ar_ctx;
      int aw_ctx;
      int r_ctx;
      int b_ctx;
      bit w_open[NUM_CTX];
      ar_new = arvalid && !ar_waiting;
      aw_new = awvalid && !aw_waiting;
      completion_response = bvalid && bready && int'(bid) == completion_id;
      ar_ctx = int'(arctx);
      aw_ctx = int'(awctx);
      r_ctx = int'(rctx);
      b_ctx = int'(bctx);
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        w_open[ctx] = w_in_burst && w_ctx_queue.size() > 0 && int'(w_ctx_queue[0]) == ctx;
      end

      // Addresses that appear while their context's window is open
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (err_open[ctx]) begin
          if (cycle == err_cycle[ctx] + 1) begin
            err_next_ar += ar_new && ar_ctx == ctx;
            err_next_aw += aw_new && aw_ctx == ctx;
          end else begin
            if (ar_new && ar_ctx == ctx) begin
              error_window_fail(ctx, $sformatf("new AR id %0d addr %h", arid, araddr));
            end
            if (aw_new && aw_ctx == ctx && (err_halt[ctx] || int'(awid) != completion_id)) begin
              error_window_fail(ctx, $sformatf("new AW id %0d addr %h", awid, awaddr));
            end
          end
          if (aw_new && aw_ctx == ctx && !err_halt[ctx] && int'(awid) == completion_id) begin
            if (err_completion_issued[ctx]) begin
              error_window_fail(ctx, $sformatf("second completion write, addr %h", awaddr));
            end
            if (ar_taken[ctx] != r_bursts_done[ctx] || aw_taken[ctx] != b_taken[ctx]
                || w_open[ctx] || w_lead > 1) begin
              error_window_fail(ctx, $sformatf(
                  "completion write with %0d reads and %0d writes still open",
                  ar_taken[ctx] - r_bursts_done[ctx], aw_taken[ctx] - b_taken[ctx]));
            end
            err_completion_issued[ctx] = 1'b1;
            err_completions++;
          end
        end
      end

      // Bursts taken and completed. Write data follows the addresses in
      // order, so each data burst takes the context of the oldest address
      // whose data has not yet ended.
      if (arvalid && arready) begin
        note_issue(ar_last_taken, ar_gap_min);
        ar_taken[ar_ctx]++;
        ar_all++;
        rd_open_beats[arid] += longint'(arlen) + 1;
        if (rd_beats_limit > 0 && rd_open_beats[arid] > longint'(rd_beats_limit)) begin
          failures++;
          $error("dmn_axi_mem: %0d read beats outstanding on ID %0d, limit %0d",
                 rd_open_beats[arid], arid, rd_beats_limit);
        end
        if (rd_bursts_limit > 0 && ar_all - r_all > longint'(rd_bursts_limit)) begin
          failures++;
          $error("dmn_axi_mem: %0d read bursts outstanding, limit %0d",
                 ar_all - r_all, rd_bursts_limit);
        end
      end
      if (awvalid && awready) begin
        note_issue(aw_last_taken, aw_gap_min);
        aw_taken[aw_ctx]++;
        aw_all++;
        if (w_lead > 0) begin
          w_lead--;
          w_bursts_done[aw_ctx]++;
        end else begin
          w_ctx_queue.push_back(awctx);
        end
        if (wr_bursts_limit > 0 && aw_all - b_all > longint'(wr_bursts_limit)) begin
          failures++;
          $error("dmn_axi_mem: %0d write bursts outstanding, limit %0d", aw_all - b_all,
                 wr_bursts_limit);
        end
      end
      if (rvalid && rready) begin
        rd_open_beats[rid]--;
        if (rlast) begin
          r_bursts_done[r_ctx]++;
          r_all++;
        end
      end
      if (wvalid && wready) begin
        w_in_burst = !wlast;
        if (wlast) begin
          // Data that leads its address counts once the address arrives
          // Pop first: Verilator evaluates the index of an increment twice
          if (w_ctx_queue.size() > 0) begin
            w_done_ctx = w_ctx_queue.pop_front();
            w_bursts_done[int'(w_done_ctx)]++;
          end else begin
            w_lead++;
          end
        end
      end
      if (bvalid && bready) begin
        b_taken[b_ctx]++;
        b_all++;
      end

      // End of the job, or a halt when the completion write fails
      if (completion_id >= 0) begin
        if (completion_response && err_open[b_ctx] && !err_halt[b_ctx]) begin
          err_open[b_ctx] = 1'b0;
          if (ar_taken[b_ctx] != r_bursts_done[b_ctx] || aw_taken[b_ctx] != b_taken[b_ctx]
              || w_open[b_ctx] || w_bursts_done[b_ctx] != aw_taken[b_ctx]) begin
            error_window_fail(b_ctx, "transfers still open at the completion's response");
          end
        end
        if (completion_response && bresp[1]) begin
          for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
            open_window(ctx, 1'b1);
          end
          err_windows++;
        end else begin
          if (rvalid && rready && rresp[1] && !err_open[r_ctx]) begin
            open_window(r_ctx, 1'b0);
            err_windows++;
          end
          if (bvalid && bready && bresp[1] && !err_open[b_ctx]) begin
            open_window(b_ctx, 1'b0);
            err_windows++;
          end
        end
      end
    end
  end

  final begin
    if (completion_id >= 0) begin
      $display("MEASURE axi_error_windows windows=%0d ar_next=%0d aw_next=%0d completions=%0d",
               err_windows, err_next_ar, err_next_aw, err_completions);
      $display("MEASURE axi_issue_gap ar_min=%0d aw_min=%0d", ar_gap_min, aw_gap_min);
    end
  end

  initial begin
    clear_counters();
  end

endmodule
