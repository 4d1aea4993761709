// Checker binds for the datapath units

bind dmn_token_pipe dmn_token_pipe_checker #(
    .DEPTH   (DEPTH),
    .CONTEXTS(CONTEXTS)
) u_token_pipe_checker (
  .clk      (clk),
  .rst_n    (rst_n),
  .flush    (flush),
  .in_token (in_token),
  .valid_q  (valid_q),
  .payload_q(payload_q)
);

bind dmn_tri_mem dmn_tri_mem_checker #(
    .BANKS     (BANKS),
    .RAM_ADDR_W(RAM_ADDR_W)
) u_tri_mem_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .flags_clear(flags_clear),
  .rd_token   (rd_token),
  .rd_from_ram(rd_from_ram),
  .rd_address (rd_address),
  .wr_valid   (wr_valid),
  .wr_bank    (wr_bank),
  .wr_address (wr_address),
  .written_q  (written_q)
);

bind dmn_mac_column dmn_mac_column_checker #(
    .LANE    (LANE),
    .CONTEXTS(CONTEXTS),
    .BANKS   (BANKS),
    .ACC_W   (ACC_W),
    .ROWSUM_W(ROWSUM_W)
) u_column_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .acc_token  (acc_token),
  .sum_token  (sum_token),
  .acc_load   (acc_load),
  .rowsum_load(rowsum_load),
  .finalize   (finalize),
  .a_load     (a_load),
  .a_ctx      (a_ctx),
  .a_code_q   (a_code_q),
  .b_q        (b_q),
  .acc_q      (acc_q),
  .rowsum_q   (rowsum_q),
  .acc_held   (acc_held),
  .final_acc  (final_acc),
  .final_rowsum(final_rowsum)
);
