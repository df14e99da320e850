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
    output logic                               w_room,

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
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
  } usk_arb_aw_t;

  logic                       aw_load;
  logic                       aw_pick_valid;
  logic        [WRITER_W-1:0] aw_pick;
  usk_arb_aw_t                aw_pick_word;
  logic                       aw_pop;
  logic                       aw_room;
  logic        [         1:0] aw_full;
  logic        [         1:0] aw_full_next;
  logic                       aw_write_slot;
  logic                       aw_read_slot;
  usk_arb_aw_t [         1:0] aw_slot;
  logic                       order_in_ready;
  logic                       order_valid;
  logic        [WRITER_W-1:0] order_writer;
  logic                       order_pop;
  logic        [ LEVEL_W-1:0] order_count;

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

  // Only a record may take the second slot while an address waits on the
  // bus, because it would be granted first when the bus takes that address
  // anyway. Other writers wait for an empty stage, so that a record offered
  // in the meantime still goes ahead of them.
  assign aw_load = aw_room && aw_pick_valid && order_in_ready && (aw_pick == '0 || aw_full == '0);

  always_comb begin
    aw_ready = '0;
    for (int i = 0; i < WRITERS; i++) begin
      if (aw_load && aw_pick == WRITER_W'(i)) aw_ready[i] = 1'b1;
    end
  end

  // Selects loop over the writers so that no index runs past the last one
  always_comb begin
    aw_pick_word = '0;
    for (int i = 0; i < WRITERS; i++) begin
      if (aw_pick == WRITER_W'(i)) begin
        aw_pick_word.id   = aw_id[i];
        aw_pick_word.addr = aw_addr[i];
        aw_pick_word.len  = aw_len[i];
      end
    end
  end

  // ===========================================================================
  // Address stage
  // ===========================================================================
  // Granted addresses wait in two slots used in turn, and the bus sees the
  // slot at the read pointer. awready comes from a port with half the
  // period, so it moves only the read pointer, the full flags and aw_room,
  // and never reaches the grant or the address registers. An address can
  // then be granted while the one before it still waits on the bus. The
  // stage is written out here, as the grant may change while both slots are
  // full, which usk_skid does not take at its input.
  assign aw_pop = aw_full[aw_read_slot] && awready;

  always_comb begin
    aw_full_next = aw_full;
    if (aw_load) aw_full_next[aw_write_slot] = 1'b1;
    if (aw_pop) aw_full_next[aw_read_slot] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full       <= '0;
      aw_write_slot <= 1'b0;
      aw_read_slot  <= 1'b0;
      aw_room       <= 1'b0;
    end else begin
      aw_full       <= aw_full_next;
      aw_write_slot <= aw_write_slot ^ aw_load;
      aw_read_slot  <= aw_read_slot ^ aw_pop;
      aw_room       <= aw_full_next != '1;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (aw_load && aw_write_slot == 1'(s)) aw_slot[s] <= aw_pick_word;
    end
  end

  // Valids are forced low while rst_n is low, ahead of the synchronous reset
  assign awvalid = aw_full[aw_read_slot] && rst_n;
  assign awid    = aw_slot[aw_read_slot].id;
  assign awaddr  = aw_slot[aw_read_slot].addr;
  assign awlen   = aw_slot[aw_read_slot].len;

  // An address offered now is taken whatever awready and the data channel do
  assign aw_free = aw_full == '0 && order_count != LEVEL_W'(ORDER_DEPTH);

  // ===========================================================================
  // Burst order
  // ===========================================================================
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
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } usk_arb_w_t;

  logic       w_load;
  logic       w_order_valid;
  logic       w_stage_ready;
  logic       w_stage_valid;
  logic       head_valid;
  usk_arb_w_t head_word;
  usk_arb_w_t w_head;

  always_comb begin
    head_valid = 1'b0;
    head_word  = '0;
    for (int i = 0; i < WRITERS; i++) begin
      if (order_writer == WRITER_W'(i)) begin
        head_valid     = w_valid[i];
        head_word.data = w_data[i];
        head_word.strb = w_strb[i];
        head_word.last = w_last[i];
      end
    end
  end

  // Data is taken only for a burst whose address is on the bus or was taken.
  // While both address slots are full, the second holds the newest burst,
  // which heads the order queue only as its last entry.
  assign w_order_valid = order_valid && !(aw_full == '1 && order_count == LEVEL_W'(1));
  assign w_load        = w_stage_ready && w_order_valid && head_valid;
  assign order_pop     = w_load && head_word.last;
  assign w_room        = w_stage_ready;

  always_comb begin
    w_ready = '0;
    for (int i = 0; i < WRITERS; i++) begin
      if (w_load && order_writer == WRITER_W'(i)) w_ready[i] = 1'b1;
    end
  end

  // Beats wait in two slots used in turn, which keeps wready off the grant
  // and the data registers in the same way
  usk_skid #(
      .WIDTH($bits(usk_arb_w_t))
  ) u_w_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_order_valid && head_valid),
      .in_ready (w_stage_ready),
      .in_data  (head_word),
      .out_valid(w_stage_valid),
      .out_ready(wready),
      .out_data (w_head)
  );

  assign wvalid = w_stage_valid && rst_n;
  assign wdata  = w_head.data;
  assign wstrb  = w_head.strb;
  assign wlast  = w_head.last;

endmodule
