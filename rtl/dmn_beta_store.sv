// β store: one column of K_MAX β entries per bank
//
// The β loader writes a bank while its job fills, and the sequencer of the
// context that holds a bank reads it during the sweeps. Each bank answers
// the read of its holder only, with the word at that context's user one
// cycle later; a bank that nobody holds reads as zero and its RAM stays idle.
// Writes win over reads, which never meet in one bank because a job's fill
// ends before its sweeps start.
module dmn_beta_store
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input  logic                                   clk,
  input  logic       [  NBANKS-1:0]              beta_ram_quiet,
  input  bank_mask_t [CONTEXTS-1:0]              banks_held,
  input  logic                                   beta_wr_valid,
  input  ap_bank_t                               beta_wr_bank,
  input  logic                      [USER_W-1:0] beta_wr_user,
  input  beta_t                                  beta_wr_data,
  input  logic       [CONTEXTS-1:0]              beta_rd_valid,
  input  logic       [CONTEXTS-1:0][USER_W-1:0]  beta_rd_user,
  output beta_t      [  NBANKS-1:0]              beta_rd_data
);

  logic banks_unused;

  assign banks_unused = ^banks_held;

  for (genvar bank = 0; bank < NBANKS; bank++) begin : g_bank
    logic              held;
    ctx_t              holder;
    logic              write;
    logic              read;
    logic [USER_W-1:0] ram_addr;
    beta_t             ram_rdata;

    // Holder of the bank
    always_comb begin
      held   = 1'b0;
      holder = '0;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (banks_held[ctx][bank]) begin
          held   = 1'b1;
          holder = ctx_t'(ctx);
        end
      end
    end

    assign write    = beta_wr_valid && (beta_wr_bank == ap_bank_t'(bank));
    assign read     = held && beta_rd_valid[holder];
    assign ram_addr = write ? beta_wr_user : beta_rd_user[holder];

    dmn_ram_1rw #(
      .DEPTH(K_MAX),
      .WIDTH(BETA_W)
    ) u_ram (
      .clk      (clk),
      .ram_quiet(beta_ram_quiet[bank]),
      .ram_en   (write || read),
      .ram_we   (write),
      .ram_addr (ram_addr),
      .ram_wdata(beta_wr_data),
      .ram_rdata(ram_rdata)
    );

    assign beta_rd_data[bank] = held ? ram_rdata : '0;
  end : g_bank

endmodule
