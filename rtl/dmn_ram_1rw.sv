// Single-port RAM wrapper
//
// Arrays of up to FLOP_MAX_BITS bits are built from flops. Larger ones are
// tiled from the single-port macro shape with the least total area, rows of
// tiles by address and columns by data bits. Read data appears the cycle
// after the read and holds until the next read. While ram_quiet is high every
// enable is held low; the owning unit holds the address and data pins.
module dmn_ram_1rw #(
  parameter  int unsigned DEPTH  = 64,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ram_quiet = 1'b0,
  input  logic              ram_en,
  input  logic              ram_we,
  input  logic [ADDR_W-1:0] ram_addr,
  input  logic [ WIDTH-1:0] ram_wdata,
  output logic [ WIDTH-1:0] ram_rdata
);

  localparam int unsigned FLOP_MAX_BITS = 1024;

  // Macro shapes
  localparam int unsigned NUM_SHAPES = 3;
  localparam int unsigned SHAPE_64X256 = 0;
  localparam int unsigned SHAPE_256X256 = 1;
  localparam int unsigned SHAPE_2048X39 = 2;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      SHAPE_64X256:  return 64;
      SHAPE_256X256: return 256;
      SHAPE_2048X39: return 2048;
      default:       return 1;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      SHAPE_64X256:  return 256;
      SHAPE_256X256: return 256;
      SHAPE_2048X39: return 39;
      default:       return 1;
    endcase
  endfunction

  // Cell area in square micrometres, from the Liberty files
  function automatic int unsigned shape_area(int unsigned shape);
    case (shape)
      SHAPE_64X256:  return 1518;
      SHAPE_256X256: return 2752;
      SHAPE_2048X39: return 3354;
      default:       return 0;
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  function automatic int unsigned tiled_area(int unsigned shape);
    return ceil_div(DEPTH, shape_depth(shape)) * ceil_div(WIDTH, shape_width(shape)) *
        shape_area(shape);
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < NUM_SHAPES; shape++) begin
      if (tiled_area(shape) < tiled_area(best)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  logic access_en;

  assign access_en = ram_en && !ram_quiet;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (access_en && ram_we) begin
        mem_q[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (access_en && !ram_we) begin
        ram_rdata <= mem_q[ram_addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned SHAPE = best_shape();
    localparam int unsigned MACRO_DEPTH = shape_depth(SHAPE);
    localparam int unsigned MACRO_WIDTH = shape_width(SHAPE);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = ceil_div(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLS = ceil_div(WIDTH, MACRO_WIDTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] addr_row;
    logic [COLS*MACRO_WIDTH-1:0] macro_wdata;
    logic [ROWS-1:0] macro_ce;

    // The pad bits of the last column are written as zero and never read
    // verilator lint_off UNUSEDSIGNAL
    logic [COLS*MACRO_WIDTH-1:0] macro_rdata[ROWS];
    // verilator lint_on UNUSEDSIGNAL

    // Address split
    if (ROWS > 1) begin : g_rows
      assign macro_addr = ram_addr[MACRO_ADDR_W-1:0];
      assign addr_row   = ram_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(ram_addr);
      assign addr_row   = '0;
    end

    assign macro_wdata = (COLS * MACRO_WIDTH)'(ram_wdata);

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign macro_ce[row] = access_en && (ROWS == 1 || addr_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (SHAPE == SHAPE_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (macro_ce[row]),
            .we_in  (ram_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (macro_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SHAPE_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (macro_ce[row]),
            .we_in  (ram_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (macro_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (macro_ce[row]),
            .we_in  (ram_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (macro_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Read row select, held with the macro outputs until the next read
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (access_en && !ram_we) begin
          rd_row_q <= addr_row;
        end
      end

      assign ram_rdata = macro_rdata[rd_row_q][WIDTH-1:0];
    end else begin : g_no_row_select
      assign ram_rdata = macro_rdata[0][WIDTH-1:0];
    end

  end

endmodule
