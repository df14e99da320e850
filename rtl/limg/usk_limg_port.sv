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

  // ===========================================================================
  // Beat and descriptor queues
  // ===========================================================================
  // A descriptor is pushed with the last beat of its burst, so every burst
  // whose descriptor is visible has all its beats queued.
  logic                              beat_out_valid;
  logic                              beat_pop;
  usk_limg_beat_t                    beat_out;
  logic                              desc_out_valid;
  logic                              desc_pop;
  usk_limg_desc_t                    desc_out;
  logic           [BEAT_LEVEL_W-1:0] beat_count;
  logic           [DESC_LEVEL_W-1:0] desc_count;
  // Room is taken from the levels
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              beat_in_ready;
  logic                              desc_in_ready;
  logic                              order_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign space = rst_n && beat_count < BEAT_LEVEL_W'(BEAT_DEPTH) &&
      desc_count < DESC_LEVEL_W'(DESC_DEPTH);

  usk_fifo #(
      .WIDTH($bits(usk_limg_beat_t)),
      .DEPTH(BEAT_DEPTH)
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
      .out_ready(desc_pop),
      .out_data (desc_out),
      .count    (desc_count)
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
  logic [ORDER_LEVEL_W-1:0] order_count;

  assign order_room = order_count < ORDER_LEVEL_W'(ORDER_DEPTH);

  assign aw_valid   = rst_n && desc_out_valid && !desc_out.empty && !cam_halted[desc_out.cam] &&
      order_room;
  assign drop = desc_out_valid && !desc_out.empty && cam_halted[desc_out.cam] && order_room;
  assign skip = desc_out_valid && desc_out.empty;
  assign aw_id = AXI_ID_W'(desc_out.cam);
  assign aw_addr = desc_out.addr;
  assign aw_len = 8'(desc_out.len);
  assign aw_slot = desc_out.slot;

  assign order_push = (aw_valid && aw_ready) || drop;
  assign order_send = !drop;
  assign desc_pop = order_push || skip;

  assign done_valid = desc_pop && desc_out.frame_last;
  assign done_slot = desc_out.slot;

  usk_fifo_flop #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_in_ready),
      .in_data  (order_send),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head_send),
      .count    (order_count)
  );

  // ===========================================================================
  // Data beats
  // ===========================================================================
  // Beats of a dropped burst are taken one per cycle and thrown away.
  assign w_valid   = rst_n && order_valid && order_head_send && beat_out_valid;
  assign w_data    = beat_out.data;
  assign w_strb    = beat_out.strb;
  assign w_last    = beat_out.last;

  assign beat_pop  = order_valid && beat_out_valid && (!order_head_send || w_ready);
  assign order_pop = beat_pop && beat_out.last;

endmodule
