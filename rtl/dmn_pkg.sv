// Shared widths, number formats, memory layouts and control types
package dmn_pkg;

  // Build size
`ifdef DMN_SMALL
  localparam int unsigned LANES = 16;
  localparam int unsigned K_MAX = 256;
  localparam int unsigned K_MIN = 64;
  localparam int unsigned L_MIN = 8;
`else
  localparam int unsigned LANES = 128;
  localparam int unsigned K_MAX = 2048;
  localparam int unsigned K_MIN = 256;
  localparam int unsigned L_MIN = 32;
`endif
  localparam int unsigned L_MAX = LANES;
  localparam int unsigned M_MIN = 16;

  // Job contexts interleaved on the datapath; a build with one is the
  // single-job engine of release 1.0
`ifdef DMN_ONE_CONTEXT
  localparam int unsigned CONTEXTS = 1;
`else
  localparam int unsigned CONTEXTS = 2;
`endif
  localparam int unsigned CONTEXTS_MAX = 2;
  localparam int unsigned CTX_W = 1;

  // Banks: the Σ⁻¹ and Σ_y triangles, β column, pending update and scalar
  // state of one access point. An ordinary job holds one bank, a cell-free
  // job one per access point. Context 0 takes banks from 0 upward, context 1
  // from NBANKS - 1 downward.
`ifdef DMN_ONE_CONTEXT
  localparam int unsigned NBANKS = 1;
`else
  localparam int unsigned NBANKS = 4;
`endif
  localparam int unsigned NBANKS_MAX = 4;
  localparam int unsigned AP_BANK_W = 2;
  localparam int unsigned APS_W = 3;  // B, 0 to NBANKS_MAX
  typedef logic [AP_BANK_W-1:0] ap_bank_t;
  typedef logic [NBANKS_MAX-1:0] bank_mask_t;
  localparam int unsigned M_MAX = 256;

  // Derived index widths
  localparam int unsigned HALF = LANES / 2;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WL_W = $clog2(HALF);
  localparam int unsigned ROW_W = $clog2(LANES);
  localparam int unsigned L_W = $clog2(LANES) + 1;
  localparam int unsigned USER_W = $clog2(K_MAX);
  localparam int unsigned K_W = $clog2(K_MAX) + 1;
  localparam int unsigned LOGK_W = $clog2(USER_W + 1);
  localparam int unsigned M_W = $clog2(M_MAX) + 1;
  localparam int unsigned SWEEP_W = 8;
  localparam int unsigned COUNT_W = 16;

  // Signatures per user: S = 2**log2_sigs, one data value per signature
  localparam int unsigned LOG2_SIGS_W = 2;
  localparam int unsigned LOG2_SIGS_MAX = 3;
  localparam int unsigned SIGS_MAX = 1 << LOG2_SIGS_MAX;
  localparam int unsigned SIG_COUNT_W = LOG2_SIGS_MAX + 1;

  // Number formats: total width and fraction bits of every stored or
  // exchanged node. Signed two's complement unless noted.
  localparam int unsigned CHIP_W = 2;  // a = j**code
  localparam int unsigned SAMPLE_W = 9;  // S9.0
  localparam int unsigned SY_W = 15;  // S15.0 per part
  localparam int unsigned SY_F = 0;
  localparam int unsigned SI_W = 37;  // S4.33 per part
  localparam int unsigned SI_F = 33;
  localparam int unsigned INV_SIGMA2_W = 32;  // U3.29
  localparam int unsigned INV_SIGMA2_F = 29;
  localparam int unsigned INV_M_W = 16;  // U0.16
  localparam int unsigned INV_M_F = 16;
  localparam int unsigned B_W = 32;  // S6.26 per part
  localparam int unsigned B_F = 26;
  localparam int unsigned H_W = 38;  // S10.28 per part
  localparam int unsigned H_F = 28;
  localparam int unsigned C_W = 40;  // S14.26
  localparam int unsigned C_F = 26;
  localparam int unsigned Q_W = 40;  // S24.16, 23 magnitude bits
  localparam int unsigned Q_F = 16;
  localparam int unsigned GAMMA_W = 39;  // U17.22
  localparam int unsigned GAMMA_F = 22;
  localparam int unsigned E_W = 41;  // S19.22, e and d
  localparam int unsigned E_F = 22;
  localparam int unsigned G_W = 52;  // S22.30
  localparam int unsigned G_F = 30;
  localparam int unsigned RECIP_T = 32;  // reciprocal mantissa bits
  localparam int unsigned BETA_W = 16;  // U1.15, 1.0 = 0x8000
  localparam int unsigned BETA_F = 15;
  localparam int unsigned WEIGHT_W = 16;  // U1.15, 1.0 = 0x8000
  localparam int unsigned WEIGHT_F = 15;
  localparam logic [BETA_W-1:0] BETA_ONE = 16'h8000;
  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = 16'h8000;

  // Exact row sums of the Σ_y pass: doubled product of S15 and b
  // summed over LANES lanes, fraction B_F
  localparam int unsigned T_W = SY_W + B_W + 2 + LANE_W;
  localparam int unsigned T_F = B_F;

  typedef logic signed [SY_W-1:0] sy_part_t;
  typedef logic signed [SI_W-1:0] si_part_t;
  typedef logic signed [B_W-1:0] b_part_t;
  typedef logic signed [H_W-1:0] h_part_t;
  typedef logic signed [C_W-1:0] c_value_t;
  typedef logic signed [Q_W-1:0] q_value_t;
  typedef logic [GAMMA_W-1:0] gamma_t;
  typedef logic signed [E_W-1:0] e_value_t;
  typedef logic signed [G_W-1:0] g_value_t;
  typedef logic signed [T_W-1:0] t_part_t;
  typedef logic [BETA_W-1:0] beta_t;
  typedef logic [WEIGHT_W-1:0] weight_t;

  typedef struct packed {
    sy_part_t im;
    sy_part_t re;
  } sy_word_t;

  typedef struct packed {
    si_part_t im;
    si_part_t re;
  } si_word_t;

  typedef struct packed {
    b_part_t im;
    b_part_t re;
  } b_word_t;

  typedef struct packed {
    h_part_t im;
    h_part_t re;
  } h_word_t;

  typedef struct packed {
    t_part_t im;
    t_part_t re;
  } t_word_t;

  typedef sy_word_t [LANES-1:0] sy_line_t;

  // Sample variant: stream beats, scaled samples and the Σ⁻¹ memory used as
  // the Σ_y accumulator. An accumulator part holds M_MAX products of two
  // samples, each up to 2·2^(2·SAMPLE_W-2) in magnitude.
  localparam int unsigned STREAM_W = 32;  // real in 15:0, imaginary in 31:16
  localparam int unsigned STREAM_PART_W = 16;
  localparam int unsigned SAMPLE_SHIFT_W = 3;  // sample shift 0-7
  localparam int unsigned Y_ACC_W = 2 * SAMPLE_W + 1 + $clog2(M_MAX);
  localparam int unsigned FRAME_BEAT_W = $clog2(M_MAX * LANES) + 1;
  // Cycles until the next build or scale pass may issue
  localparam int unsigned FRAME_WINDOW_W = L_W + 1;
  // Tokens of one pass, up to a fused pass and its finalize token
  localparam int unsigned PASS_LEN_W = WL_W + 2;

  typedef logic signed [SAMPLE_W-1:0] y_part_t;

  typedef struct packed {
    y_part_t im;
    y_part_t re;
  } y_word_t;

  typedef y_word_t [LANES-1:0] y_line_t;
  typedef si_word_t [LANES-1:0] si_line_t;
  typedef logic [2*LANES-1:0] sig_word_t;

  // Bus parameters
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned DATA_W = 128;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned AXI_ID_W = 2;
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned BEATS_W = 16;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Read and write clients of the DMA; the client number is the AXI ID
  localparam int unsigned NUM_RD = 4;
  localparam int unsigned RD_DESC = 0;
  localparam int unsigned RD_SIG = 1;
  localparam int unsigned RD_SY = 2;
  localparam int unsigned RD_BETA = 3;
  localparam int unsigned NUM_WR = 2;
  localparam int unsigned WR_RESULT = 0;
  localparam int unsigned WR_COMPLETION = 1;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Descriptor: 64 bytes, little-endian, byte offsets in the comments
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_BEATS = DESC_BYTES / BEAT_BYTES;

  typedef struct packed {
    logic [63:0] decision_threshold;  // 0x38, gamma format
    logic [63:0] exit_threshold;      // 0x30, gamma format
    logic [31:0] ap_word;             // 0x2c, AP table address | B
    logic [31:0] conv_base;           // 0x28
    logic [7:0]  log2_sigs;           // 0x27, signatures per user
    logic [7:0]  sample_shift;        // 0x26
    logic [15:0] list_capacity;       // 0x24
    logic [31:0] list_base;           // 0x20
    logic [31:0] sy_pitch;            // 0x1c
    logic [31:0] sy_base;             // 0x18
    logic [31:0] sig_base;            // 0x14
    logic [31:0] sig_tag;             // 0x10
    logic [31:0] inv_sigma2;          // 0x0c
    logic [15:0] inv_m;               // 0x0a
    logic [15:0] num_antennas;        // 0x08
    logic [7:0]  sweep_limit;         // 0x07
    logic [7:0]  sig_len;             // 0x06
    logic [15:0] num_users;           // 0x04
    logic [31:0] job_tag;             // 0x00
  } desc_t;

  // AP word: B in bits 4:0, the 32-byte aligned AP table address above.
  // Zero for an ordinary job.
  localparam int unsigned AP_WORD_B_W = 5;
  localparam int unsigned AP_TABLE_ALIGN = 32;

  // AP table: a 32-byte header, then one 32-byte record per access point.
  // The β table holds one column of K/S 16-bit entries per access point,
  // column b at beta_base + b·2·K/S.
  localparam int unsigned AP_HEADER_BYTES = 32;
  localparam int unsigned AP_RECORD_BYTES = 32;

  typedef struct packed {
    logic [191:0] reserved_08;        // 0x08
    logic [31:0]  reserved_04;        // 0x04
    logic [31:0]  beta_base;          // 0x00, 16-byte aligned
  } ap_header_t;

  typedef struct packed {
    logic [63:0] reserved_18;         // 0x18
    logic [31:0] sy_pitch;            // 0x14
    logic [31:0] sy_base;             // 0x10
    logic [31:0] reserved_0c;         // 0x0c
    logic [7:0]  reserved_0b;         // 0x0b
    logic [7:0]  sample_shift;        // 0x0a
    logic [15:0] weight;              // 0x08, U1.15
    logic [31:0] inv_sigma2;          // 0x04
    logic [15:0] inv_m;               // 0x02
    logic [15:0] num_antennas;        // 0x00
  } ap_record_t;

  // Ring indices carry a wrap bit above the index
  localparam int unsigned RING_IDX_W = 16;
  typedef struct packed {
    logic                  wrap;
    logic [RING_IDX_W-1:0] index;
  } ring_ptr_t;

  // Next pointer of a ring of the given size
  function automatic ring_ptr_t ring_next(input ring_ptr_t ptr, input logic [RING_IDX_W-1:0] size);
    ring_ptr_t next;
    if (ptr.index == size - 1'b1) begin
      next.index = '0;
      next.wrap  = !ptr.wrap;
    end else begin
      next.index = ptr.index + 1'b1;
      next.wrap  = ptr.wrap;
    end
    return next;
  endfunction

  // Checked parameters of one access point. An ordinary job has one, taken
  // from its descriptor with weight 1.0.
  typedef struct packed {
    logic [M_W-1:0]          num_antennas;
    logic [INV_M_W-1:0]      inv_m;
    logic [INV_SIGMA2_W-1:0] inv_sigma2;
    weight_t                 weight;
    logic [3:0]              sample_shift;
    logic [ADDR_W-1:0]       sy_base;
    logic [ADDR_W-1:0]       sy_pitch;
  } ap_params_t;

  // Shadow parameters of the running job, decoded and checked
  typedef struct packed {
    logic [APS_W-1:0]      num_aps;     // B of the AP word, 0 for an ordinary job
    ap_bank_t              first_bank;
    logic [ADDR_W-1:0]     beta_base;
    ap_params_t [NBANKS_MAX-1:0] aps;
    logic [31:0]           job_tag;
    ring_ptr_t             desc_ptr;
    logic [K_W-1:0]        num_users;
    logic [LOGK_W-1:0]     log2_users;
    logic [LOG2_SIGS_W-1:0] log2_sigs;
    logic [L_W-1:0]        sig_len;
    logic [SWEEP_W-1:0]    sweep_limit;
    logic [M_W-1:0]        num_antennas;
    logic [INV_M_W-1:0]    inv_m;
    logic [INV_SIGMA2_W-1:0] inv_sigma2;
    logic [3:0]            sample_shift;
    logic [31:0]           sig_tag;
    logic [ADDR_W-1:0]     sig_base;
    logic [ADDR_W-1:0]     sy_base;
    logic [ADDR_W-1:0]     sy_pitch;
    logic [ADDR_W-1:0]     list_base;
    logic [USER_W:0]       list_capacity;
    logic [ADDR_W-1:0]     conv_base;
    gamma_t                exit_threshold;
    gamma_t                decision_threshold;
  } job_params_t;

  // Completion entry: 16 bytes
  typedef enum logic [7:0] {
    STATUS_OK           = 8'd0,
    STATUS_PARAM_ERROR  = 8'd1,
    STATUS_BUS_ERROR    = 8'd2,
    STATUS_ABORTED      = 8'd3,
    STATUS_STREAM_ERROR = 8'd4
  } status_e;

  localparam int unsigned FLAG_REJECTED = 0;
  localparam int unsigned FLAG_SATURATED = 1;
  localparam int unsigned FLAG_LIST_OVERFLOW = 2;
  localparam int unsigned FLAG_EARLY_EXIT = 3;

  typedef struct packed {
    logic [15:0] reserved_0e;         // 0x0e
    logic [15:0] list_count;          // 0x0c
    logic [15:0] active_count;        // 0x0a
    logic [7:0]  sweeps;              // 0x09
    logic [7:0]  flags;               // 0x08
    status_e     status;              // 0x07
    logic [7:0]  desc_wrap;           // 0x06
    logic [15:0] desc_index;          // 0x04
    logic [31:0] job_tag;             // 0x00
  } completion_t;

  // Active-list entry: 16 bytes. The user and its largest γ̂ keep their
  // places of the one-signature list; the other fields are zero at S = 1.
  localparam int unsigned LIST_SECOND_LSB = 72;
  typedef struct packed {
    logic [127-LIST_SECOND_LSB-GAMMA_W:0] reserved_hi;
    gamma_t      second_gamma;        // bits 72 and up
    logic [LIST_SECOND_LSB-33-GAMMA_W:0] reserved_08;
    gamma_t      gamma;               // bits 32 and up
    logic [7:0]  sig_count;           // 0x03, signatures above the threshold
    logic [7:0]  data;                // 0x02, index of the largest signature
    logic [15:0] user;                // 0x00
  } list_entry_t;

  // Convergence record: 16 bytes, one a sweep
  typedef struct packed {
    logic [15:0] reserved_0e;         // 0x0e
    logic [15:0] rejected_count;      // 0x0c
    logic [63-GAMMA_W:0] reserved_hi;
    gamma_t      max_abs_d;           // bits 32 and up
    logic [15:0] active_count;        // 0x02
    logic [7:0]  reserved_01;         // 0x01
    logic [7:0]  sweep;               // 0x00
  } conv_record_t;

  // Engine results of one job
  typedef struct packed {
    logic [31:0]        updates;
    logic [SWEEP_W-1:0] sweeps;
    logic [COUNT_W-1:0] active_count;
    logic               rejected;
    logic               saturated;
    logic               early_exit;
  } engine_stats_t;

  // Passes and tokens
  typedef enum logic [2:0] {
    PASS_NONE  = 3'd0,
    PASS_FUSED = 3'd1,
    PASS_FINAL = 3'd2,
    PASS_SY    = 3'd3,
    PASS_BUILD = 3'd4,
    PASS_SCALE = 3'd5
  } pass_mode_e;

  typedef logic [CTX_W-1:0] ctx_t;

  typedef struct packed {
    logic             valid;
    ctx_t             ctx;
    pass_mode_e       mode;
    logic [WL_W-1:0]  wordline;
    logic [ROW_W-1:0] row_native;
    logic [ROW_W-1:0] row_reflected;
    logic             native_present;
    logic             reflected_present;
    logic             first;
    logic             last;
    logic             bank;  // y buffer of a build pass
    ap_bank_t         ap_bank;
  } token_t;

  // Token of one wordline of a pass, from the sequencer or the Σ_y source
  function automatic token_t wordline_token(pass_mode_e mode, logic [WL_W-1:0] wordline,
                                            logic [WL_W-1:0] last, logic [L_W-1:0] num_rows,
                                            logic bank);
    token_t token;
    token.valid = 1'b1;
    token.ctx = '0;
    token.mode = mode;
    token.wordline = wordline;
    token.row_native = ROW_W'(wordline);
    token.row_reflected = ROW_W'(LANES - 1) - ROW_W'(wordline);
    token.native_present = L_W'(token.row_native) < num_rows;
    token.reflected_present = L_W'(token.row_reflected) < num_rows;
    token.first = wordline == '0;
    token.last = wordline == last;
    token.bank = bank;
    token.ap_bank = '0;
    return token;
  endfunction

  // Register map (byte offsets)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_ABORT = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_FLAGS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_RING_HEAD = 12'h02c;
  localparam logic [APB_ADDR_W-1:0] REG_RING_TAIL = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_CQ_BASE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_CQ_SIZE = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_CQ_HEAD = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] REG_CQ_TAIL = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_SIG_TAG = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_SIG_BASE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_SIG_SHAPE = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_TAG = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_INDEX = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_SHAPE = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_ANTENNAS = 12'h05c;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_INV_SIGMA2 = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_EXIT_LO = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_EXIT_HI = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_DECIDE_LO = 12'h06c;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_DECIDE_HI = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_SIGS = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_CYCLES = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_UPDATES = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_SWEEPS = 12'h088;

  // Context banks, one per context, CTX_BANK_STRIDE apart
  localparam logic [APB_ADDR_W-1:0] REG_CTX_BANK = 12'h100;
  localparam int unsigned CTX_BANK_STRIDE = 'h40;
  localparam logic [5:0] REG_CTX_STATUS = 6'h00;
  localparam logic [5:0] REG_CTX_JOB_INDEX = 6'h04;
  localparam logic [5:0] REG_CTX_JOB_TAG = 6'h08;
  localparam logic [5:0] REG_CTX_JOB_SHAPE = 6'h0c;
  localparam logic [5:0] REG_CTX_JOB_ANTENNAS = 6'h10;
  localparam logic [5:0] REG_CTX_JOB_INV_SIGMA2 = 6'h14;
  localparam logic [5:0] REG_CTX_JOB_EXIT_LO = 6'h18;
  localparam logic [5:0] REG_CTX_JOB_EXIT_HI = 6'h1c;
  localparam logic [5:0] REG_CTX_JOB_DECIDE_LO = 6'h20;
  localparam logic [5:0] REG_CTX_JOB_DECIDE_HI = 6'h24;
  localparam logic [5:0] REG_CTX_JOB_SIGS = 6'h28;
  localparam logic [5:0] REG_CTX_JOB_APS = 6'h2c;

  // ID: product code "DMN" and the release, major and minor
  localparam logic [23:0] ID_PRODUCT = 24'h44_4d4e;
  localparam logic [3:0] ID_MAJOR = 4'd1;
  localparam logic [3:0] ID_MINOR = 4'd2;
  localparam logic [31:0] ID_VALUE = {ID_PRODUCT, ID_MAJOR, ID_MINOR};

  // Job phases, as shown in STATUS
  typedef enum logic [3:0] {
    PHASE_IDLE       = 4'd0,
    PHASE_FETCH      = 4'd1,
    PHASE_CHECK      = 4'd2,
    PHASE_LOAD       = 4'd3,
    PHASE_SWEEP      = 4'd4,
    PHASE_RESULTS    = 4'd5,
    PHASE_DRAIN      = 4'd6,
    PHASE_COMPLETE   = 4'd7,
    PHASE_CQ_WAIT    = 4'd8,
    PHASE_HALTED     = 4'd9,
    PHASE_SET_WAIT   = 4'd10,
    PHASE_BANK_WAIT  = 4'd11
  } job_phase_e;

  // Register file to job controller
  typedef struct packed {
    logic              enable;
    logic              stream_enable;
    logic [ADDR_W-1:0] ring_base;
    logic [RING_IDX_W-1:0] ring_size;
    ring_ptr_t         ring_tail;
    logic [ADDR_W-1:0] cq_base;
    logic [RING_IDX_W-1:0] cq_size;
    ring_ptr_t         cq_head;
  } host_cfg_t;

  // Job controller to register file
  typedef struct packed {
    logic        busy;
    logic        halted;
    job_phase_e  phase;
    ring_ptr_t   ring_head;
    ring_ptr_t   cq_tail;
    logic [31:0] last_cycles;
    logic [31:0] last_updates;
    logic [SWEEP_W-1:0] last_sweeps;
  } host_status_t;

  // Job controller to register file, one per context
  typedef struct packed {
    logic       busy;
    job_phase_e phase;
    ring_ptr_t  job_ptr;
  } ctx_status_t;

  // Sticky events raised by the job controller, one cycle each
  typedef struct packed {
    logic       completion;
    logic       halt;
    logic       param_error;
    logic       bus_error;
    logic       aborted;
    logic       stream_error;
    logic [7:0] flags;
  } host_events_t;

  // Bank of AP i of a job in the given context
  function automatic ap_bank_t job_bank(ctx_t ctx, logic [AP_BANK_W-1:0] ap);
    if (ctx == '0) begin
      return ap;
    end
    return ap_bank_t'(NBANKS - 1) - ap;
  endfunction

  // Resident signature set
  typedef struct packed {
    logic              valid;
    logic [31:0]       tag;
    logic [ADDR_W-1:0] base;
    logic [K_W-1:0]    num_users;
    logic [L_W-1:0]    sig_len;
  } sig_set_t;

endpackage
