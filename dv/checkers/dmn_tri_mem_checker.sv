// Bank isolation of a folded triangle memory, bound to every dmn_tri_mem
module dmn_tri_mem_checker
  import dmn_pkg::*;
#(
  parameter int unsigned BANKS = 1,
  parameter int unsigned RAM_ADDR_W = 1
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic   [BANKS-1:0]                   flags_clear,
  input token_t                               rd_token,
  input logic                                 rd_from_ram,
  input logic   [RAM_ADDR_W-1:0]              rd_address,
  input logic                                 wr_valid,
  input ap_bank_t                             wr_bank,
  input logic   [RAM_ADDR_W-1:0]              wr_address,
  input logic   [BANKS-1:0][HALF-1:0]         written_q
);

  localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  if (BANKS > 1) begin : g_banks
    // The bank bits of the RAM address are the token's own
    read_own_triangle :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_from_ram |-> rd_address[RAM_ADDR_W-1-:BANK_SEL_W] == BANK_SEL_W'(rd_token.ap_bank))
    else begin
      failures++;
      $error("dmn_tri_mem_checker: a token of bank %0d read another bank's triangle",
             rd_token.ap_bank);
    end

    write_own_triangle :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr_address[RAM_ADDR_W-1-:BANK_SEL_W] == BANK_SEL_W'(wr_bank))
    else begin
      failures++;
      $error("dmn_tri_mem_checker: a write of bank %0d went to another bank's triangle",
             wr_bank);
    end

    // A written flag is set only by a write of its own bank
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      flag_own_bank :
      assert property (@(posedge clk) disable iff (!rst_n) ((written_q[bank] & ~$past(
          written_q[bank]
      )) != '0) |-> $past(
          wr_valid && int'(wr_bank) == bank && !flags_clear[bank]
      ))
      else begin
        failures++;
        $error("dmn_tri_mem_checker: written flag of bank %0d set by another", bank);
      end

      flags_clear_own_bank :
      assert property (@(posedge clk) disable iff (!rst_n) ((~written_q[bank] & $past(
          written_q[bank]
      )) != '0) |-> $past(
          flags_clear[bank]
      ))
      else begin
        failures++;
        $error("dmn_tri_mem_checker: written flags of bank %0d cleared by another", bank);
      end
    end
  end

endmodule
