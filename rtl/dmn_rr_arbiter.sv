// Round-robin arbiter with the data mux of the winner. The search starts
// after the last client granted. The pick and its data do not wait for the
// enable, which only qualifies the grant.
module dmn_rr_arbiter #(
  parameter  int unsigned CLIENTS = 2,
  parameter  int unsigned WIDTH   = 8,
  localparam int unsigned INDEX_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1
) (
  input  logic                           clk,
  input  logic                           rst_n,
  input  logic [CLIENTS-1:0]             request,
  input  logic [CLIENTS-1:0][WIDTH-1:0]  request_data,
  input  logic                           grant_enable,
  output logic [CLIENTS-1:0]             grant,
  output logic                           grant_valid,
  output logic [INDEX_W-1:0]             grant_index,
  output logic [WIDTH-1:0]               grant_data
);

  logic [INDEX_W-1:0] last_index_q;
  logic [CLIENTS-1:0] pick;
  logic               pick_any;

  // First request after the last grant, else the first one
  always_comb begin
    logic found_after;
    logic [CLIENTS-1:0] pick_after;
    logic [CLIENTS-1:0] pick_first;
    found_after = 1'b0;
    pick_any = 1'b0;
    pick_after = '0;
    pick_first = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (request[client] && !found_after && (INDEX_W'(client) > last_index_q)) begin
        found_after = 1'b1;
        pick_after[client] = 1'b1;
      end
      if (request[client] && !pick_any) begin
        pick_any = 1'b1;
        pick_first[client] = 1'b1;
      end
    end
    pick = found_after ? pick_after : pick_first;
  end

  assign grant_valid = pick_any && grant_enable;
  assign grant = grant_valid ? pick : '0;

  // Index and data of the pick, as an AND-OR
  always_comb begin
    grant_index = '0;
    grant_data  = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (pick[client]) begin
        grant_index = grant_index | INDEX_W'(client);
        grant_data  = grant_data | request_data[client];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_index_q <= '0;
    end else if (grant_valid) begin
      last_index_q <= grant_index;
    end
  end

endmodule
