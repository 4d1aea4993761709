// Formal harness of dmn_rr_arbiter: one grant to a requester, its data, and
// a grant within CLIENTS grants for every client that keeps asking
module dmn_rr_arbiter_formal #(
  parameter  int unsigned CLIENTS = 3,
  parameter  int unsigned WIDTH   = 3,
  localparam int unsigned INDEX_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1,
  localparam int unsigned WAIT_W  = $clog2(CLIENTS + 1)
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic [CLIENTS-1:0]            request,
  input logic [CLIENTS-1:0][WIDTH-1:0] request_data,
  input logic                          grant_enable
);

  logic [CLIENTS-1:0] grant;
  logic               grant_valid;
  logic [INDEX_W-1:0] grant_index;
  logic [WIDTH-1:0]   grant_data;

  dmn_rr_arbiter #(
      .CLIENTS (CLIENTS),
      .WIDTH   (WIDTH)
  ) u_arbiter (
    .clk          (clk),
    .rst_n        (rst_n),
    .request      (request),
    .request_data (request_data),
    .grant_enable (grant_enable),
    .grant        (grant),
    .grant_valid  (grant_valid),
    .grant_index  (grant_index),
    .grant_data   (grant_data)
  );

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // Grants to other clients while a client asks
  logic [CLIENTS-1:0][WAIT_W-1:0] wait_q;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[client] <= '0;
      end else if (!request[client] || grant[client]) begin
        wait_q[client] <= '0;
      end else if (grant_valid) begin
        wait_q[client] <= wait_q[client] + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        wait_bounded : assert (wait_q[client] < WAIT_W'(CLIENTS));
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      one_hot : assert ((grant & (grant - 1'b1)) == '0);
      grant_requested : assert ((grant & ~request) == '0);
      grant_when_asked : assert (grant_valid == (grant_enable && (request != '0)));
      grant_agrees : assert (grant == (grant_valid ? (CLIENTS)'(1) << grant_index : '0));
      if (grant_valid) begin
        data_of_winner : assert (grant_data == request_data[grant_index]);
      end
    end
  end

endmodule
