// Σ_y loader of the covariance top
//
// The loader reads the upper triangle of Σ_y one row per DMA request, row w
// and then row LANES-1-w, and folds both rows into wordline w of a bank's
// Σ_y triangle. Requests run ahead of the data, so the DMA always has rows
// queued. Every beat is saturated to S15, masked to the triangle and to the
// job's L, and written into a line register, which goes to the engine once
// the wordline's last beat is in and is cleared behind it. A cell-free job
// fills one triangle per access point, AP i's into bank job_bank(ctx, i),
// back to back; an ordinary job fills its one triangle from the descriptor.
// One fill runs at a time, for the context that started it, whose flush
// alone stops it.
module dmn_cov_loader
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
  input  job_params_t [CONTEXTS-1:0]               job_params,
  input  logic        [CONTEXTS-1:0]               fill_start,
  input  logic        [CONTEXTS-1:0]               job_flush,
  output logic        [CONTEXTS-1:0]               fill_done,
  output logic        [CONTEXTS-1:0]               fill_saturated,
  output logic                                     fill_busy,
  output logic                                     sy_req_valid,
  input  logic                                     sy_req_ready,
  output logic                      [ ADDR_W-1:0]  sy_req_addr,
  output logic                      [BEATS_W-1:0]  sy_req_beats,
  output ctx_t                                     sy_req_ctx,
  input  logic                                     sy_data_valid,
  output logic                                     sy_data_ready,
  input  logic                      [ DATA_W-1:0]  sy_data,
  input  logic                                     sy_data_last,
  output logic                                     sy_wr_valid,
  output ap_bank_t                                 sy_wr_bank,
  output logic                      [   WL_W-1:0]  sy_wr_wordline,
  output sy_line_t                                 sy_wr_line
);

  localparam int unsigned ELEM_BITS = 32;
  localparam int unsigned PART_BITS = 16;
  localparam int unsigned ELEMS = DATA_W / ELEM_BITS;
  localparam int unsigned ELEM_W = $clog2(ELEMS);
  localparam int unsigned GROUPS = LANES / ELEMS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [ROW_W-1:0] row_t;

  // Row of a wordline: native w, or LANES-1-w when reflected
  function automatic row_t wordline_row(input logic [WL_W-1:0] wordline, input logic reflected);
    return reflected ? ~{1'b0, wordline} : {1'b0, wordline};
  endfunction

  // First lane group of a row's request
  function automatic group_t wordline_group(input logic [WL_W-ELEM_W-1:0] wordline_high,
                                            input logic reflected);
    return reflected ? ~{1'b0, wordline_high} : {1'b0, wordline_high};
  endfunction

  // 16-bit part to S15
  function automatic sy_part_t saturate_part(input logic [PART_BITS-1:0] part);
    if (part[PART_BITS-1] != part[PART_BITS-2]) begin
      return {part[PART_BITS-1], {(SY_W - 1) {~part[PART_BITS-1]}}};
    end
    return part[SY_W-1:0];
  endfunction

  function automatic logic part_clips(input logic [PART_BITS-1:0] part);
    return part[PART_BITS-1] != part[PART_BITS-2];
  endfunction

  logic                   job_params_unused;

  // Fill context
  ctx_t                   fill_ctx_q;
  ctx_t                   start_ctx;
  logic                   start_any;
  logic                   fill_running_q;
  logic                   fill_flush;
  logic                   fill_take;
  job_params_t            start_params;
  job_params_t            fill_params;

  // Job shape
  logic     [   WL_W-1:0] last_wordline_q;
  logic     [    L_W-1:0] reflect_first_q;
  logic     [  GROUP_W:0] row_groups_q;
  logic     [ ADDR_W-1:0] pitch_q;
  ap_bank_t               last_triangle_q;

  // Request side
  logic     [        1:0] req_setup_q;
  logic                   req_pending_q;
  logic     [   WL_W-1:0] req_wordline_q;
  logic                   req_reflected_q;
  logic     [ ADDR_W-1:0] native_addr_q;
  logic     [ ADDR_W-1:0] reflected_addr_q;
  logic     [ ADDR_W-1:0] native_step_addr;
  logic     [ ADDR_W-1:0] reflected_step_addr;
  logic     [ ADDR_W-1:0] reflected_top_addr;
  logic     [ ADDR_W-1:0] req_next_addr;
  logic                   req_valid_q;
  logic     [ ADDR_W-1:0] req_addr_q;
  logic     [BEATS_W-1:0] req_beats_q;
  logic                   req_load;
  group_t                 req_group;
  logic                   req_reflect_next;
  ap_bank_t               req_triangle_q;
  ap_bank_t               req_triangle_next;
  logic                   req_triangle_end;
  logic     [ ADDR_W-1:0] start_base;
  logic     [ ADDR_W-1:0] start_pitch;
  logic     [ ADDR_W-1:0] next_base;
  logic     [ ADDR_W-1:0] next_pitch;

  // Data side
  logic                   data_active_q;
  logic     [   WL_W-1:0] data_wordline_q;
  logic                   data_reflected_q;
  group_t                 data_beat_q;
  logic                   data_accept;
  row_t                   data_row;
  group_t                 data_group;
  logic                   data_reflect_next;
  logic                   data_wordline_end;
  ap_bank_t               data_triangle_q;
  logic                   data_triangle_end;

  // Beat stage
  logic                   beat_valid_q;
  logic                   beat_wordline_end_q;
  logic                   beat_fill_end_q;
  logic     [   WL_W-1:0] beat_wordline_q;
  ap_bank_t               beat_bank_q;
  group_t                 beat_group_q;
  sy_word_t [  ELEMS-1:0] beat_word_q;
  logic     [  ELEMS-1:0] beat_re_en_q;
  logic     [  ELEMS-1:0] beat_im_en_q;
  logic                   beat_clip_q;
  sy_word_t [  ELEMS-1:0] element_word;
  logic     [  ELEMS-1:0] element_re_en;
  logic     [  ELEMS-1:0] element_im_en;
  logic     [  ELEMS-1:0] element_clip;
  group_t                 beat_group;
  sy_word_t [  ELEMS-1:0] beat_word;
  logic     [  ELEMS-1:0] beat_re_en;
  logic     [  ELEMS-1:0] beat_im_en;
  logic                   beat_clip;

  // Line and output
  sy_line_t               line_q;
  logic                   line_clear;
  logic                   emit_q;
  logic                   emit_last_q;
  logic     [   WL_W-1:0] emit_wordline_q;
  ap_bank_t               emit_bank_q;
  logic                   fill_done_q;
  logic     [CONTEXTS-1:0] fill_saturated_q;

  assign job_params_unused = ^job_params;

  // A start is taken while no fill runs, or in the cycle the running one is
  // flushed or gives its done pulse. The job controller never starts a
  // second fill before the first ends, and the checker flags it.
  always_comb begin
    start_ctx = '0;
    for (int ctx = CONTEXTS - 1; ctx >= 0; ctx--) begin
      if (fill_start[ctx] && !job_flush[ctx]) begin
        start_ctx = ctx_t'(ctx);
      end
    end
  end

  assign start_any    = |(fill_start & ~job_flush);
  assign fill_flush   = job_flush[fill_ctx_q];
  assign fill_take    = start_any && (!fill_running_q || fill_flush || fill_done_q);
  assign start_params = job_params[start_ctx];
  assign fill_params  = job_params[fill_ctx_q];

  logic params_unused;

  assign params_unused = ^{start_params, fill_params};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ctx_q     <= '0;
      fill_running_q <= 1'b0;
    end else if (fill_take) begin
      fill_ctx_q     <= start_ctx;
      fill_running_q <= 1'b1;
    end else if (fill_flush || fill_done_q) begin
      fill_running_q <= 1'b0;
    end
  end

  // Job shape, taken at the start of the fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wordline_q <= '0;
      reflect_first_q <= '0;
      row_groups_q    <= '0;
      last_triangle_q <= '0;
    end else if (fill_take) begin
      last_wordline_q <= (start_params.sig_len >= L_W'(HALF)) ? WL_W'(HALF - 1)
                                                            : WL_W'(start_params.sig_len - L_W'(1));
      reflect_first_q <= L_W'(LANES) - start_params.sig_len;
      row_groups_q <= (GROUP_W + 1)'((start_params.sig_len + L_W'(ELEMS - 1)) >> ELEM_W);
      last_triangle_q <= (start_params.num_aps == '0) ? '0
                                                      : AP_BANK_W'(start_params.num_aps - 1'b1);
    end
  end

  // Row requests. The next request is prepared in the cycle after the
  // handshake, so the DMA's ready never reaches the address adders. One
  // request every two cycles is far more than the rows need.
  assign req_group = wordline_group(req_wordline_q[WL_W-1:ELEM_W], req_reflected_q);
  assign req_reflect_next = !req_reflected_q && (L_W'(req_wordline_q) >= reflect_first_q);
  assign req_load = req_pending_q && !req_valid_q;
  assign req_triangle_end = (req_wordline_q == last_wordline_q) && !req_reflect_next;
  assign req_triangle_next = req_triangle_q + 1'b1;

  // Σ_y base and pitch of a triangle: its AP's record for a cell-free job,
  // the descriptor's own fields otherwise
  assign start_base  = (start_params.num_aps != '0) ? start_params.aps[0].sy_base
                                                    : start_params.sy_base;
  assign start_pitch = (start_params.num_aps != '0) ? start_params.aps[0].sy_pitch
                                                    : start_params.sy_pitch;
  assign next_base   = fill_params.aps[req_triangle_next].sy_base;
  assign next_pitch  = fill_params.aps[req_triangle_next].sy_pitch;

  // Row addresses. The adders see only flops, and the start and the
  // handshake only pick their results. Row LANES-1 is reached in two setup
  // steps, up by LANES rows and down by one.
  assign native_step_addr = native_addr_q + pitch_q;
  assign reflected_step_addr = reflected_addr_q - pitch_q;
  assign reflected_top_addr = reflected_addr_q + (pitch_q << ROW_W);
  assign req_next_addr       = (req_reflected_q ? reflected_addr_q : native_addr_q)
                             + ADDR_W'({req_group, BEAT_SHIFT'(0)});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_setup_q      <= '0;
      req_pending_q    <= 1'b0;
      req_wordline_q   <= '0;
      req_reflected_q  <= 1'b0;
      native_addr_q    <= '0;
      reflected_addr_q <= '0;
      pitch_q          <= '0;
      req_triangle_q   <= '0;
    end else if (fill_take) begin
      req_setup_q      <= 2'b01;
      req_pending_q    <= 1'b0;
      req_wordline_q   <= '0;
      req_reflected_q  <= 1'b0;
      native_addr_q    <= start_base;
      reflected_addr_q <= start_base;
      pitch_q          <= start_pitch;
      req_triangle_q   <= '0;
    end else if (fill_flush) begin
      req_setup_q   <= '0;
      req_pending_q <= 1'b0;
    end else if (req_setup_q[0]) begin
      req_setup_q      <= 2'b10;
      reflected_addr_q <= reflected_top_addr;
    end else if (req_setup_q[1]) begin
      req_setup_q      <= 2'b00;
      req_pending_q    <= 1'b1;
      reflected_addr_q <= reflected_step_addr;
    end else if (req_load) begin
      if (req_reflect_next) begin
        req_reflected_q <= 1'b1;
      end else begin
        req_reflected_q  <= 1'b0;
        req_wordline_q   <= req_wordline_q + WL_W'(1);
        native_addr_q    <= native_step_addr;
        reflected_addr_q <= reflected_step_addr;
        if (req_triangle_end) begin
          req_pending_q <= 1'b0;
        end
        // Next triangle: its own base and pitch, and the two setup steps
        if (req_triangle_end && (req_triangle_q != last_triangle_q)) begin
          req_setup_q      <= 2'b01;
          req_wordline_q   <= '0;
          req_triangle_q   <= req_triangle_next;
          native_addr_q    <= next_base;
          reflected_addr_q <= next_base;
          pitch_q          <= next_pitch;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_addr_q  <= '0;
      req_beats_q <= '0;
    end else if (fill_flush || fill_take) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
      req_addr_q  <= req_next_addr;
      req_beats_q <= BEATS_W'(row_groups_q - (GROUP_W + 1)'(req_group));
    end else if (sy_req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  assign sy_req_valid      = req_valid_q;
  assign sy_req_addr       = req_addr_q;
  assign sy_req_beats      = req_beats_q;
  assign sy_req_ctx        = fill_ctx_q;

  // Data rows arrive in request order
  assign sy_data_ready     = data_active_q;
  assign data_accept       = sy_data_valid && data_active_q;
  assign data_row          = wordline_row(data_wordline_q, data_reflected_q);
  assign data_group        = data_row[ROW_W-1:ELEM_W] + data_beat_q;
  assign data_reflect_next = !data_reflected_q && (L_W'(data_wordline_q) >= reflect_first_q);
  assign data_wordline_end = sy_data_last && !data_reflect_next;
  assign data_triangle_end = data_wordline_end && (data_wordline_q == last_wordline_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_active_q    <= 1'b0;
      data_wordline_q  <= '0;
      data_reflected_q <= 1'b0;
      data_beat_q      <= '0;
      data_triangle_q  <= '0;
    end else if (fill_take) begin
      data_active_q    <= 1'b1;
      data_wordline_q  <= '0;
      data_reflected_q <= 1'b0;
      data_beat_q      <= '0;
      data_triangle_q  <= '0;
    end else if (fill_flush) begin
      data_active_q <= 1'b0;
    end else if (data_accept) begin
      if (!sy_data_last) begin
        data_beat_q <= data_beat_q + GROUP_W'(1);
      end else if (data_reflect_next) begin
        data_beat_q      <= '0;
        data_reflected_q <= 1'b1;
      end else begin
        data_beat_q      <= '0;
        data_reflected_q <= 1'b0;
        data_wordline_q  <= data_wordline_q + WL_W'(1);
        if (data_wordline_q == last_wordline_q) begin
          data_wordline_q <= '0;
          data_triangle_q <= data_triangle_q + 1'b1;
          if (data_triangle_q == last_triangle_q) begin
            data_active_q <= 1'b0;
          end
        end
      end
    end
  end

  // Element masks and saturation. The diagonal of a reflected row goes to
  // the imaginary half of its lane.
  for (genvar element = 0; element < ELEMS; element++) begin : g_element
    logic [PART_BITS-1:0] part_re;
    logic [PART_BITS-1:0] part_im;
    row_t                 column;
    logic                 present;
    logic                 diagonal;

    assign part_re  = sy_data[ELEM_BITS*element+:PART_BITS];
    assign part_im  = sy_data[ELEM_BITS*element+PART_BITS+:PART_BITS];
    assign column   = {data_group, ELEM_W'(element)};
    assign present  = (column >= data_row) && (L_W'(column) < fill_params.sig_len);
    assign diagonal = (column == data_row);

    always_comb begin
      if (diagonal && data_reflected_q) begin
        element_word[element].re = '0;
        element_word[element].im = saturate_part(part_re);
        element_re_en[element]   = 1'b0;
        element_im_en[element]   = present;
        element_clip[element]    = present && part_clips(part_re);
      end else begin
        element_word[element].re = saturate_part(part_re);
        element_word[element].im = saturate_part(part_im);
        element_re_en[element] = present;
        element_im_en[element] = present && !diagonal;
        element_clip[element] = present &&
            (part_clips(part_re) || (!diagonal && part_clips(part_im)));
      end
    end
  end

  // A reflected row lands in the lanes mirrored about the middle of the
  // array, so its beat goes to the mirrored lane group in reverse order.
  assign beat_group = data_reflected_q ? ~data_group : data_group;
  assign beat_clip  = |element_clip;

  for (genvar slot = 0; slot < ELEMS; slot++) begin : g_slot
    assign beat_word[slot]  = data_reflected_q ? element_word[ELEMS-1-slot] : element_word[slot];
    assign beat_re_en[slot] = data_reflected_q ? element_re_en[ELEMS-1-slot] : element_re_en[slot];
    assign beat_im_en[slot] = data_reflected_q ? element_im_en[ELEMS-1-slot] : element_im_en[slot];
  end

  // Beat stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q        <= 1'b0;
      beat_wordline_end_q <= 1'b0;
      beat_fill_end_q     <= 1'b0;
    end else begin
      beat_valid_q <= data_accept && !fill_flush;
      beat_wordline_end_q <= data_accept && data_wordline_end;
      beat_fill_end_q <= data_accept && data_triangle_end && (data_triangle_q == last_triangle_q);
    end
  end

  always_ff @(posedge clk) begin
    if (data_accept) begin
      beat_wordline_q <= data_wordline_q;
      beat_bank_q     <= job_bank(fill_ctx_q, data_triangle_q);
      beat_group_q    <= beat_group;
      beat_word_q     <= beat_word;
      beat_re_en_q    <= beat_re_en;
      beat_im_en_q    <= beat_im_en;
      beat_clip_q     <= beat_clip;
    end
  end

  // Line register, cleared behind each wordline. A fill's start clears it
  // ahead of a beat still in the beat stage, which can only belong to a fill
  // flushed in this cycle.
  assign line_clear = emit_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned SLOT = lane % ELEMS;
    localparam group_t GROUP = group_t'(lane / ELEMS);

    logic hit;

    assign hit = beat_valid_q && (beat_group_q == GROUP);

    always_ff @(posedge clk) begin
      if (fill_take) begin
        line_q[lane].re <= '0;
      end else if (hit && beat_re_en_q[SLOT]) begin
        line_q[lane].re <= beat_word_q[SLOT].re;
      end else if (line_clear) begin
        line_q[lane].re <= '0;
      end
    end

    always_ff @(posedge clk) begin
      if (fill_take) begin
        line_q[lane].im <= '0;
      end else if (hit && beat_im_en_q[SLOT]) begin
        line_q[lane].im <= beat_word_q[SLOT].im;
      end else if (line_clear) begin
        line_q[lane].im <= '0;
      end
    end
  end

  // Wordline write and completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_q          <= 1'b0;
      emit_last_q     <= 1'b0;
      emit_wordline_q <= '0;
      emit_bank_q     <= '0;
      fill_done_q     <= 1'b0;
    end else begin
      emit_q      <= beat_valid_q && beat_wordline_end_q && !fill_flush;
      fill_done_q <= emit_q && emit_last_q && !fill_flush;
      if (beat_valid_q && beat_wordline_end_q) begin
        emit_last_q     <= beat_fill_end_q;
        emit_wordline_q <= beat_wordline_q;
        emit_bank_q     <= beat_bank_q;
      end
    end
  end

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_saturated_q[ctx] <= 1'b0;
      end else if (fill_start[ctx]) begin
        fill_saturated_q[ctx] <= 1'b0;
      end else if (beat_valid_q && beat_clip_q && (fill_ctx_q == ctx_t'(ctx))) begin
        fill_saturated_q[ctx] <= 1'b1;
      end
    end

    assign fill_done[ctx] = fill_done_q && (fill_ctx_q == ctx_t'(ctx));
  end : g_ctx

  assign sy_wr_valid    = emit_q;
  assign sy_wr_bank     = emit_bank_q;
  assign sy_wr_wordline = emit_wordline_q;
  assign sy_wr_line     = line_q;
  assign fill_saturated = fill_saturated_q;

  // Busy from the fill start until its done pulse is out
  assign fill_busy = (req_setup_q != '0) || req_pending_q || req_valid_q || data_active_q
                  || beat_valid_q || beat_wordline_end_q || beat_fill_end_q || emit_q
                  || fill_done_q;

endmodule
