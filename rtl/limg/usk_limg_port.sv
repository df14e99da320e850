// =============================================================================
// usk_limg_port.sv : whole-burst write port towards the record DMA
// =============================================================================

module usk_limg_port
  import usk_pkg::*;
  import usk_limg_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH  = 32,
    parameter int unsigned DESC_DEPTH  = 8,
    parameter int unsigned ORDER_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic           beat_valid,
    input  usk_limg_beat_t beat,
    input  logic           desc_valid,
    input  usk_limg_desc_t desc,
    output logic           space,

    input logic [CAMERAS-1:0] cam_halted,

    output logic                  aw_valid,
    input  logic                  aw_ready,
    output logic [  AXI_ID_W-1:0] aw_id,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [           7:0] aw_len,
    output logic [    SLOT_W-1:0] aw_slot,

    output logic                  w_valid,
    input  logic                  w_ready,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic [AXI_STRB_W-1:0] w_strb,
    output logic                  w_last,

    output logic              done_valid,
    output logic [SLOT_W-1:0] done_slot
);

  localparam int unsigned BEAT_LEVEL_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned DESC_LEVEL_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned ORDER_LEVEL_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam logic [ORDER_PTR_W-1:0] ORDER_LAST = ORDER_PTR_W'(ORDER_DEPTH - 1);

  // ===========================================================================
  // Beat and descriptor queues
  // ===========================================================================
  // A descriptor is pushed with the last beat of its burst, so every burst
  // whose descriptor is visible has all its beats queued.
  logic                              beat_out_valid;
  logic                              beat_pop;
  usk_limg_beat_t                    beat_out;
  logic                              desc_out_valid;
  logic                              desc_out_ready;
  usk_limg_desc_t                    desc_out;
  logic           [BEAT_LEVEL_W-1:0] beat_count;
  logic           [DESC_LEVEL_W-1:0] desc_count;
  // Room is taken from the levels
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              beat_in_ready;
  logic                              desc_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Outputs are held low by a register while reset is sampled low, so that
  // rst_n has no path through to them.
  logic                              live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  assign space = live && beat_count < BEAT_LEVEL_W'(BEAT_DEPTH) &&
      desc_count < DESC_LEVEL_W'(DESC_DEPTH);

  // The writers push only while space is high, which counts no pop of the
  // same cycle, so the beat queue is credited and w_ready stays off its RAM
  // write enable.
  usk_fifo #(
      .WIDTH   ($bits(usk_limg_beat_t)),
      .DEPTH   (BEAT_DEPTH),
      .CREDITED(1'b1)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_in_ready),
      .in_data  (beat),
      .out_valid(beat_out_valid),
      .out_ready(beat_pop),
      .out_data (beat_out),
      .count    (beat_count)
  );

  usk_fifo #(
      .WIDTH($bits(usk_limg_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_descs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_valid),
      .in_ready (desc_in_ready),
      .in_data  (desc),
      .out_valid(desc_out_valid),
      .out_ready(desc_out_ready),
      .out_data (desc_out),
      .count    (desc_count)
  );

  // Burst at the head
  // The head descriptor sits in a register, so the address channel is
  // driven from flops and not through the queue's read mux.
  logic           head_valid;
  logic           head_pop;
  usk_limg_desc_t head;

  usk_skid #(
      .WIDTH($bits(usk_limg_desc_t))
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_out_valid),
      .in_ready (desc_out_ready),
      .in_data  (desc_out),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head)
  );

  // ===========================================================================
  // Address or drop
  // ===========================================================================
  // A burst of a halted camera is dropped here, so it never reaches the bus.
  logic                     order_room;
  logic                     order_push;
  logic                     order_send;
  logic                     order_valid;
  logic                     order_head_send;
  logic                     order_pop;
  logic                     drop;
  logic                     skip;
  logic [  ORDER_DEPTH-1:0] order_sends;
  logic [  ORDER_PTR_W-1:0] order_write;
  logic [  ORDER_PTR_W-1:0] order_read;
  logic [ORDER_LEVEL_W-1:0] order_count;

  assign order_room = order_count < ORDER_LEVEL_W'(ORDER_DEPTH);

  assign aw_valid   = live && head_valid && !head.empty && !cam_halted[head.cam] && order_room;
  assign drop       = head_valid && !head.empty && cam_halted[head.cam] && order_room;
  assign skip       = head_valid && head.empty;
  assign aw_id      = AXI_ID_W'(head.cam);
  assign aw_addr    = head.addr;
  assign aw_len     = 8'(head.len);
  assign aw_slot    = head.slot;

  assign order_push = (aw_valid && aw_ready) || drop;
  assign order_send = !drop;
  assign head_pop   = order_push || skip;

  assign done_valid = head_pop && head.frame_last;
  assign done_slot  = head.slot;

  // Sends and drops in burst order
  // The entry at the write pointer is free while there is room, so it takes
  // the head's flag in every such cycle. aw_ready then moves only the write
  // pointer and the count, because it is a port with half the period.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_write <= '0;
      order_read  <= '0;
      order_count <= '0;
    end else begin
      if (order_push) order_write <= order_write == ORDER_LAST ? '0 : order_write + 1'b1;
      if (order_pop) order_read <= order_read == ORDER_LAST ? '0 : order_read + 1'b1;
      order_count <= order_count + ORDER_LEVEL_W'(order_push) - ORDER_LEVEL_W'(order_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (order_room) order_sends[order_write] <= order_send;
  end

  assign order_valid     = order_count != '0;
  assign order_head_send = order_sends[order_read];

  // ===========================================================================
  // Data beats
  // ===========================================================================
  // Beats of a dropped burst are taken one per cycle and thrown away.
  assign w_valid         = live && order_valid && order_head_send && beat_out_valid;
  assign w_data          = beat_out.data;
  assign w_strb          = beat_out.strb;
  assign w_last          = beat_out.last;

  assign beat_pop        = order_valid && beat_out_valid && (!order_head_send || w_ready);
  assign order_pop       = beat_pop && beat_out.last;

endmodule
