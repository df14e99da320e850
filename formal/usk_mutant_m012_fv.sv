// =============================================================================
// usk_mutant_m012_fv.sv : mutant issue unit in step with the original
// =============================================================================

module usk_mutant_m012_fv
  import usk_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned LIMG_PORTS  = 2
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input usk_cam_cfg_t [   CAMERAS-1:0]                 cam_cfg,
    input logic                                          reserve,
    input logic         [     CAM_W-1:0]                 in_cam,
    input logic         [    SLOT_W-1:0]                 in_slot,
    input logic         [    RING_W-1:0]                 in_index,
    input logic         [  REC_BITS-1:0]                 in_data,
    input logic                                          track_room,
    input logic                                          awready,
    input logic                                          wready,
    input logic         [LIMG_PORTS-1:0]                 limg_aw_valid,
    input logic         [LIMG_PORTS-1:0][  AXI_ID_W-1:0] limg_aw_id,
    input logic         [LIMG_PORTS-1:0][AXI_ADDR_W-1:0] limg_aw_addr,
    input logic         [LIMG_PORTS-1:0][           7:0] limg_aw_len,
    input logic         [LIMG_PORTS-1:0]                 limg_w_valid,
    input logic         [LIMG_PORTS-1:0][AXI_DATA_W-1:0] limg_w_data,
    input logic         [LIMG_PORTS-1:0][AXI_STRB_W-1:0] limg_w_strb,
    input logic         [LIMG_PORTS-1:0]                 limg_w_last
);

  localparam int unsigned WRITERS = 1 + LIMG_PORTS;
  localparam logic [7:0] REC_LEN = 8'(REC_BITS / AXI_DATA_W - 1);

  // ===========================================================================
  // Ring side
  // ===========================================================================
  // As in the record DMA, a credit is reserved only with room and the record
  // enters the queues one cycle later. Reset comes in the first cycle.
  logic initial_cycle = 1'b1;
  logic in_valid;
  logic room;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid <= 1'b0;
    else in_valid <= reserve;
  end

  always_comb begin
    if (initial_cycle) assume (!rst_n);
    assume (!reserve || room);
  end

  // ===========================================================================
  // Original issue unit and the arbiter
  // ===========================================================================
  logic                  aw_valid;
  logic                  aw_ready;
  logic [  AXI_ID_W-1:0] aw_id;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic                  w_valid;
  logic                  w_ready;
  logic [AXI_DATA_W-1:0] w_data;
  logic                  w_last;

  // The slot goes to the response tracker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    SLOT_W-1:0] aw_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_dma_issue #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .cam_cfg   (cam_cfg),
      .reserve   (reserve),
      .room      (room),
      .in_valid  (in_valid),
      .in_cam    (in_cam),
      .in_slot   (in_slot),
      .in_index  (in_index),
      .in_data   (in_data),
      .track_room(track_room),
      .aw_valid  (aw_valid),
      .aw_ready  (aw_ready),
      .aw_id     (aw_id),
      .aw_addr   (aw_addr),
      .aw_slot   (aw_slot),
      .w_valid   (w_valid),
      .w_ready   (w_ready),
      .w_data    (w_data),
      .w_last    (w_last)
  );

  logic [   WRITERS-1:0] arb_aw_ready;
  logic [   WRITERS-1:0] arb_w_ready;

  // The bus side is left open, only the handshakes back to the writers count
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  axi_awvalid;
  logic [  AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [           7:0] axi_awlen;
  logic [           2:0] axi_awsize;
  logic [           1:0] axi_awburst;
  logic [           3:0] axi_awcache;
  logic [           2:0] axi_awprot;
  logic                  axi_wvalid;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic                  axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_dma_arb #(
      .WRITERS(WRITERS)
  ) u_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .aw_valid({limg_aw_valid, aw_valid}),
      .aw_ready(arb_aw_ready),
      .aw_id   ({limg_aw_id, aw_id}),
      .aw_addr ({limg_aw_addr, aw_addr}),
      .aw_len  ({limg_aw_len, REC_LEN}),
      .w_valid ({limg_w_valid, w_valid}),
      .w_ready (arb_w_ready),
      .w_data  ({limg_w_data, w_data}),
      .w_strb  ({limg_w_strb, {AXI_STRB_W{1'b1}}}),
      .w_last  ({limg_w_last, w_last}),
      .awvalid (axi_awvalid),
      .awready (awready),
      .awid    (axi_awid),
      .awaddr  (axi_awaddr),
      .awlen   (axi_awlen),
      .awsize  (axi_awsize),
      .awburst (axi_awburst),
      .awcache (axi_awcache),
      .awprot  (axi_awprot),
      .wvalid  (axi_wvalid),
      .wready  (wready),
      .wdata   (axi_wdata),
      .wstrb   (axi_wstrb),
      .wlast   (axi_wlast)
  );

  assign aw_ready = arb_aw_ready[0];
  assign w_ready  = arb_w_ready[0];

  // ===========================================================================
  // Mutant copy on the same inputs
  // ===========================================================================
  // Its credits follow the original's, so equal room in every reachable
  // state means that a DMA built with the mutant takes the same steps.
  logic                  mutant_room;
  logic                  mutant_aw_valid;
  logic                  mutant_w_valid;
  logic                  mutant_w_last;

  // Only the control outputs are compared
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  AXI_ID_W-1:0] mutant_aw_id;
  logic [AXI_ADDR_W-1:0] mutant_aw_addr;
  logic [    SLOT_W-1:0] mutant_aw_slot;
  logic [AXI_DATA_W-1:0] mutant_w_data;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_dma_issue_mutant #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_mutant (
      .clk       (clk),
      .rst_n     (rst_n),
      .cam_cfg   (cam_cfg),
      .reserve   (reserve),
      .room      (mutant_room),
      .in_valid  (in_valid),
      .in_cam    (in_cam),
      .in_slot   (in_slot),
      .in_index  (in_index),
      .in_data   (in_data),
      .track_room(track_room),
      .aw_valid  (mutant_aw_valid),
      .aw_ready  (aw_ready),
      .aw_id     (mutant_aw_id),
      .aw_addr   (mutant_aw_addr),
      .aw_slot   (mutant_aw_slot),
      .w_valid   (mutant_w_valid),
      .w_ready   (w_ready),
      .w_data    (mutant_w_data),
      .w_last    (mutant_w_last)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  always_comb begin
    if (!initial_cycle) begin
      assert (mutant_room == room);
      assert (mutant_aw_valid == aw_valid);
      assert (mutant_w_valid == w_valid);
      assert (mutant_w_last == w_last);
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================
  // They make the proof inductive. Each credit plus its queue level and the
  // record on its way is the queue depth. The data queue exceeds the address
  // queue by the record entries of the arbiter's order queue, because data
  // leaves only behind its address. Queue pointers, levels and space agree,
  // apart from the cycle after reset, in which the queues show no space. The
  // mutant copy's counters match the original's.
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam int unsigned ORDER_LEVEL_W = $clog2(ORDER_DEPTH + 1);

  logic                     after_reset;
  logic                     addr_space;
  logic                     data_space;
  logic                     order_space;
  logic [ORDER_LEVEL_W-1:0] order_count;
  logic [  ORDER_PTR_W-1:0] order_read;
  logic [  ORDER_PTR_W-1:0] order_write;
  logic [ORDER_LEVEL_W-1:0] order_records;

  always_ff @(posedge clk) after_reset <= !rst_n;

  assign addr_space  = u_issue.u_addr_queue.g_flop.u_store.space;
  assign data_space  = u_issue.u_data_queue.g_flop.u_store.space;
  assign order_space = u_arb.u_order.g_flop.u_store.space;
  assign order_count = u_arb.u_order.g_flop.u_store.count;
  assign order_read  = u_arb.u_order.g_flop.u_store.read_ptr;
  assign order_write = u_arb.u_order.g_flop.u_store.write_ptr;

  // Record entries among the valid entries of the order queue
  always_comb begin
    order_records = '0;
    for (int i = 0; i < ORDER_DEPTH; i++) begin
      if (ORDER_LEVEL_W'(ORDER_PTR_W'(ORDER_PTR_W'(i) - order_read)) < order_count &&
          u_arb.u_order.g_flop.u_store.mem[i] == '0) begin
        order_records = order_records + 1'b1;
      end
    end
  end

  always_comb begin
    if (!initial_cycle) begin
      assert (32'(u_issue.addr_credit) + 32'(u_issue.addr_count) + 32'(in_valid) == QUEUE_DEPTH);
      assert (32'(u_issue.data_credit) + 32'(u_issue.data_count) + 32'(in_valid) == QUEUE_DEPTH);
      assert (32'(u_issue.data_count) == 32'(u_issue.addr_count) + 32'(order_records));
      assert (addr_space == (!after_reset && 32'(u_issue.addr_count) < QUEUE_DEPTH));
      assert (data_space == (!after_reset && 32'(u_issue.data_count) < QUEUE_DEPTH));
      assert (32'(order_count) <= ORDER_DEPTH);
      assert (order_space == (!after_reset && 32'(order_count) < ORDER_DEPTH));
      assert (order_write == ORDER_PTR_W'(order_read + ORDER_PTR_W'(order_count)));
      assert (u_mutant.addr_credit == u_issue.addr_credit);
      assert (u_mutant.data_credit == u_issue.data_credit);
      assert (u_mutant.addr_count == u_issue.addr_count);
      assert (u_mutant.data_count == u_issue.data_count);
      assert (u_mutant.u_addr_queue.g_flop.u_store.space == addr_space);
      assert (u_mutant.u_data_queue.g_flop.u_store.space == data_space);
      assert (u_mutant.beat == u_issue.beat);
    end
  end

  // The queues fill, and addresses run ahead of their data
  always_comb begin
    if (!initial_cycle && rst_n) begin
      cover (!room);
      cover (u_issue.addr_credit != u_issue.data_credit);
    end
  end

endmodule
