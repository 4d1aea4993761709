// Signature store
//
// One RAM word per user holds the user's LANES chips, and a small register
// set records the tag, base, K and L of the signatures held. At a load start
// we compare the context's set with the resident one and either answer at
// once or fetch all K users in a single read request, two beats a user. A
// context whose set is the one being loaded joins that load and is answered
// with it. The set is marked invalid when a reload is decided, before any RAM
// write, and valid again only once the last beat is in the RAM, so a flush or
// a bus error in mid-load always forces the next job to reload. If the
// loading context is flushed while another context waits on its load, we
// start the load again for the waiting context.
module dmn_sig_store
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  job_params_t [CONTEXTS-1:0]          ctx_params,
  input  logic                                load_start,
  input  ctx_t                                load_ctx,
  input  logic        [CONTEXTS-1:0]          job_flush,
  output logic        [CONTEXTS-1:0]          sig_load_done,
  output logic                                sig_busy,
  input  logic                                sig_ram_quiet,
  output sig_set_t                            sig_set,
  output logic                                sig_req_valid,
  output ctx_t                                sig_req_ctx,
  input  logic                                sig_req_ready,
  output logic        [ ADDR_W-1:0]           sig_req_addr,
  output logic        [BEATS_W-1:0]           sig_req_beats,
  input  logic                                sig_data_valid,
  output logic                                sig_data_ready,
  input  logic        [ DATA_W-1:0]           sig_data,
  input  logic                                sig_data_last,
  input  logic                                engine_sig_rd_valid,
  input  logic        [ USER_W-1:0]           engine_sig_rd_user,
  output sig_word_t                           engine_sig_rd_data
);

  localparam int unsigned WORD_W = 2 * LANES;
  localparam bit WORD_IN_ONE_BEAT = (WORD_W <= DATA_W);

  typedef enum logic [1:0] {
    LOAD_IDLE    = 2'd0,
    LOAD_REQUEST = 2'd1,
    LOAD_RECEIVE = 2'd2
  } load_state_e;

  load_state_e              load_state_q;

  sig_set_t                 resident_q;
  logic  [CONTEXTS-1:0]     load_done_q;
  logic  [CONTEXTS-1:0]     waiting_q;
  ctx_t                     loading_ctx_q;
  job_params_t              start_params;
  job_params_t              loading_params;
  logic                     start_flushed;
  logic                     loading_flushed;
  logic                     set_matches;
  logic                     new_load;
  logic                     join_load;
  logic                     restart_load;
  ctx_t                     restart_ctx;
  logic                     reload_start;
  ctx_t                     reload_ctx;
  logic                     load_ends_well;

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

  logic                     params_unused;

  assign params_unused   = ^{start_params, loading_params};
  assign start_params    = ctx_params[load_ctx];
  assign loading_params  = ctx_params[loading_ctx_q];
  assign start_flushed   = job_flush[load_ctx];
  assign loading_flushed = job_flush[loading_ctx_q];

  // Reload decision
  assign set_matches = resident_q.valid
                    && (resident_q.tag == start_params.sig_tag)
                    && (resident_q.base == start_params.sig_base)
                    && (resident_q.num_users == start_params.num_users)
                    && (resident_q.sig_len == start_params.sig_len);

  assign new_load  = load_start && !start_flushed && (load_state_q == LOAD_IDLE) && !set_matches;
  assign join_load = load_start && !start_flushed && (load_state_q != LOAD_IDLE);

  // A load whose context is flushed starts again for a context still waiting
  // on it, which needs the same set
  always_comb begin
    restart_load = 1'b0;
    restart_ctx  = '0;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      if ((load_state_q != LOAD_IDLE) && loading_flushed && waiting_q[index]
          && !job_flush[index] && !restart_load) begin
        restart_load = 1'b1;
        restart_ctx  = ctx_t'(index);
      end
    end
  end

  assign reload_start   = new_load || restart_load;
  assign reload_ctx     = restart_load ? restart_ctx : load_ctx;
  assign load_ends_well = !loading_flushed && store_last_q;

  // Load sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q <= LOAD_IDLE;
    end else if (restart_load) begin
      load_state_q <= LOAD_REQUEST;
    end else if (loading_flushed && (load_state_q != LOAD_IDLE)) begin
      load_state_q <= LOAD_IDLE;
    end else begin
      unique case (load_state_q)
        LOAD_IDLE: begin
          if (new_load) begin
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading_ctx_q <= '0;
    end else if (reload_start) begin
      loading_ctx_q <= reload_ctx;
    end
  end

  // Contexts waiting on the load in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        if (job_flush[index] || load_ends_well) begin
          waiting_q[index] <= 1'b0;
        end else if ((new_load || join_load) && (load_ctx == ctx_t'(index))) begin
          waiting_q[index] <= 1'b1;
        end
      end
    end
  end

  // Request to the DMA
  assign sig_req_valid = (load_state_q == LOAD_REQUEST);
  assign sig_req_ctx   = loading_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_req_addr  <= '0;
      sig_req_beats <= '0;
    end else if (reload_start) begin
      sig_req_addr  <= ctx_params[reload_ctx].sig_base;
      sig_req_beats <= BEATS_W'({ctx_params[reload_ctx].num_users, 1'b0});
    end
  end

  // Resident set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resident_q <= '0;
    end else if (reload_start) begin
      resident_q.valid <= 1'b0;
    end else if (load_ends_well) begin
      resident_q.valid     <= 1'b1;
      resident_q.tag       <= loading_params.sig_tag;
      resident_q.base      <= loading_params.sig_base;
      resident_q.num_users <= loading_params.num_users;
      resident_q.sig_len   <= loading_params.sig_len;
    end
  end

  assign sig_set = resident_q;

  // A context is answered at once when its set is resident, or with the
  // load it waits on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_done_q <= '0;
    end else begin
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        load_done_q[index] <= !job_flush[index]
                             && ((load_start && (load_ctx == ctx_t'(index))
                                  && (load_state_q == LOAD_IDLE) && set_matches)
                              || (load_ends_well
                                  && (waiting_q[index]
                                   || (join_load && (load_ctx == ctx_t'(index))))));
      end
    end
  end

  assign sig_load_done = load_done_q;

  // Busy until the last pulse and store write of a load are out
  assign sig_busy = (load_state_q != LOAD_IDLE) || (load_done_q != '0) || store_write_q
                 || store_last_q;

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
      store_write_q <= !loading_flushed && beat_accept && beat_writes;
      store_last_q  <= !loading_flushed && beat_accept && sig_data_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept && beat_writes && !loading_flushed) begin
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
