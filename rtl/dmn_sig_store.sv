// Signature store
//
// One RAM word per user holds the user's LANES chips, and a small register
// set records the tag, base, K and L of the signatures held. At load_start we
// compare the job's set with the resident one and either answer at once or
// fetch all K users in a single read request, two beats a user. The set is
// marked invalid when the reload is decided, before any RAM write, and valid
// again only once the last beat is in the RAM, so a flush or a bus error in
// mid-load always forces the next job to reload.
module dmn_sig_store
  import dmn_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  job_params_t               job_params,
  input  logic                      load_start,
  input  logic                      job_flush,
  output logic                      sig_load_done,
  output logic                      sig_busy,
  input  logic                      sig_ram_quiet,
  output sig_set_t                  sig_set,
  output logic                      sig_req_valid,
  input  logic                      sig_req_ready,
  output logic        [ ADDR_W-1:0] sig_req_addr,
  output logic        [BEATS_W-1:0] sig_req_beats,
  input  logic                      sig_data_valid,
  output logic                      sig_data_ready,
  input  logic        [ DATA_W-1:0] sig_data,
  input  logic                      sig_data_last,
  input  logic                      engine_sig_rd_valid,
  input  logic        [ USER_W-1:0] engine_sig_rd_user,
  output sig_word_t                 engine_sig_rd_data
);

  localparam int unsigned WORD_W = 2 * LANES;
  localparam bit WORD_IN_ONE_BEAT = (WORD_W <= DATA_W);

  typedef enum logic [1:0] {
    LOAD_IDLE    = 2'd0,
    LOAD_REQUEST = 2'd1,
    LOAD_RECEIVE = 2'd2
  } load_state_e;

  load_state_e              load_state_q;
  logic                     job_params_unused;

  sig_set_t                 resident_q;
  logic                     load_done_q;
  logic                     set_matches;
  logic                     reload_start;

  logic                     beat_accept;
  logic                     beat_odd_q;
  logic                     beat_writes;
  sig_word_t                beat_word;
  logic        [USER_W-1:0] beat_user_q;

  logic                     store_write_q;
  logic                     store_last_q;
  logic        [USER_W-1:0] store_user_q;
  sig_word_t                store_word_q;

  logic                     ram_en;
  logic                     ram_we;
  logic        [USER_W-1:0] ram_addr;
  logic                     ram_we_hold_q;
  logic        [USER_W-1:0] ram_addr_hold_q;

  assign job_params_unused = ^job_params;

  // Reload decision
  assign set_matches = resident_q.valid
                    && (resident_q.tag == job_params.sig_tag)
                    && (resident_q.base == job_params.sig_base)
                    && (resident_q.num_users == job_params.num_users)
                    && (resident_q.sig_len == job_params.sig_len);

  assign reload_start = load_start && !job_flush && (load_state_q == LOAD_IDLE) && !set_matches;

  // Load sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q <= LOAD_IDLE;
    end else if (job_flush) begin
      load_state_q <= LOAD_IDLE;
    end else begin
      unique case (load_state_q)
        LOAD_IDLE: begin
          if (reload_start) begin
            load_state_q <= LOAD_REQUEST;
          end
        end
        LOAD_REQUEST: begin
          if (sig_req_ready) begin
            load_state_q <= LOAD_RECEIVE;
          end
        end
        LOAD_RECEIVE: begin
          if (store_last_q) begin
            load_state_q <= LOAD_IDLE;
          end
        end
        default: begin
          load_state_q <= LOAD_IDLE;
        end
      endcase
    end
  end

  // Request to the DMA
  assign sig_req_valid = (load_state_q == LOAD_REQUEST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_req_addr  <= '0;
      sig_req_beats <= '0;
    end else if (reload_start) begin
      sig_req_addr  <= job_params.sig_base;
      sig_req_beats <= BEATS_W'({job_params.num_users, 1'b0});
    end
  end

  // Resident set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resident_q <= '0;
    end else if (reload_start) begin
      resident_q.valid <= 1'b0;
    end else if (!job_flush && store_last_q) begin
      resident_q.valid     <= 1'b1;
      resident_q.tag       <= job_params.sig_tag;
      resident_q.base      <= job_params.sig_base;
      resident_q.num_users <= job_params.num_users;
      resident_q.sig_len   <= job_params.sig_len;
    end
  end

  assign sig_set = resident_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_done_q <= 1'b0;
    end else begin
      load_done_q <= !job_flush
                  && ((load_start && (load_state_q == LOAD_IDLE) && set_matches)
                   || store_last_q);
    end
  end

  assign sig_load_done = load_done_q;

  // Busy until the last pulse and store write of a load are out
  assign sig_busy = (load_state_q != LOAD_IDLE) || load_done_q || store_write_q || store_last_q;

  // Beat to word
  assign sig_data_ready = (load_state_q == LOAD_RECEIVE);
  assign beat_accept    = sig_data_valid && sig_data_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_odd_q  <= 1'b0;
      beat_user_q <= '0;
    end else if (reload_start) begin
      beat_odd_q  <= 1'b0;
      beat_user_q <= '0;
    end else if (beat_accept) begin
      beat_odd_q <= !beat_odd_q;
      if (beat_odd_q) begin
        beat_user_q <= beat_user_q + USER_W'(1);
      end
    end
  end

  // The small build keeps the low chips of the first beat and drops the
  // second beat. The full build joins both beats into one word.
  if (WORD_IN_ONE_BEAT) begin : g_one_beat
    logic [DATA_W-WORD_W-1:0] beat_unused;

    assign beat_writes = !beat_odd_q;
    assign beat_word   = sig_data[WORD_W-1:0];
    assign beat_unused = sig_data[DATA_W-1:WORD_W];
  end else begin : g_two_beats
    logic [DATA_W-1:0] low_beat_q;

    always_ff @(posedge clk) begin
      if (beat_accept && !beat_odd_q) begin
        low_beat_q <= sig_data;
      end
    end

    assign beat_writes = beat_odd_q;
    assign beat_word   = {sig_data[WORD_W-DATA_W-1:0], low_beat_q};
  end

  // Store write stage. The last word is written in the cycle store_last_q
  // is high in the full build, and earlier in the small build, which writes
  // on the first beat of a user.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_write_q <= 1'b0;
      store_last_q  <= 1'b0;
    end else begin
      store_write_q <= !job_flush && beat_accept && beat_writes;
      store_last_q  <= !job_flush && beat_accept && sig_data_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept && beat_writes && !job_flush) begin
      store_user_q <= beat_user_q;
      store_word_q <= beat_word;
    end
  end

  // RAM port, with its inputs held while idle
  assign ram_en = store_write_q || engine_sig_rd_valid;
  assign ram_we = store_write_q || (!engine_sig_rd_valid && ram_we_hold_q);
  assign ram_addr = store_write_q ? store_user_q
                  : engine_sig_rd_valid ? engine_sig_rd_user : ram_addr_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_we_hold_q   <= 1'b0;
      ram_addr_hold_q <= '0;
    end else if (ram_en) begin
      ram_we_hold_q   <= ram_we;
      ram_addr_hold_q <= ram_addr;
    end
  end

  dmn_ram_1rw #(
      .DEPTH(K_MAX),
      .WIDTH(WORD_W)
  ) u_sig_ram (
    .clk      (clk),
    .ram_quiet(sig_ram_quiet),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(store_word_q),
    .ram_rdata(engine_sig_rd_data)
  );

endmodule
