// Folded triangle memory for one Hermitian matrix (Σ⁻¹ or Σ_y).
// Wordline w holds row w natively in lanes w and up and row LANES-1-w reflected
// into lanes below w, with both real diagonals sharing lane w. A read token gives
// every lane its stored word, the conjugate mirror and its role two cycles later.
// The Σ⁻¹ instance keeps a written flag per wordline and serves a wordline that
// was not written since the last clear from the flag instead of the RAM. With
// several banks each one has its own triangle in one deeper RAM, addressed by
// the token's bank in the top address bits.
module dmn_tri_mem
  import dmn_pkg::*;
#(
  parameter int unsigned PART_W   = SI_W,
  parameter bit          TWO_PORT = 1'b1,
  // Shadows the package value on purpose, so that a unit can be built for one context
  // verilator lint_off VARHIDDEN
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  parameter int unsigned BANKS    = dmn_pkg::NBANKS
  // verilator lint_on VARHIDDEN
) (
  input  logic                                                clk,
  input  logic                                                rst_n,
  input  logic   [    CONTEXTS-1:0]                           flush,
  input  logic   [       BANKS-1:0]                           flags_clear,
  input  logic                                                ram_quiet = 1'b0,
  input  logic   [       BANKS-1:0][         L_W-1:0]         num_rows,
  input  logic   [       BANKS-1:0][INV_SIGMA2_W-1:0]         inv_sigma2,
  // read token and lane operands
  input  token_t                                              rd_token,
  output token_t                                              lane_token,
  output logic   [       LANES-1:0][           1:0][PART_W-1:0] lane_word,
  output logic   [       LANES-1:0][      PART_W:0]             lane_mirror_im,
  output logic   [       LANES-1:0]                             lane_native,
  output logic   [       LANES-1:0]                             lane_reflected,
  output logic   [       LANES-1:0]                             lane_diagonal,
  output logic   [       LANES-1:0]                             lane_present,
  output logic   [       LANES-1:0]                             lane_present_im,
  // whole-wordline write
  input  logic                                                wr_valid,
  input  ap_bank_t                                            wr_bank,
  input  logic   [        WL_W-1:0]                           wr_wordline,
  input  logic   [       LANES-1:0][           1:0][PART_W-1:0] wr_line,
  output logic   [       BANKS-1:0][        HALF-1:0]         written,
  // a read token in the read or output stage
  output logic                                                inflight
);

  localparam int unsigned LINE_W = LANES * 2 * PART_W;
  localparam int unsigned DEPTH = HALF * BANKS;
  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);
  localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // RAM address: the bank above the wordline
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [RAM_ADDR_W-1:0] ram_address(ap_bank_t bank,
                                                         logic [WL_W-1:0] wordline);
    if (BANKS > 1) begin
      return RAM_ADDR_W'({BANK_SEL_W'(bank), wordline});
    end
    return RAM_ADDR_W'(wordline);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic int unsigned bank_index(ap_bank_t bank);
    return (BANKS > 1) ? int'(bank) : 0;
  endfunction

  logic   [LINE_W-1:0] ram_rd_data;
  logic                rd_from_ram;
  logic                served_q;
  token_t              token_q;

  // Written flags, one set per bank
  logic [BANKS-1:0][HALF-1:0] written_q;

  if (TWO_PORT) begin : g_flags
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          written_q[bank] <= '0;
        end else if (flags_clear[bank]) begin
          written_q[bank] <= '0;
        end else if (wr_valid && bank_index(wr_bank) == bank) begin
          written_q[bank][wr_wordline] <= 1'b1;
        end
      end
    end
  end else begin : g_no_flags
    // A single-port triangle is filled from outside and never served from flags
    // verilator lint_off UNUSEDSIGNAL
    logic unused_flags;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_flags = |flags_clear;
    assign written_q = '1;
  end

  assign written = written_q;
  assign rd_from_ram = rd_token.valid && written_q[bank_index(rd_token.ap_bank)][rd_token.wordline];

  logic [RAM_ADDR_W-1:0] rd_address;
  logic [RAM_ADDR_W-1:0] wr_address;

  assign rd_address = ram_address(rd_token.ap_bank, rd_token.wordline);
  assign wr_address = ram_address(wr_bank, wr_wordline);

  // RAM
  if (TWO_PORT) begin : g_ram_1r1w
    dmn_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(LINE_W)
    ) u_ram (
      .clk      (clk),
      .ram_quiet(ram_quiet),
      .rd_en    (rd_from_ram),
      .rd_addr  (rd_address),
      .rd_data  (ram_rd_data),
      .wr_en    (wr_valid),
      .wr_addr  (wr_address),
      .wr_data  (wr_line)
    );
  end else begin : g_ram_1rw
    logic              ram_en;
    logic [RAM_ADDR_W-1:0] ram_addr;

    assign ram_en   = wr_valid || rd_from_ram;
    assign ram_addr = wr_valid ? wr_address : rd_address;

    dmn_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(LINE_W)
    ) u_ram (
      .clk      (clk),
      .ram_quiet(ram_quiet),
      .ram_en   (ram_en),
      .ram_we   (wr_valid),
      .ram_addr (ram_addr),
      .ram_wdata(wr_line),
      .ram_rdata(ram_rd_data)
    );
  end

  // Read stage: token follows the RAM access
  token_t [1:0] token_stage;

  dmn_token_pipe #(
      .DEPTH   (2),
      .CONTEXTS(CONTEXTS)
  ) u_token (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .in_token   (rd_token),
    .stage_token(token_stage),
    .inflight   (inflight)
  );

  assign token_q = token_stage[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= 1'b0;
    end else if (rd_token.valid) begin
      served_q <= !rd_from_ram;
    end
  end

  // Value of an unwritten wordline: I/σ² in fused passes, zero otherwise.
  // The role and the identity follow the bank of the token being served.
  logic [PART_W-1:0] identity_part;
  logic [   L_W-1:0] token_rows;

  assign token_rows = num_rows[bank_index(token_q.ap_bank)];

  if (TWO_PORT) begin : g_identity
    assign identity_part = PART_W'({inv_sigma2[bank_index(token_q.ap_bank)], 4'b0000});
  end else begin : g_no_identity
    // verilator lint_off UNUSEDSIGNAL
    logic unused_identity;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_identity = ^inv_sigma2;
    assign identity_part   = '0;
  end

  // Output stage, one register per lane held while the lane is absent
  assign lane_token = token_stage[1];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                   read_native;
    logic                   read_reflected;
    logic                   read_diagonal;
    logic                   read_present;
    logic                   read_present_im;
    logic [1:0][PART_W-1:0] served_word;
    logic [1:0][PART_W-1:0] read_word;
    logic [1:0][PART_W-1:0] word_q;
    logic                   native_q;
    logic                   reflected_q;
    logic                   diagonal_q;
    logic                   present_q;
    logic                   present_im_q;

    dmn_lane_role #(
        .LANE(lane)
    ) u_role (
      .token          (token_q),
      .num_rows       (token_rows),
      .role_native    (read_native),
      .role_reflected (read_reflected),
      .role_diagonal  (read_diagonal),
      .role_present   (read_present),
      .role_present_im(read_present_im)
    );

    always_comb begin
      served_word = '0;
      if (read_diagonal && token_q.mode == PASS_FUSED) begin
        served_word[0] = read_present ? identity_part : '0;
        served_word[1] = read_present_im ? identity_part : '0;
      end
    end

    assign read_word = served_q ? served_word : ram_rd_data[lane*2*PART_W+:2*PART_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_q <= '0;
        native_q <= 1'b0;
        reflected_q <= 1'b0;
        diagonal_q <= 1'b0;
        present_q <= 1'b0;
        present_im_q <= 1'b0;
      end else if (token_q.valid) begin
        native_q <= read_native;
        reflected_q <= read_reflected;
        diagonal_q <= read_diagonal;
        present_q <= read_present;
        present_im_q <= read_present_im;
        if (read_present) begin
          word_q <= read_word;
        end
      end
    end

    // Conjugate mirror, whose real half is the word's; the two halves of the
    // diagonal word are both real
    assign lane_mirror_im[lane] = diagonal_q ? (PART_W + 1)'($signed(
        word_q[1]
    )) : -(PART_W + 1)'($signed(
        word_q[1]
    ));

    assign lane_word[lane] = word_q;
    assign lane_native[lane] = native_q;
    assign lane_reflected[lane] = reflected_q;
    assign lane_diagonal[lane] = diagonal_q;
    assign lane_present[lane] = present_q;
    assign lane_present_im[lane] = present_im_q;
  end

endmodule
