// Role of one lane in a folded-triangle wordline, and whether its element is present
module dmn_lane_role
  import dmn_pkg::*;
#(
  parameter int unsigned LANE = 0
) (
  // verilator lint_off UNUSEDSIGNAL
  input  token_t           token,
  // verilator lint_on UNUSEDSIGNAL
  input  logic   [L_W-1:0] num_rows,
  output logic             role_native,
  output logic             role_reflected,
  output logic             role_diagonal,
  output logic             role_present,
  output logic             role_present_im
);

  localparam int unsigned PARTNER = LANES - 1 - LANE;

  logic             per_wordline;
  logic [ROW_W-1:0] row_native;
  logic [ROW_W-1:0] row_reflected;

  assign per_wordline = token.mode != PASS_FINAL;
  assign row_native = ROW_W'(token.wordline);
  assign row_reflected = ROW_W'(LANES - 1) - ROW_W'(token.wordline);

  // The finalize and c tokens address every column at once. In the lowest
  // and the upper lanes some comparisons fold to constants.
  // verilator lint_off CMPCONST
  // verilator lint_off UNSIGNED
  always_comb begin
    role_native = 1'b1;
    role_reflected = 1'b0;
    role_diagonal = 1'b0;
    role_present = L_W'(LANE) < num_rows;
    role_present_im = 1'b0;
    if (per_wordline) begin
      role_native = ROW_W'(LANE) > row_native;
      role_reflected = ROW_W'(LANE) < row_native;
      role_diagonal = ROW_W'(LANE) == row_native;
      if (role_reflected) begin
        role_present = L_W'(PARTNER) < num_rows;
      end else if (role_diagonal) begin
        role_present = L_W'(row_native) < num_rows;
        role_present_im = L_W'(row_reflected) < num_rows;
      end else begin
        role_present = (L_W'(LANE) < num_rows) && (L_W'(row_native) < num_rows);
      end
    end
  end
  // verilator lint_on UNSIGNED
  // verilator lint_on CMPCONST

endmodule
