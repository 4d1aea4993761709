// AXI4 master protocol checks: handshakes, burst shape, IDs and limits
// Checker code counts its failures in place and samples the reset in its
// assertions, which the RTL lint rules would flag
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module dmn_axi_checker
  import dmn_pkg::*;
#(
  parameter int unsigned RD_OUTSTANDING_MAX = 8
) (
  input logic                clk,
  input logic                rst_n,
  input logic [AXI_ID_W-1:0] axi_awid,
  input logic [ADDR_W-1:0]   axi_awaddr,
  input logic [7:0]          axi_awlen,
  input logic [2:0]          axi_awsize,
  input logic [1:0]          axi_awburst,
  input logic [3:0]          axi_awcache,
  input logic [2:0]          axi_awprot,
  input logic                axi_awvalid,
  input logic                axi_awready,
  input logic [DATA_W-1:0]   axi_wdata,
  input logic [STRB_W-1:0]   axi_wstrb,
  input logic                axi_wlast,
  input logic                axi_wvalid,
  input logic                axi_wready,
  input logic [AXI_ID_W-1:0] axi_bid,
  input logic [1:0]          axi_bresp,
  input logic                axi_bvalid,
  input logic                axi_bready,
  input logic [AXI_ID_W-1:0] axi_arid,
  input logic [ADDR_W-1:0]   axi_araddr,
  input logic [7:0]          axi_arlen,
  input logic [2:0]          axi_arsize,
  input logic [1:0]          axi_arburst,
  input logic [3:0]          axi_arcache,
  input logic [2:0]          axi_arprot,
  input logic                axi_arvalid,
  input logic                axi_arready,
  input logic [AXI_ID_W-1:0] axi_rid,
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [DATA_W-1:0]   axi_rdata,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [1:0]          axi_rresp,
  input logic                axi_rlast,
  input logic                axi_rvalid,
  input logic                axi_rready
);

  localparam int unsigned NUM_ID = 1 << AXI_ID_W;
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  // Failures seen, for testbenches that count them
  int unsigned failures = 0;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [7:0]          len;
  } burst_t;

  // True when the burst stays inside one 4 KB page
  function automatic logic in_page(logic [11:0] offset, logic [7:0] len);
    logic [12:0] end_offset;
    end_offset = 13'(offset) + 13'((int'(len) + 1) * BEAT_BYTES);
    return end_offset <= 13'd4096;
  endfunction

  // Address channels
  ar_held: assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid)
    else begin
      failures++;
      $error("dmn_axi_checker: ARVALID dropped before ARREADY");
    end

  ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> $stable({axi_arid, axi_araddr, axi_arlen, axi_arsize,
                                             axi_arburst, axi_arcache, axi_arprot}))
    else begin
      failures++;
      $error("dmn_axi_checker: AR payload changed while waiting for ARREADY");
    end

  ar_shape: assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> (axi_arlen < 8'(BURST_MAX)) && in_page(axi_araddr[11:0], axi_arlen)
                    && (axi_araddr[$clog2(BEAT_BYTES)-1:0] == '0))
    else begin
      failures++;
      $error("dmn_axi_checker: AR addr %h len %0d is too long, crosses 4 KB or is unaligned",
             axi_araddr, axi_arlen);
    end

  ar_attributes: assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> (axi_arsize == SIZE_BEAT) && (axi_arburst == BURST_INCR)
                    && (axi_arcache == CACHE_MODIFIABLE) && (axi_arprot == 3'b000))
    else begin
      failures++;
      $error("dmn_axi_checker: AR attributes size %0d burst %0d cache %h prot %0d",
             axi_arsize, axi_arburst, axi_arcache, axi_arprot);
    end

  aw_held: assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid)
    else begin
      failures++;
      $error("dmn_axi_checker: AWVALID dropped before AWREADY");
    end

  aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> $stable({axi_awid, axi_awaddr, axi_awlen, axi_awsize,
                                             axi_awburst, axi_awcache, axi_awprot}))
    else begin
      failures++;
      $error("dmn_axi_checker: AW payload changed while waiting for AWREADY");
    end

  aw_shape: assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> (axi_awlen < 8'(BURST_MAX)) && in_page(axi_awaddr[11:0], axi_awlen)
                    && (axi_awaddr[$clog2(BEAT_BYTES)-1:0] == '0))
    else begin
      failures++;
      $error("dmn_axi_checker: AW addr %h len %0d is too long, crosses 4 KB or is unaligned",
             axi_awaddr, axi_awlen);
    end

  aw_attributes: assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> (axi_awsize == SIZE_BEAT) && (axi_awburst == BURST_INCR)
                    && (axi_awcache == CACHE_MODIFIABLE) && (axi_awprot == 3'b000))
    else begin
      failures++;
      $error("dmn_axi_checker: AW attributes size %0d burst %0d cache %h prot %0d",
             axi_awsize, axi_awburst, axi_awcache, axi_awprot);
    end

  // Write data
  w_held: assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid)
    else begin
      failures++;
      $error("dmn_axi_checker: WVALID dropped before WREADY");
    end

  w_stable: assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> $stable({axi_wdata, axi_wstrb, axi_wlast}))
    else begin
      failures++;
      $error("dmn_axi_checker: W payload changed while waiting for WREADY");
    end

  // No unknown control or address bits while valid
  known_values: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready})
    && (!axi_arvalid || !$isunknown({axi_arid, axi_araddr, axi_arlen}))
    && (!axi_awvalid || !$isunknown({axi_awid, axi_awaddr, axi_awlen}))
    && (!axi_wvalid || !$isunknown({axi_wstrb, axi_wlast}))
    && (!axi_rvalid || !$isunknown({axi_rid, axi_rresp, axi_rlast}))
    && (!axi_bvalid || !$isunknown({axi_bid, axi_bresp})))
    else begin
      failures++;
      $error("dmn_axi_checker: unknown value on a valid channel");
    end

  // Response channels are always ready one cycle after reset ends
  ready_out_of_reset: assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> axi_rready && axi_bready)
    else begin
      failures++;
      $error("dmn_axi_checker: RREADY or BREADY low out of reset");
    end

  // Nothing valid or ready in reset. From a random initial state, a reset
  // that is already low at time zero gives the flops no edge, so they only
  // clear at the first clock edge; the check starts after it.
  logic first_edge_seen = 1'b0;

  always @(posedge clk) begin
    first_edge_seen <= 1'b1;
    if (first_edge_seen && !rst_n && (axi_arvalid || axi_awvalid || axi_wvalid || axi_rready || axi_bready)) begin
      failures++;
      $error("dmn_axi_checker: AR %0d AW %0d W %0d R ready %0d B ready %0d during reset",
             axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready);
    end
  end

  // Bookkeeping of bursts: reads per ID, writes in address order
  burst_t rd_open[NUM_ID][$];
  int     rd_beat[NUM_ID];
  int     rd_outstanding;
  burst_t aw_open[$];
  int     w_ahead[$];
  int     w_beat;
  int     b_allowed[NUM_ID];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_ID; id++) begin
        rd_open[id].delete();
        rd_beat[id] = 0;
        b_allowed[id] = 0;
      end
      rd_outstanding = 0;
      aw_open.delete();
      w_ahead.delete();
      w_beat = 0;
    end else begin

      // Reads
      if (axi_arvalid && axi_arready) begin
        rd_open[axi_arid].push_back({axi_arid, axi_arlen});
        rd_outstanding++;
        if (rd_outstanding > int'(RD_OUTSTANDING_MAX)) begin
          failures++;
          $error("dmn_axi_checker: %0d read bursts outstanding, limit %0d", rd_outstanding,
                 RD_OUTSTANDING_MAX);
        end
      end

      if (axi_rvalid && axi_rready) begin
        if (rd_open[axi_rid].size() == 0) begin
          failures++;
          $error("dmn_axi_checker: read data with ID %0d and no burst outstanding", axi_rid);
        end else begin
          if (axi_rlast != (rd_beat[axi_rid] == int'(rd_open[axi_rid][0].len))) begin
            failures++;
            $error("dmn_axi_checker: RLAST %0d on beat %0d of a %0d-beat burst, ID %0d",
                   axi_rlast, rd_beat[axi_rid], int'(rd_open[axi_rid][0].len) + 1, axi_rid);
          end
          rd_beat[axi_rid]++;
          if (axi_rlast) begin
            void'(rd_open[axi_rid].pop_front());
            rd_beat[axi_rid] = 0;
            rd_outstanding--;
          end
        end
      end

      // Write addresses, matched with data bursts in order
      if (axi_awvalid && axi_awready) begin
        aw_open.push_back({axi_awid, axi_awlen});
      end

      while (aw_open.size() > 0 && w_ahead.size() > 0) begin
        if (w_ahead[0] != int'(aw_open[0].len) + 1) begin
          failures++;
          $error("dmn_axi_checker: %0d data beats sent ahead of a %0d-beat burst, ID %0d",
                 w_ahead[0], int'(aw_open[0].len) + 1, aw_open[0].id);
        end
        b_allowed[aw_open[0].id]++;
        void'(aw_open.pop_front());
        void'(w_ahead.pop_front());
      end

      if (axi_wvalid && axi_wready) begin
        if (aw_open.size() > 0) begin
          if (axi_wlast != (w_beat == int'(aw_open[0].len))) begin
            failures++;
            $error("dmn_axi_checker: WLAST %0d on beat %0d of a %0d-beat burst, ID %0d",
                   axi_wlast, w_beat, int'(aw_open[0].len) + 1, aw_open[0].id);
          end
        end
        w_beat++;
        if (axi_wlast) begin
          if (aw_open.size() > 0) begin
            b_allowed[aw_open[0].id]++;
            void'(aw_open.pop_front());
          end else begin
            w_ahead.push_back(w_beat);
          end
          w_beat = 0;
        end
      end

      // Responses
      if (axi_bvalid && axi_bready) begin
        if (b_allowed[axi_bid] == 0) begin
          failures++;
          $error("dmn_axi_checker: write response with ID %0d and no completed burst", axi_bid);
        end else begin
          b_allowed[axi_bid]--;
        end
      end
    end
  end

  // Cover points. The memory model gives no EXOKAY for a transfer that
  // completes, so there is no point for it.
  logic read_response;
  logic write_response;

  assign read_response  = axi_rvalid && axi_rready;
  assign write_response = axi_bvalid && axi_bready;

  cover_read_okay : cover property (@(posedge clk) disable iff (!rst_n)
    read_response && (axi_rresp == AXI_RESP_OKAY));

  cover_read_slverr : cover property (@(posedge clk) disable iff (!rst_n)
    read_response && (axi_rresp == AXI_RESP_SLVERR));

  cover_read_decerr : cover property (@(posedge clk) disable iff (!rst_n)
    read_response && (axi_rresp == AXI_RESP_DECERR));

  cover_write_okay : cover property (@(posedge clk) disable iff (!rst_n)
    write_response && (axi_bresp == AXI_RESP_OKAY));

  cover_write_slverr : cover property (@(posedge clk) disable iff (!rst_n)
    write_response && (axi_bresp == AXI_RESP_SLVERR));

  cover_write_decerr : cover property (@(posedge clk) disable iff (!rst_n)
    write_response && (axi_bresp == AXI_RESP_DECERR));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
