// One MAC column as the array reads its saturation flags, for equivalence
// proofs. The sequencer adds a flag to a job only outside IDLE, which no job
// reaches in the first cycle after reset, so the flags are shown from the
// second cycle on.
module dmn_mac_column_env
  import dmn_pkg::*;
#(
  localparam int unsigned MIRROR_W = SI_W + 1
) (
  input  logic                                         clk,
  input  logic                                         rst_n,
  input  logic    [CONTEXTS-1:0][L_W-1:0]              num_rows,
  input  token_t                                       acc_token,
  input  token_t                                       sum_token,
  input  logic    [    1:0][MIRROR_W-1:0]              own_mirror,
  input  logic                                         own_mirror_valid,
  input  logic    [    1:0][MIRROR_W-1:0]              partner_mirror,
  input  logic                                         partner_mirror_valid,
  input  t_word_t                                      row_sum,
  output logic    [CONTEXTS-1:0]                       b_saturated,
  input  logic                                         a_load,
  input  ctx_t                                         a_ctx,
  input  logic    [         1:0]                       a_code,
  output b_word_t [CONTEXTS-1:0]                       col_b,
  output logic    [CONTEXTS-1:0][    1:0]              col_code
);

  logic                started_q;
  logic [CONTEXTS-1:0] column_saturated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  dmn_mac_column u_column (
    .clk                 (clk),
    .rst_n               (rst_n),
    .num_rows            (num_rows),
    .acc_token           (acc_token),
    .sum_token           (sum_token),
    .own_mirror          (own_mirror),
    .own_mirror_valid    (own_mirror_valid),
    .partner_mirror      (partner_mirror),
    .partner_mirror_valid(partner_mirror_valid),
    .row_sum             (row_sum),
    .b_saturated         (column_saturated),
    .a_load              (a_load),
    .a_ctx               (a_ctx),
    .a_code              (a_code),
    .col_b               (col_b),
    .col_code            (col_code)
  );

  assign b_saturated = started_q ? column_saturated : '0;

endmodule
