// Descriptor fetch and field check, shared by the job contexts
//
// One context at a time owns this unit, from its fetch start to its decision
// after the check. We hold the ring head, request the descriptor at the head,
// collect its beats, check every field and hand the decoded parameters to the
// owning context, which latches them. A cell-free descriptor names an AP
// table, which we read through the same client right after the descriptor
// check and check record by record as its beats arrive. A fetch that a
// context abandons still consumes its descriptor.
module dmn_job_fetch
  import dmn_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  host_cfg_t           host_cfg,
  input  logic                ring_reset,
  input  logic                fetch_start,
  input  logic                fetch_begin,
  input  logic                fetch_request,
  input  logic                fetch_receive,
  input  logic                fetch_check,
  input  logic                fetch_abandon,
  input  logic                fetch_table,
  input  logic                table_receive,
  output logic                ring_has_work,
  output ring_ptr_t           ring_head,
  output logic                desc_last_beat,
  output logic                desc_legal,
  output logic [AP_WORD_B_W-1:0] desc_frames,
  output logic                table_last_beat,
  output logic                table_legal,
  output logic [31:0]         desc_tag,
  output job_params_t         desc_params,
  output logic                desc_req_valid,
  output logic [ADDR_W-1:0]   desc_req_addr,
  output logic [BEATS_W-1:0]  desc_req_beats,
  input  logic                desc_data_valid,
  output logic                desc_data_ready,
  input  logic [DATA_W-1:0]   desc_data,
  input  logic                desc_data_last
);

  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned DESC_W = DESC_BYTES * 8;

  ring_ptr_t fetch_ring_head_q;

  // A zero size is outside the legal range. We treat such a ring as empty
  // rather than let the head run past it.
  assign ring_has_work = (host_cfg.ring_size != '0) && (fetch_ring_head_q != host_cfg.ring_tail);
  assign ring_head = fetch_ring_head_q;

  // Descriptor capture
  logic [DESC_W-1:0] fetch_desc_q;
  logic [BEAT_W-1:0] fetch_beat_q;
  logic              fetch_complete_q;
  logic              desc_beat_take;
  desc_t             desc;

  assign desc = desc_t'(fetch_desc_q);
  assign desc_beat_take = fetch_receive && desc_data_valid;
  assign desc_last_beat = desc_beat_take && (fetch_beat_q == BEAT_W'(DESC_BEATS - 1));

  always_ff @(posedge clk) begin
    if (desc_beat_take) begin
      fetch_desc_q[DATA_W*fetch_beat_q+:DATA_W] <= desc_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_beat_q <= '0;
    end else if (fetch_begin) begin
      fetch_beat_q <= '0;
    end else if (desc_beat_take) begin
      fetch_beat_q <= fetch_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_complete_q <= 1'b0;
    end else if (fetch_begin) begin
      fetch_complete_q <= 1'b0;
    end else if (desc_last_beat) begin
      fetch_complete_q <= 1'b1;
    end
  end

  assign desc_tag = fetch_complete_q ? desc.job_tag : '0;

  // Field checks
  logic              check_users;
  logic              check_length;
  logic              check_antennas;
  logic              check_pitch;
  logic              check_align;
  logic              check_other;
  logic              check_aps;
  logic              fields_legal;
  logic              fetch_legal_q;
  logic [ADDR_W-1:0] pitch_min;
  logic [LOGK_W-1:0] desc_log2_users;
  logic [15:0]       desc_num_groups;
  logic [AP_WORD_B_W-1:0] desc_aps;
  logic              cell_free;

  assign pitch_min = ADDR_W'(desc.sig_len) << 2;

  // Users of the job, K / S; the capacity counts users
  assign desc_num_groups = desc.num_users >> desc.log2_sigs[LOG2_SIGS_W-1:0];

  // A cell-free job takes M, 1/σ², the sample shift and the Σ_y address from
  // its AP records, so those descriptor fields are not checked
  assign desc_aps  = desc.ap_word[AP_WORD_B_W-1:0];
  assign cell_free = desc_aps != '0;

  always_comb begin
    check_users = (desc.num_users >= 16'(K_MIN)) && (desc.num_users <= 16'(K_MAX))
               && ((desc.num_users & (desc.num_users - 1'b1)) == '0);
    check_length = (desc.sig_len >= 8'(L_MIN)) && (desc.sig_len <= 8'(L_MAX));
    check_antennas = cell_free
                  || ((desc.num_antennas >= 16'(M_MIN)) && (desc.num_antennas <= 16'(M_MAX)));
    check_pitch = cell_free || ((desc.sy_pitch[3:0] == '0) && (desc.sy_pitch >= pitch_min));
    check_align = (desc.sig_base[4:0] == '0) && (cell_free || (desc.sy_base[3:0] == '0))
               && (desc.list_base[3:0] == '0) && (desc.conv_base[3:0] == '0);
    check_aps = (desc_aps <= AP_WORD_B_W'(NBANKS))
             && (cell_free || (desc.ap_word[31:AP_WORD_B_W] == '0));
    check_other = (desc.sweep_limit != '0)
               && (cell_free || ((desc.inv_sigma2 != '0) && (desc.sample_shift <= 8'd7)))
               && (desc.log2_sigs <= 8'(LOG2_SIGS_MAX))
               && (desc.list_capacity <= desc_num_groups)
               && (desc.exit_threshold[63:GAMMA_W] == '0)
               && (desc.decision_threshold[63:GAMMA_W] == '0);
    fields_legal = check_users && check_length && check_antennas && check_pitch && check_align
                && check_aps && check_other;
  end

  always_comb begin
    desc_log2_users = '0;
    for (int unsigned bit_index = 0; bit_index <= USER_W; bit_index++) begin
      if (desc.num_users[bit_index]) begin
        desc_log2_users = LOGK_W'(bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_legal_q <= 1'b0;
    end else if (fetch_check) begin
      fetch_legal_q <= fields_legal;
    end
  end

  assign desc_legal = fetch_legal_q;

  // Frames the job takes in the sample variant, one per AP, also when B is
  // out of range
  assign desc_frames = cell_free ? desc_aps : AP_WORD_B_W'(1);

  // AP table: a header of two beats, then two beats per record
  localparam int unsigned TABLE_BEAT_W = 4;

  logic                    table_mode_q;
  logic [TABLE_BEAT_W-1:0] table_beat_q;
  logic                    table_bad_q;
  logic [ADDR_W-1:0]       table_beta_base_q;
  ap_params_t [NBANKS-1:0] table_aps_q;
  logic                    table_beat_take;
  logic                    table_header;
  logic                    table_upper;
  logic [TABLE_BEAT_W-2:0] table_record;
  logic                    table_beat_bad;
  ap_record_t              record_view;

  assign table_beat_take = table_receive && desc_data_valid;
  assign table_last_beat = table_beat_take
                        && (table_beat_q == TABLE_BEAT_W'(2 * 32'(desc_aps) + 1));
  assign table_header    = table_beat_q < TABLE_BEAT_W'(2);
  assign table_upper     = table_beat_q[0];
  assign table_record    = table_beat_q[TABLE_BEAT_W-1:1] - 1'b1;

  // Both halves of the record seen through one beat: the fields of bytes
  // 0x00 to 0x0f come from the lower copy, those of 0x10 to 0x1f from the
  // upper, so each is valid only on its own beat
  assign record_view = ap_record_t'({desc_data, desc_data});

  always_comb begin
    table_beat_bad = 1'b0;
    if (table_header) begin
      table_beat_bad = !table_upper && (desc_data[3:0] != '0);
    end else if (!table_upper) begin
      table_beat_bad = (record_view.num_antennas < 16'(M_MIN))
                    || (record_view.num_antennas > 16'(M_MAX))
                    || (record_view.inv_sigma2 == '0) || (record_view.sample_shift > 8'd7)
                    || (record_view.weight == '0) || (record_view.weight > WEIGHT_ONE);
    end else begin
      table_beat_bad = (record_view.sy_base[3:0] != '0) || (record_view.sy_pitch[3:0] != '0)
                    || (ADDR_W'(record_view.sy_pitch) < pitch_min);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_mode_q <= 1'b0;
      table_beat_q <= '0;
      table_bad_q  <= 1'b0;
    end else if (fetch_begin) begin
      table_mode_q <= 1'b0;
    end else if (fetch_table) begin
      table_mode_q <= 1'b1;
      table_beat_q <= '0;
      table_bad_q  <= 1'b0;
    end else if (table_beat_take) begin
      table_beat_q <= table_beat_q + 1'b1;
      table_bad_q  <= table_bad_q || table_beat_bad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_beta_base_q <= '0;
      table_aps_q       <= '0;
    end else if (fetch_table) begin
      table_beta_base_q <= '0;
      table_aps_q       <= '0;
    end else if (table_beat_take) begin
      if (table_header) begin
        if (!table_upper) begin
          table_beta_base_q <= desc_data[ADDR_W-1:0];
        end
      end else begin
        for (int unsigned ap = 0; ap < NBANKS; ap++) begin
          if (32'(table_record) == ap) begin
            if (!table_upper) begin
              table_aps_q[ap].num_antennas <= record_view.num_antennas[M_W-1:0];
              table_aps_q[ap].inv_m        <= record_view.inv_m;
              table_aps_q[ap].inv_sigma2   <= record_view.inv_sigma2;
              table_aps_q[ap].weight       <= record_view.weight;
              table_aps_q[ap].sample_shift <= record_view.sample_shift[3:0];
            end else begin
              table_aps_q[ap].sy_base  <= record_view.sy_base;
              table_aps_q[ap].sy_pitch <= record_view.sy_pitch;
            end
          end
        end
      end
    end
  end

  assign table_legal = !table_bad_q;

  // Decoded parameters; the owning context adds its ring pointer
  always_comb begin
    desc_params                    = '0;
    desc_params.job_tag            = desc.job_tag;
    desc_params.num_users          = desc.num_users[K_W-1:0];
    desc_params.log2_users         = desc_log2_users;
    desc_params.log2_sigs          = desc.log2_sigs[LOG2_SIGS_W-1:0];
    desc_params.sig_len            = desc.sig_len[L_W-1:0];
    desc_params.sweep_limit        = desc.sweep_limit;
    desc_params.num_antennas       = desc.num_antennas[M_W-1:0];
    desc_params.inv_m              = desc.inv_m;
    desc_params.inv_sigma2         = desc.inv_sigma2;
    desc_params.sample_shift       = desc.sample_shift[3:0];
    desc_params.sig_tag            = desc.sig_tag;
    desc_params.sig_base           = desc.sig_base;
    desc_params.sy_base            = desc.sy_base;
    desc_params.sy_pitch           = desc.sy_pitch;
    desc_params.list_base          = desc.list_base;
    desc_params.list_capacity      = desc.list_capacity[USER_W:0];
    desc_params.conv_base          = desc.conv_base;
    desc_params.exit_threshold     = desc.exit_threshold[GAMMA_W-1:0];
    desc_params.decision_threshold = desc.decision_threshold[GAMMA_W-1:0];
    desc_params.num_aps            = APS_W'(desc_aps);
    if (cell_free) begin
      desc_params.beta_base = table_beta_base_q;
      for (int unsigned ap = 0; ap < NBANKS; ap++) begin
        desc_params.aps[ap] = table_aps_q[ap];
      end
    end else begin
      desc_params.aps[0].num_antennas = desc.num_antennas[M_W-1:0];
      desc_params.aps[0].inv_m        = desc.inv_m;
      desc_params.aps[0].inv_sigma2   = desc.inv_sigma2;
      desc_params.aps[0].weight       = WEIGHT_ONE;
      desc_params.aps[0].sample_shift = desc.sample_shift[3:0];
      desc_params.aps[0].sy_base      = desc.sy_base;
      desc_params.aps[0].sy_pitch     = desc.sy_pitch;
    end
  end

  // Ring head. A fetch that ends early still consumes its descriptor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ring_head_q <= '0;
    end else if (ring_reset) begin
      fetch_ring_head_q <= '0;
    end else if (desc_last_beat || fetch_abandon) begin
      fetch_ring_head_q <= ring_next(fetch_ring_head_q, host_cfg.ring_size);
    end
  end

  // Descriptor read client
  logic              fetch_req_valid_q;
  logic [ADDR_W-1:0] fetch_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_req_valid_q <= 1'b0;
    end else begin
      fetch_req_valid_q <= fetch_request;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_addr_q <= '0;
    end else if (fetch_start) begin
      fetch_addr_q <= host_cfg.ring_base + (ADDR_W'(fetch_ring_head_q.index) << 6);
    end
  end

  assign desc_req_valid  = fetch_req_valid_q;
  assign desc_req_addr   = table_mode_q ? {desc.ap_word[31:AP_WORD_B_W], AP_WORD_B_W'(0)}
                                        : fetch_addr_q;
  assign desc_req_beats  = table_mode_q ? BEATS_W'(2 * 32'(desc_aps) + 2)
                                        : BEATS_W'(DESC_BEATS);
  // Beats outside a fetch can only be leftovers of a flushed read
  assign desc_data_ready = 1'b1;

  logic unused_inputs;
  assign unused_inputs = ^{desc_data_last, record_view.reserved_18, record_view.reserved_0c,
                           record_view.reserved_0b,
                           host_cfg.enable, host_cfg.stream_enable, host_cfg.cq_base,
                           host_cfg.cq_size, host_cfg.cq_head};

endmodule
