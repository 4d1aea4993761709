// β column loader
//
// For a cell-free job the loader reads the B β columns, one DMA request per
// column, and writes every entry, clamped to 1.0, into the β store of the
// column's bank, one entry a cycle. A beat is taken only when the previous
// one has written its last entry, so the loader holds the read data back for
// seven cycles of every eight; the DMA issues a burst only when its receive
// FIFO has room for all of it, so nothing is ever refused on the bus. An
// ordinary job loads nothing and is done at once. One fill runs at a time,
// for the context that started it, whose flush alone stops it.
module dmn_beta_loader
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  job_params_t [CONTEXTS-1:0]          job_params,
  input  logic        [CONTEXTS-1:0]          fill_start,
  input  logic        [CONTEXTS-1:0]          job_flush,
  output logic        [CONTEXTS-1:0]          beta_done,
  output logic                                beta_busy,
  output logic                                beta_req_valid,
  input  logic                                beta_req_ready,
  output logic                   [ ADDR_W-1:0] beta_req_addr,
  output logic                   [BEATS_W-1:0] beta_req_beats,
  output ctx_t                                beta_req_ctx,
  input  logic                                beta_data_valid,
  output logic                                beta_data_ready,
  input  logic                   [ DATA_W-1:0] beta_data,
  input  logic                                beta_data_last,
  output logic                                beta_wr_valid,
  output ap_bank_t                            beta_wr_bank,
  output logic                   [ USER_W-1:0] beta_wr_user,
  output beta_t                               beta_wr_data
);

  localparam int unsigned ENTRIES = DATA_W / BETA_W;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);

  // Fill context
  ctx_t                 fill_ctx_q;
  ctx_t                 start_ctx;
  logic                 start_any;
  logic                 fill_running_q;
  logic                 fill_flush;
  logic                 fill_take;
  logic                 fill_end;
  job_params_t          start_params;
  logic        [K_W-1:0] start_entries;
  logic                 params_unused;

  // Job shape
  logic        [K_W-1:0]     entries_q;
  logic        [ADDR_W-1:0]  column_bytes_q;
  logic        [BEATS_W-1:0] column_beats_q;
  ap_bank_t                  last_column_q;

  // Requests
  logic                 req_valid_q;
  logic [ADDR_W-1:0]    req_addr_q;
  ap_bank_t             req_column_q;

  // Data
  logic                 data_active_q;
  ap_bank_t             data_column_q;
  logic [K_W-1:0]       data_user_q;
  logic                 data_accept;

  // Beat being written
  logic                 beat_valid_q;
  logic [DATA_W-1:0]    beat_q;
  logic [ENTRY_W-1:0]   beat_entry_q;
  logic [K_W-1:0]       beat_user_q;
  ap_bank_t             beat_bank_q;
  logic                 beat_fill_end_q;
  logic                 beat_free;
  logic                 fill_done_q;
  logic [CONTEXTS-1:0]  beta_done_q;

  always_comb begin
    start_ctx = '0;
    for (int ctx = CONTEXTS - 1; ctx >= 0; ctx--) begin
      if (fill_start[ctx] && !job_flush[ctx]) begin
        start_ctx = ctx_t'(ctx);
      end
    end
  end

  assign start_any     = |(fill_start & ~job_flush);
  assign fill_flush    = fill_running_q && job_flush[fill_ctx_q];
  assign fill_take     = start_any && (!fill_running_q || fill_flush || fill_done_q);
  assign start_params  = job_params[start_ctx];
  assign start_entries = start_params.num_users >> start_params.log2_sigs;
  assign params_unused = ^{job_params, start_params};

  // An ordinary job never runs: its done is set in the cycle it starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ctx_q     <= '0;
      fill_running_q <= 1'b0;
    end else if (fill_take) begin
      fill_ctx_q     <= start_ctx;
      fill_running_q <= start_params.num_aps != '0;
    end else if (fill_flush || fill_done_q) begin
      fill_running_q <= 1'b0;
    end
  end

  // Job shape: U = K/S entries of two bytes per column, eight to a beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_q      <= '0;
      column_bytes_q <= '0;
      column_beats_q <= '0;
      last_column_q  <= '0;
    end else if (fill_take) begin
      entries_q      <= start_entries;
      column_bytes_q <= ADDR_W'(start_entries) << 1;
      column_beats_q <= BEATS_W'((ADDR_W'(start_entries) * 2 + ADDR_W'(BEAT_BYTES - 1))
                                 >> BEAT_SHIFT);
      last_column_q  <= AP_BANK_W'(start_params.num_aps - 1'b1);
    end
  end

  // One request per column, in AP order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q  <= 1'b0;
      req_addr_q   <= '0;
      req_column_q <= '0;
    end else if (fill_take) begin
      req_valid_q  <= start_params.num_aps != '0;
      req_addr_q   <= start_params.beta_base;
      req_column_q <= '0;
    end else if (fill_flush) begin
      req_valid_q <= 1'b0;
    end else if (req_valid_q && beta_req_ready) begin
      req_addr_q   <= req_addr_q + column_bytes_q;
      req_column_q <= req_column_q + 1'b1;
      if (req_column_q == last_column_q) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign beta_req_valid = req_valid_q;
  assign beta_req_addr  = req_addr_q;
  assign beta_req_beats = column_beats_q;
  assign beta_req_ctx   = fill_ctx_q;

  // Columns arrive in request order. A beat is taken when the beat register
  // is empty or writes its last entry in this cycle.
  assign beat_free       = !beat_valid_q || (beat_entry_q == ENTRY_W'(ENTRIES - 1));
  assign beta_data_ready = data_active_q && beat_free;
  assign data_accept     = beta_data_valid && beta_data_ready;
  assign fill_end        = beta_data_last && (data_column_q == last_column_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_active_q <= 1'b0;
      data_column_q <= '0;
      data_user_q   <= '0;
    end else if (fill_take) begin
      data_active_q <= start_params.num_aps != '0;
      data_column_q <= '0;
      data_user_q   <= '0;
    end else if (fill_flush) begin
      data_active_q <= 1'b0;
    end else if (data_accept) begin
      if (beta_data_last) begin
        data_user_q   <= '0;
        data_column_q <= data_column_q + 1'b1;
        if (data_column_q == last_column_q) begin
          data_active_q <= 1'b0;
        end
      end else begin
        data_user_q <= data_user_q + K_W'(ENTRIES);
      end
    end
  end

  // Beat register, shifted down one entry per write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q    <= 1'b0;
      beat_entry_q    <= '0;
      beat_fill_end_q <= 1'b0;
    end else if (fill_flush || fill_take) begin
      beat_valid_q <= 1'b0;
    end else if (data_accept) begin
      beat_valid_q    <= 1'b1;
      beat_entry_q    <= '0;
      beat_fill_end_q <= fill_end;
    end else if (beat_valid_q) begin
      beat_entry_q <= beat_entry_q + 1'b1;
      if (beat_free) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_accept) begin
      beat_q      <= beta_data;
      beat_user_q <= data_user_q;
      beat_bank_q <= job_bank(fill_ctx_q, data_column_q);
    end else if (beat_valid_q) begin
      beat_q      <= beat_q >> BETA_W;
      beat_user_q <= beat_user_q + 1'b1;
    end
  end

  // Entries above 1.0 read as 1.0. A short last beat writes only the users
  // of the column.
  assign beta_wr_valid = beat_valid_q && !fill_flush && (beat_user_q < entries_q);
  assign beta_wr_bank  = beat_bank_q;
  assign beta_wr_user  = USER_W'(beat_user_q);
  assign beta_wr_data  = (beat_q[BETA_W-1:0] > BETA_ONE) ? BETA_ONE : beat_q[BETA_W-1:0];

  // Completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_done_q <= 1'b0;
    end else begin
      fill_done_q <= beat_valid_q && beat_fill_end_q && beat_free && !fill_flush && !fill_take;
    end
  end

  // Done stays up until the context's next fill or flush
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beta_done_q[ctx] <= 1'b0;
      end else if (job_flush[ctx]) begin
        beta_done_q[ctx] <= 1'b0;
      end else if (fill_take && (start_ctx == ctx_t'(ctx))) begin
        beta_done_q[ctx] <= start_params.num_aps == '0;
      end else if (fill_done_q && (fill_ctx_q == ctx_t'(ctx))) begin
        beta_done_q[ctx] <= 1'b1;
      end
    end
  end : g_ctx

  assign beta_done = beta_done_q;
  assign beta_busy = fill_running_q || req_valid_q || data_active_q || beat_valid_q
                  || fill_done_q;

endmodule
