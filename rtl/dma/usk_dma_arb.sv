// =============================================================================
// usk_dma_arb.sv : priority arbiter for the AXI4 write channels
// =============================================================================

module usk_dma_arb
  import usk_pkg::*;
#(
    parameter int unsigned WRITERS     = 1,
    parameter int unsigned ORDER_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic [WRITERS-1:0]                 aw_valid,
    output logic [WRITERS-1:0]                 aw_ready,
    input  logic [WRITERS-1:0][  AXI_ID_W-1:0] aw_id,
    input  logic [WRITERS-1:0][AXI_ADDR_W-1:0] aw_addr,
    input  logic [WRITERS-1:0][           7:0] aw_len,
    output logic                               aw_free,

    input  logic [WRITERS-1:0]                 w_valid,
    output logic [WRITERS-1:0]                 w_ready,
    input  logic [WRITERS-1:0][AXI_DATA_W-1:0] w_data,
    input  logic [WRITERS-1:0][AXI_STRB_W-1:0] w_strb,
    input  logic [WRITERS-1:0]                 w_last,

    output logic                  awvalid,
    input  logic                  awready,
    output logic [  AXI_ID_W-1:0] awid,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic [           3:0] awcache,
    output logic [           2:0] awprot,

    output logic                  wvalid,
    input  logic                  wready,
    output logic [AXI_DATA_W-1:0] wdata,
    output logic [AXI_STRB_W-1:0] wstrb,
    output logic                  wlast
);

  // ===========================================================================
  // Fixed burst attributes
  // ===========================================================================
  localparam int unsigned WRITER_W = (WRITERS > 1) ? $clog2(WRITERS) : 1;
  localparam int unsigned LEVEL_W = $clog2(ORDER_DEPTH + 1);
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MOD = 4'b0011;

  assign awsize  = SIZE_16B;
  assign awburst = BURST_INCR;
  assign awcache = CACHE_MOD;
  assign awprot  = 3'b000;

  // ===========================================================================
  // Address grant
  // ===========================================================================
  // The lowest writer wins, so writer 0 (records) always does. The grant order
  // is kept so that the data bursts follow their addresses, as AXI4 has no
  // write data ID.
  logic                awvalid_q;
  logic                aw_load;
  logic                aw_pick_valid;
  logic [WRITER_W-1:0] aw_pick;
  logic                order_in_ready;
  logic                order_valid;
  logic [WRITER_W-1:0] order_writer;
  logic                order_pop;
  logic [ LEVEL_W-1:0] order_count;

  always_comb begin
    aw_pick_valid = 1'b0;
    aw_pick       = '0;
    for (int i = WRITERS - 1; i >= 0; i--) begin
      if (aw_valid[i]) begin
        aw_pick_valid = 1'b1;
        aw_pick       = WRITER_W'(i);
      end
    end
  end

  assign aw_load = (!awvalid_q || awready) && aw_pick_valid && order_in_ready;

  always_comb begin
    aw_ready = '0;
    for (int i = 0; i < WRITERS; i++) begin
      if (aw_load && aw_pick == WRITER_W'(i)) aw_ready[i] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (!awvalid_q || awready) begin
      awvalid_q <= aw_pick_valid && order_in_ready;
    end
  end

  // Selects loop over the writers so that no index runs past the last one
  logic [  AXI_ID_W-1:0] pick_id;
  logic [AXI_ADDR_W-1:0] pick_addr;
  logic [           7:0] pick_len;

  always_comb begin
    pick_id   = '0;
    pick_addr = '0;
    pick_len  = '0;
    for (int i = 0; i < WRITERS; i++) begin
      if (aw_pick == WRITER_W'(i)) begin
        pick_id   = aw_id[i];
        pick_addr = aw_addr[i];
        pick_len  = aw_len[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      awid   <= pick_id;
      awaddr <= pick_addr;
      awlen  <= pick_len;
    end
  end

  // Valids are forced low while rst_n is low, ahead of the synchronous reset
  assign awvalid = awvalid_q && rst_n;

  // An address offered now is taken whatever awready and the data channel do
  assign aw_free = !awvalid_q && order_count != LEVEL_W'(ORDER_DEPTH);

  usk_fifo #(
      .WIDTH(WRITER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load),
      .in_ready (order_in_ready),
      .in_data  (aw_pick),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_writer),
      .count    (order_count)
  );

  // ===========================================================================
  // Write data
  // ===========================================================================
  logic                  wvalid_q;
  logic                  w_load;
  logic                  head_valid;
  logic                  head_last;
  logic [AXI_DATA_W-1:0] head_data;
  logic [AXI_STRB_W-1:0] head_strb;

  always_comb begin
    head_valid = 1'b0;
    head_last  = 1'b0;
    head_data  = '0;
    head_strb  = '0;
    for (int i = 0; i < WRITERS; i++) begin
      if (order_writer == WRITER_W'(i)) begin
        head_valid = w_valid[i];
        head_last  = w_last[i];
        head_data  = w_data[i];
        head_strb  = w_strb[i];
      end
    end
  end

  assign w_load    = (!wvalid_q || wready) && order_valid && head_valid;
  assign order_pop = w_load && head_last;

  always_comb begin
    w_ready = '0;
    for (int i = 0; i < WRITERS; i++) begin
      if (w_load && order_writer == WRITER_W'(i)) w_ready[i] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wvalid_q <= 1'b0;
    end else if (!wvalid_q || wready) begin
      wvalid_q <= order_valid && head_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      wdata <= head_data;
      wstrb <= head_strb;
      wlast <= head_last;
    end
  end

  assign wvalid = wvalid_q && rst_n;

endmodule
