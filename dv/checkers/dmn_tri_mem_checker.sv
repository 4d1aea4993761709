// Context isolation of a folded triangle memory, bound to every dmn_tri_mem
module dmn_tri_mem_checker
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = 1,
  parameter int unsigned RAM_ADDR_W = 1
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic   [CONTEXTS-1:0]                flags_clear,
  input token_t                               rd_token,
  input logic                                 rd_from_ram,
  input logic   [RAM_ADDR_W-1:0]              rd_address,
  input logic                                 wr_valid,
  input ctx_t                                 wr_ctx,
  input logic   [RAM_ADDR_W-1:0]              wr_address,
  input logic   [CONTEXTS-1:0][HALF-1:0]      written_q
);

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  if (CONTEXTS > 1) begin : g_contexts
    // The context bit of the RAM address is the token's own
    read_own_triangle :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_from_ram |-> rd_address[RAM_ADDR_W-1] == rd_token.ctx)
    else begin
      failures++;
      $error("dmn_tri_mem_checker: a token of context %0d read another context's triangle",
             rd_token.ctx);
    end

    write_own_triangle :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr_address[RAM_ADDR_W-1] == wr_ctx)
    else begin
      failures++;
      $error("dmn_tri_mem_checker: a write of context %0d went to another context's triangle",
             wr_ctx);
    end

    // A written flag is set only by a write of its own context
    for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
      flag_own_context :
      assert property (@(posedge clk) disable iff (!rst_n) ((written_q[ctx] & ~$past(
          written_q[ctx]
      )) != '0) |-> $past(
          wr_valid && int'(wr_ctx) == ctx && !flags_clear[ctx]
      ))
      else begin
        failures++;
        $error("dmn_tri_mem_checker: written flag of context %0d set by another", ctx);
      end

      flags_clear_own_context :
      assert property (@(posedge clk) disable iff (!rst_n) ((~written_q[ctx] & $past(
          written_q[ctx]
      )) != '0) |-> $past(
          flags_clear[ctx]
      ))
      else begin
        failures++;
        $error("dmn_tri_mem_checker: written flags of context %0d cleared by another", ctx);
      end
    end
  end

endmodule
