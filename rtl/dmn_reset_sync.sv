// Reset synchronizer: asynchronous assertion, release after two clock edges
module dmn_reset_sync (
  input  logic clk,
  input  logic rst_n_async,
  output logic rst_n_sync
);

  logic [1:0] sync_stage_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_stage_q <= '0;
    end else begin
      sync_stage_q <= {sync_stage_q[0], 1'b1};
    end
  end

  assign rst_n_sync = sync_stage_q[1];

endmodule
