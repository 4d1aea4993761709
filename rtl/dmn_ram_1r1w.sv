// Two-port RAM wrapper, one read port and one write port
//
// Arrays of up to FLOP_MAX_BITS bits are built from flops. Larger ones are
// tiled from register-file macros, 64x64 up to 64 words and 128x64 above,
// rows of tiles by address and columns by data bits. A read of the address written in the same cycle returns
// undefined data; the users never do this. While ram_quiet is high both
// enables are held low; the owning unit holds the address and data pins.
module dmn_ram_1r1w #(
  parameter  int unsigned DEPTH  = 64,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ram_quiet = 1'b0,
  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [ WIDTH-1:0] rd_data,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [ WIDTH-1:0] wr_data
);

  localparam int unsigned FLOP_MAX_BITS = 1024;

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  logic read_en;
  logic write_en;

  assign read_en  = rd_en && !ram_quiet;
  assign write_en = wr_en && !ram_quiet;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (write_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned MACRO_DEPTH = (DEPTH > 64) ? 128 : 64;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = ceil_div(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLS = ceil_div(WIDTH, MACRO_WIDTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [ROW_W-1:0] rd_addr_row;
    logic [ROW_W-1:0] wr_addr_row;
    logic [COLS*MACRO_WIDTH-1:0] macro_wr_data;
    logic [ROWS-1:0] macro_rd_en;
    logic [ROWS-1:0] macro_wr_en;

    // The pad bits of the last column are written as zero and never read
    // verilator lint_off UNUSEDSIGNAL
    logic [COLS*MACRO_WIDTH-1:0] macro_rd_data[ROWS];
    // verilator lint_on UNUSEDSIGNAL

    // Address split
    if (ROWS > 1) begin : g_rows
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign rd_addr_row   = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      assign wr_addr_row   = wr_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
      assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
      assign rd_addr_row   = '0;
      assign wr_addr_row   = '0;
    end

    assign macro_wr_data = (COLS * MACRO_WIDTH)'(wr_data);

    // Tiles; whole words are written, so the bit mask is tied high
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign macro_rd_en[row] = read_en && (ROWS == 1 || rd_addr_row == ROW_W'(row));
      assign macro_wr_en[row] = write_en && (ROWS == 1 || wr_addr_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 128) begin : g_128
          fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (macro_rd_en[row]),
            .raddr_in (macro_rd_addr),
            .rdata_out(macro_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (macro_wr_en[row]),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1)
          );
        end else begin : g_64
          fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (macro_rd_en[row]),
            .raddr_in (macro_rd_addr),
            .rdata_out(macro_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (macro_wr_en[row]),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1)
          );
        end
      end
    end

    // Read row select, held with the macro outputs until the next read
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (read_en) begin
          rd_row_q <= rd_addr_row;
        end
      end

      assign rd_data = macro_rd_data[rd_row_q][WIDTH-1:0];
    end else begin : g_no_row_select
      assign rd_data = macro_rd_data[0][WIDTH-1:0];
    end

  end

endmodule
