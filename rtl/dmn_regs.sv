// APB4 register file
//
// Every access completes in its access phase with no wait states. The setup
// phase only captures the request, so that no bus input reaches the decode.
// Read data, writes, PSLVERR and the pulses to the job controller are then
// decided in the access phase from the captured request. The pulses are
// registered, so the job controller sees a register write one cycle after it
// completes.
module dmn_regs
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  input  logic [31:0]           apb_pwdata,
  input  logic [3:0]            apb_pstrb,
  input  logic [2:0]            apb_pprot,
  output logic [31:0]           apb_prdata,
  output logic                  apb_pready,
  output logic                  apb_pslverr,
  input  logic                  build_sample,
  output host_cfg_t             host_cfg,
  output logic                  ring_reset,
  output logic                  cq_reset,
  output logic                  abort_valid,
  output ring_ptr_t             abort_ptr,
  output logic                  halt_clear,
  input  logic                  enable_clear,
  input  host_status_t          host_status,
  input  host_events_t          host_events,
  input  job_params_t           job_params,
  input  ctx_status_t [CONTEXTS-1:0] ctx_status,
  input  job_params_t [CONTEXTS-1:0] ctx_params,
  input  sig_set_t              sig_set,
  output logic                  irq
);

  localparam int unsigned ERROR_W = 5;
  localparam int unsigned FLAGS_W = 4;
  localparam int unsigned INT_W = 2;
  localparam int unsigned ERROR_HALT = 0;
  localparam int unsigned ERROR_BUS = 1;
  localparam int unsigned ERROR_PARAM = 2;
  localparam int unsigned ERROR_ABORT = 3;
  localparam int unsigned ERROR_STREAM = 4;
  localparam int unsigned INT_DONE = 0;
  localparam int unsigned INT_ERROR = 1;
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_STREAM_ENABLE = 1;
  localparam int unsigned ABORT_REQUEST = 31;
  localparam int unsigned RING_BASE_LSB = 6;
  localparam int unsigned CQ_BASE_LSB = 4;

  typedef enum logic [1:0] {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_CONFIG,
    ACCESS_NONE
  } access_e;

  // Register state
  logic                      regs_enable_q;
  logic                      regs_stream_enable_q;
  logic [ERROR_W-1:0]        regs_error_q;
  logic [FLAGS_W-1:0]        regs_flags_q;
  logic [INT_W-1:0]          regs_int_status_q;
  logic [INT_W-1:0]          regs_int_enable_q;
  logic [31:RING_BASE_LSB]   regs_ring_base_q;
  logic [RING_IDX_W-1:0]     regs_ring_size_q;
  ring_ptr_t                 regs_ring_tail_q;
  logic [31:CQ_BASE_LSB]     regs_cq_base_q;
  logic [RING_IDX_W-1:0]     regs_cq_size_q;
  ring_ptr_t                 regs_cq_head_q;

  // APB request, captured in the setup phase
  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] word_addr;
    logic [31:0]           wdata;
    logic [3:0]            strb;
  } apb_request_t;

  apb_request_t              apb_request_q;
  logic                      apb_capture;

  // APB phases
  logic                      apb_access;
  logic                      apb_write_ok;
  logic [APB_ADDR_W-1:0]     apb_word_addr;
  logic [31:0]               apb_byte_mask;
  logic                      apb_strb_full;
  access_e                   apb_access_kind;
  logic                      apb_error;
  logic [31:0]               regs_read_data;
  logic                      regs_ready_q;

  // A transfer set up before PREADY first rises is captured again in every
  // cycle until its access phase can complete, like one in its setup phase
  assign apb_capture = apb_psel && (!apb_penable || !regs_ready_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_request_q <= '0;
    end else if (apb_capture) begin
      apb_request_q.write     <= apb_pwrite;
      apb_request_q.word_addr <= {apb_paddr[APB_ADDR_W-1:2], 2'b00};
      apb_request_q.wdata     <= apb_pwdata;
      apb_request_q.strb      <= apb_pstrb;
    end
  end

  assign apb_word_addr = apb_request_q.word_addr;
  assign apb_access    = apb_psel && apb_penable && regs_ready_q;
  assign apb_strb_full = &apb_request_q.strb;

  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) begin
      apb_byte_mask[8*lane+:8] = {8{apb_request_q.strb[lane]}};
    end
  end

  // Context banks: every word of a bank is mapped, also in a build with
  // fewer contexts
  localparam logic [APB_ADDR_W-1:6] CTX_BANK_FIRST = REG_CTX_BANK[APB_ADDR_W-1:6];
  localparam int unsigned CTX_BANKS = CONTEXTS_MAX;

  logic       in_ctx_bank;
  logic [5:0] ctx_offset;
  int unsigned bank_index;

  assign in_ctx_bank = (apb_word_addr[APB_ADDR_W-1:6] >= CTX_BANK_FIRST)
                    && (apb_word_addr[APB_ADDR_W-1:6] < CTX_BANK_FIRST + (APB_ADDR_W-6)'(CTX_BANKS));
  assign ctx_offset  = apb_word_addr[5:0];
  assign bank_index   = 32'(apb_word_addr[APB_ADDR_W-1:6] - CTX_BANK_FIRST);

  // Address decode
  always_comb begin
    unique case (apb_word_addr)
      REG_CTRL, REG_ABORT, REG_ERROR, REG_FLAGS, REG_INT_STATUS, REG_INT_ENABLE,
      REG_RING_TAIL, REG_CQ_HEAD:
      apb_access_kind = ACCESS_RW;
      REG_RING_BASE, REG_RING_SIZE, REG_CQ_BASE, REG_CQ_SIZE: apb_access_kind = ACCESS_CONFIG;
      REG_ID, REG_BUILD, REG_STATUS, REG_RING_HEAD, REG_CQ_TAIL, REG_SIG_TAG, REG_SIG_BASE,
      REG_SIG_SHAPE, REG_JOB_TAG, REG_JOB_INDEX, REG_JOB_SHAPE, REG_JOB_ANTENNAS,
      REG_JOB_INV_SIGMA2, REG_JOB_EXIT_LO, REG_JOB_EXIT_HI, REG_JOB_DECIDE_LO,
      REG_JOB_DECIDE_HI, REG_JOB_SIGS, REG_LAST_CYCLES, REG_LAST_UPDATES, REG_LAST_SWEEPS:
      apb_access_kind = ACCESS_RO;
      default: apb_access_kind = in_ctx_bank ? ACCESS_RO : ACCESS_NONE;
    endcase
  end

  // Refused accesses
  always_comb begin
    apb_error = 1'b0;
    unique case (apb_access_kind)
      ACCESS_NONE: apb_error = 1'b1;
      ACCESS_RO: apb_error = apb_request_q.write;
      ACCESS_CONFIG: apb_error = apb_request_q.write && (regs_enable_q || host_status.busy);
      ACCESS_RW:
      apb_error = apb_request_q.write && (apb_word_addr == REG_ABORT) && !apb_strb_full;
      default: apb_error = 1'b1;
    endcase
  end

  assign apb_write_ok = apb_access && apb_request_q.write && !apb_error;

  assign apb_pready  = regs_ready_q;
  assign apb_pslverr = apb_access && apb_error;
  assign apb_prdata  = regs_read_data;

  // PREADY stays low until the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ready_q <= 1'b0;
    end else begin
      regs_ready_q <= 1'b1;
    end
  end

  // Write strobes per register
  logic write_ctrl;
  logic write_abort;
  logic write_error;
  logic write_flags;
  logic write_int_status;
  logic write_int_enable;
  logic write_ring_base;
  logic write_ring_size;
  logic write_ring_tail;
  logic write_cq_base;
  logic write_cq_size;
  logic write_cq_head;

  assign write_ctrl       = apb_write_ok && (apb_word_addr == REG_CTRL);
  assign write_abort      = apb_write_ok && (apb_word_addr == REG_ABORT);
  assign write_error      = apb_write_ok && (apb_word_addr == REG_ERROR);
  assign write_flags      = apb_write_ok && (apb_word_addr == REG_FLAGS);
  assign write_int_status = apb_write_ok && (apb_word_addr == REG_INT_STATUS);
  assign write_int_enable = apb_write_ok && (apb_word_addr == REG_INT_ENABLE);
  assign write_ring_base  = apb_write_ok && (apb_word_addr == REG_RING_BASE);
  assign write_ring_size  = apb_write_ok && (apb_word_addr == REG_RING_SIZE);
  assign write_ring_tail  = apb_write_ok && (apb_word_addr == REG_RING_TAIL);
  assign write_cq_base    = apb_write_ok && (apb_word_addr == REG_CQ_BASE);
  assign write_cq_size    = apb_write_ok && (apb_word_addr == REG_CQ_SIZE);
  assign write_cq_head    = apb_write_ok && (apb_word_addr == REG_CQ_HEAD);

  // Byte-merged write values
  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [31:0] byte_mask);
    return (old_value & ~byte_mask) | (new_value & byte_mask);
  endfunction

  logic                    merge_enable;
  logic                    merge_stream_enable;
  logic [INT_W-1:0]        merge_int_enable;
  logic [31:RING_BASE_LSB] merge_ring_base;
  logic [RING_IDX_W-1:0]   merge_ring_size;
  ring_ptr_t               merge_ring_tail;
  logic [31:CQ_BASE_LSB]   merge_cq_base;
  logic [RING_IDX_W-1:0]   merge_cq_size;
  ring_ptr_t               merge_cq_head;
  logic [ERROR_W-1:0]      clear_error;
  logic [FLAGS_W-1:0]      clear_flags;
  logic [INT_W-1:0]        clear_int_status;

  always_comb begin
    merge_enable     = 1'(merge_bytes(32'(regs_enable_q), apb_request_q.wdata, apb_byte_mask));
    merge_stream_enable = apb_byte_mask[CTRL_STREAM_ENABLE] ? apb_request_q.wdata[CTRL_STREAM_ENABLE]
                                                            : regs_stream_enable_q;
    merge_int_enable = INT_W'(merge_bytes(32'(regs_int_enable_q), apb_request_q.wdata, apb_byte_mask));
    merge_ring_base  = (32 - RING_BASE_LSB)'(
        merge_bytes({regs_ring_base_q, 6'b0}, apb_request_q.wdata, apb_byte_mask) >> RING_BASE_LSB);
    merge_ring_size  = RING_IDX_W'(merge_bytes(32'(regs_ring_size_q), apb_request_q.wdata, apb_byte_mask));
    merge_ring_tail  = (RING_IDX_W + 1)'(
        merge_bytes(32'(regs_ring_tail_q), apb_request_q.wdata, apb_byte_mask));
    merge_cq_base    = (32 - CQ_BASE_LSB)'(
        merge_bytes({regs_cq_base_q, 4'b0}, apb_request_q.wdata, apb_byte_mask) >> CQ_BASE_LSB);
    merge_cq_size    = RING_IDX_W'(merge_bytes(32'(regs_cq_size_q), apb_request_q.wdata, apb_byte_mask));
    merge_cq_head    = (RING_IDX_W + 1)'(
        merge_bytes(32'(regs_cq_head_q), apb_request_q.wdata, apb_byte_mask));
    clear_error      = apb_request_q.wdata[ERROR_W-1:0] & apb_byte_mask[ERROR_W-1:0]
                     & {ERROR_W{write_error}};
    clear_flags      = apb_request_q.wdata[FLAGS_W-1:0] & apb_byte_mask[FLAGS_W-1:0]
                     & {FLAGS_W{write_flags}};
    clear_int_status = apb_request_q.wdata[INT_W-1:0] & apb_byte_mask[INT_W-1:0]
                     & {INT_W{write_int_status}};
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_enable_q <= 1'b0;
    end else if (enable_clear) begin
      // A halt wins over an ENABLE write in the same cycle, so software
      // always has to enable again after clearing the halt
      regs_enable_q <= 1'b0;
    end else if (write_ctrl) begin
      regs_enable_q <= merge_enable;
    end
  end

  // The stream enable exists only in the sample variant. A stream error
  // clears it, even against a CTRL write in the same cycle, so that no later
  // job can take another job's frame before software realigns the stream.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_stream_enable_q <= 1'b0;
    end else if (host_events.stream_error) begin
      regs_stream_enable_q <= 1'b0;
    end else if (write_ctrl && build_sample) begin
      regs_stream_enable_q <= merge_stream_enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_int_enable_q <= '0;
    end else if (write_int_enable) begin
      regs_int_enable_q <= merge_int_enable;
    end
  end

  // Sticky status, set wins over clear
  logic [ERROR_W-1:0] error_set;
  logic [INT_W-1:0]   int_set;

  always_comb begin
    error_set = '0;
    error_set[ERROR_HALT]  = host_events.halt;
    error_set[ERROR_BUS]   = host_events.bus_error;
    error_set[ERROR_PARAM] = host_events.param_error;
    error_set[ERROR_ABORT] = host_events.aborted;
    error_set[ERROR_STREAM] = host_events.stream_error;
    int_set = '0;
    int_set[INT_DONE]  = host_events.completion;
    int_set[INT_ERROR] = host_events.halt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_error_q <= '0;
    end else if (write_error || (|error_set)) begin
      regs_error_q <= (regs_error_q & ~clear_error) | error_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_flags_q <= '0;
    end else if (write_flags || (|host_events.flags[FLAGS_W-1:0])) begin
      regs_flags_q <= (regs_flags_q & ~clear_flags) | host_events.flags[FLAGS_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_int_status_q <= '0;
    end else if (write_int_status || (|int_set)) begin
      regs_int_status_q <= (regs_int_status_q & ~clear_int_status) | int_set;
    end
  end

  assign irq = |(regs_int_status_q & regs_int_enable_q);

  // Descriptor ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ring_base_q <= '0;
    end else if (write_ring_base) begin
      regs_ring_base_q <= merge_ring_base;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ring_size_q <= '0;
    end else if (write_ring_size) begin
      regs_ring_size_q <= merge_ring_size;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ring_tail_q <= '0;
    end else if (write_ring_size) begin
      regs_ring_tail_q <= '0;
    end else if (write_ring_tail) begin
      regs_ring_tail_q <= merge_ring_tail;
    end
  end

  // Completion queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cq_base_q <= '0;
    end else if (write_cq_base) begin
      regs_cq_base_q <= merge_cq_base;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cq_size_q <= '0;
    end else if (write_cq_size) begin
      regs_cq_size_q <= merge_cq_size;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cq_head_q <= '0;
    end else if (write_cq_size) begin
      regs_cq_head_q <= '0;
    end else if (write_cq_head) begin
      regs_cq_head_q <= merge_cq_head;
    end
  end

  assign host_cfg.enable    = regs_enable_q;
  assign host_cfg.stream_enable = regs_stream_enable_q;
  assign host_cfg.ring_base = {regs_ring_base_q, 6'b0};
  assign host_cfg.ring_size = regs_ring_size_q;
  assign host_cfg.ring_tail = regs_ring_tail_q;
  assign host_cfg.cq_base   = {regs_cq_base_q, 4'b0};
  assign host_cfg.cq_size   = regs_cq_size_q;
  assign host_cfg.cq_head   = regs_cq_head_q;

  // Pulses to the job controller. Only a clear of a set ERROR.HALT is
  // passed on: the bit is set a cycle after the contexts halt, and a clear
  // in that gap would end the halt yet leave the bit set.
  logic      regs_ring_reset_q;
  logic      regs_cq_reset_q;
  logic      regs_abort_valid_q;
  ring_ptr_t regs_abort_ptr_q;
  logic      regs_halt_clear_q;
  logic      abort_request;

  assign abort_request = write_abort && apb_request_q.wdata[ABORT_REQUEST];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ring_reset_q  <= 1'b0;
      regs_cq_reset_q    <= 1'b0;
      regs_abort_valid_q <= 1'b0;
      regs_halt_clear_q  <= 1'b0;
    end else begin
      regs_ring_reset_q  <= write_ring_size;
      regs_cq_reset_q    <= write_cq_size;
      regs_abort_valid_q <= abort_request;
      regs_halt_clear_q  <= clear_error[ERROR_HALT] && regs_error_q[ERROR_HALT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_abort_ptr_q <= '0;
    end else if (abort_request) begin
      regs_abort_ptr_q <= apb_request_q.wdata[RING_IDX_W:0];
    end
  end

  assign ring_reset  = regs_ring_reset_q;
  assign cq_reset    = regs_cq_reset_q;
  assign abort_valid = regs_abort_valid_q;
  assign abort_ptr   = regs_abort_ptr_q;
  assign halt_clear  = regs_halt_clear_q;

  // Status views
  logic ring_empty;
  logic cq_full;

  assign ring_empty = (host_status.ring_head == regs_ring_tail_q);
  assign cq_full = (host_status.cq_tail.index == regs_cq_head_q.index)
                && (host_status.cq_tail.wrap != regs_cq_head_q.wrap);

  // Context bank read data
  logic [31:0] ctx_read_data;
  ctx_status_t bank_status;
  job_params_t bank_params;

  always_comb begin
    bank_status = '0;
    bank_params = '0;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      if (bank_index == index) begin
        bank_status = ctx_status[index];
        bank_params = ctx_params[index];
      end
    end
  end

  always_comb begin
    ctx_read_data = '0;
    unique case (ctx_offset)
      REG_CTX_STATUS: begin
        ctx_read_data[0]   = bank_status.busy;
        ctx_read_data[7:4] = bank_status.phase;
      end
      REG_CTX_JOB_INDEX: ctx_read_data[RING_IDX_W:0] = bank_status.job_ptr;
      REG_CTX_JOB_TAG: ctx_read_data = bank_params.job_tag;
      REG_CTX_JOB_SHAPE: begin
        ctx_read_data[15:0]  = 16'(bank_params.num_users);
        ctx_read_data[23:16] = 8'(bank_params.sig_len);
        ctx_read_data[31:24] = bank_params.sweep_limit;
      end
      REG_CTX_JOB_ANTENNAS: begin
        ctx_read_data[15:0]  = 16'(bank_params.num_antennas);
        ctx_read_data[31:16] = bank_params.inv_m;
      end
      REG_CTX_JOB_INV_SIGMA2: ctx_read_data = bank_params.inv_sigma2;
      REG_CTX_JOB_EXIT_LO: ctx_read_data = bank_params.exit_threshold[31:0];
      REG_CTX_JOB_EXIT_HI: ctx_read_data[GAMMA_W-33:0] = bank_params.exit_threshold[GAMMA_W-1:32];
      REG_CTX_JOB_DECIDE_LO: ctx_read_data = bank_params.decision_threshold[31:0];
      REG_CTX_JOB_DECIDE_HI:
      ctx_read_data[GAMMA_W-33:0] = bank_params.decision_threshold[GAMMA_W-1:32];
      REG_CTX_JOB_SIGS: ctx_read_data[LOG2_SIGS_W-1:0] = bank_params.log2_sigs;
      REG_CTX_JOB_APS: begin
        ctx_read_data[APS_W-1:0] = bank_params.num_aps;
        ctx_read_data[9:8]       = bank_params.first_bank;
      end
      default: ctx_read_data = '0;
    endcase
  end

  // Read data
  always_comb begin
    regs_read_data = '0;
    unique case (apb_word_addr)
      REG_ID: regs_read_data = ID_VALUE;
      REG_BUILD: begin
        regs_read_data[7:0]   = 8'(LANES);
        regs_read_data[8]     = build_sample;
        regs_read_data[10:9]  = 2'(CONTEXTS);
        regs_read_data[13:11] = 3'(NBANKS);
        regs_read_data[31:16] = 16'(K_MAX);
      end
      REG_CTRL: begin
        regs_read_data[CTRL_ENABLE]        = regs_enable_q;
        regs_read_data[CTRL_STREAM_ENABLE] = regs_stream_enable_q;
      end
      REG_STATUS: begin
        regs_read_data[0]   = host_status.busy;
        regs_read_data[1]   = host_status.halted;
        regs_read_data[7:4] = host_status.phase;
        regs_read_data[16]  = ring_empty;
        regs_read_data[17]  = cq_full;
      end
      REG_ERROR: regs_read_data[ERROR_W-1:0] = regs_error_q;
      REG_FLAGS: regs_read_data[FLAGS_W-1:0] = regs_flags_q;
      REG_INT_STATUS: regs_read_data[INT_W-1:0] = regs_int_status_q;
      REG_INT_ENABLE: regs_read_data[INT_W-1:0] = regs_int_enable_q;
      REG_RING_BASE: regs_read_data = {regs_ring_base_q, 6'b0};
      REG_RING_SIZE: regs_read_data[RING_IDX_W-1:0] = regs_ring_size_q;
      REG_RING_HEAD: regs_read_data[RING_IDX_W:0] = host_status.ring_head;
      REG_RING_TAIL: regs_read_data[RING_IDX_W:0] = regs_ring_tail_q;
      REG_CQ_BASE: regs_read_data = {regs_cq_base_q, 4'b0};
      REG_CQ_SIZE: regs_read_data[RING_IDX_W-1:0] = regs_cq_size_q;
      REG_CQ_HEAD: regs_read_data[RING_IDX_W:0] = regs_cq_head_q;
      REG_CQ_TAIL: regs_read_data[RING_IDX_W:0] = host_status.cq_tail;
      REG_SIG_TAG: regs_read_data = sig_set.tag;
      REG_SIG_BASE: regs_read_data = sig_set.base;
      REG_SIG_SHAPE: begin
        regs_read_data[15:0]  = 16'(sig_set.num_users);
        regs_read_data[23:16] = 8'(sig_set.sig_len);
        regs_read_data[31]    = sig_set.valid;
      end
      REG_JOB_TAG: regs_read_data = job_params.job_tag;
      REG_JOB_INDEX: regs_read_data[RING_IDX_W:0] = job_params.desc_ptr;
      REG_JOB_SHAPE: begin
        regs_read_data[15:0]  = 16'(job_params.num_users);
        regs_read_data[23:16] = 8'(job_params.sig_len);
        regs_read_data[31:24] = job_params.sweep_limit;
      end
      REG_JOB_ANTENNAS: begin
        regs_read_data[15:0]  = 16'(job_params.num_antennas);
        regs_read_data[31:16] = job_params.inv_m;
      end
      REG_JOB_INV_SIGMA2: regs_read_data = job_params.inv_sigma2;
      REG_JOB_EXIT_LO: regs_read_data = job_params.exit_threshold[31:0];
      REG_JOB_EXIT_HI: regs_read_data[GAMMA_W-33:0] = job_params.exit_threshold[GAMMA_W-1:32];
      REG_JOB_DECIDE_LO: regs_read_data = job_params.decision_threshold[31:0];
      REG_JOB_DECIDE_HI:
      regs_read_data[GAMMA_W-33:0] = job_params.decision_threshold[GAMMA_W-1:32];
      REG_JOB_SIGS: regs_read_data[LOG2_SIGS_W-1:0] = job_params.log2_sigs;
      REG_LAST_CYCLES: regs_read_data = host_status.last_cycles;
      REG_LAST_UPDATES: regs_read_data = host_status.last_updates;
      REG_LAST_SWEEPS: regs_read_data[SWEEP_W-1:0] = host_status.last_sweeps;
      default: regs_read_data = in_ctx_bank ? ctx_read_data : '0;
    endcase
  end

  // Inputs without a register view
  logic unused_inputs;
  assign unused_inputs = ^{
    apb_paddr[1:0],
    apb_pprot,
    host_events.flags[7:FLAGS_W],
    job_params.log2_users,
    job_params.sample_shift,
    job_params.sig_tag,
    job_params.sig_base,
    job_params.sy_base,
    job_params.sy_pitch,
    job_params.list_base,
    job_params.list_capacity,
    job_params.conv_base,
    job_params.num_aps,
    job_params.first_bank,
    job_params.beta_base,
    job_params.aps,
    bank_params
  };

endmodule
