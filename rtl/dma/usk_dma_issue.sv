// =============================================================================
// usk_dma_issue.sv : record bursts for the write arbiter
// =============================================================================

module usk_dma_issue
  import usk_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input usk_cam_cfg_t [CAMERAS-1:0] cam_cfg,

    input  logic                reserve,
    output logic                room,
    input  logic                in_valid,
    input  logic [   CAM_W-1:0] in_cam,
    input  logic [  SLOT_W-1:0] in_slot,
    input  logic [  RING_W-1:0] in_index,
    input  logic [REC_BITS-1:0] in_data,

    input  logic                  track_room,
    output logic                  aw_valid,
    input  logic                  aw_ready,
    output logic [  AXI_ID_W-1:0] aw_id,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [    SLOT_W-1:0] aw_slot,

    output logic                  w_valid,
    input  logic                  w_ready,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic                  w_last
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned BEATS = REC_BITS / AXI_DATA_W;
  localparam int unsigned BURST_BEAT_W = $clog2(BEATS);
  localparam int unsigned SLOT_SHIFT = $clog2(REC_BYTES);
  localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [CAM_W-1:0]      cam;
    logic [SLOT_W-1:0]     slot;
    logic [AXI_ADDR_W-1:0] addr;
  } usk_dma_addr_t;

  // ===========================================================================
  // Queue credits
  // ===========================================================================
  // A credit is taken when the ring admits a record, a cycle before the record
  // reaches the queues, and comes back when the queue entry leaves.
  logic [CREDIT_W-1:0] addr_credit;
  logic [CREDIT_W-1:0] data_credit;
  logic                addr_pop;
  logic                data_pop;

  assign room = addr_credit != '0 && data_credit != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_credit <= CREDIT_W'(QUEUE_DEPTH);
      data_credit <= CREDIT_W'(QUEUE_DEPTH);
    end else begin
      addr_credit <= addr_credit - CREDIT_W'(reserve) + CREDIT_W'(addr_pop);
      data_credit <= data_credit - CREDIT_W'(reserve) + CREDIT_W'(data_pop);
    end
  end

  // ===========================================================================
  // Slot address
  // ===========================================================================
  logic          [CAMERAS-1:0][AXI_ADDR_W-1:0] ring_base;
  usk_dma_addr_t                               addr_in;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CAMERAS; c++) begin
      ring_base[c] <= cam_cfg[c].ring_base;
    end
  end

  assign addr_in.cam  = in_cam;
  assign addr_in.slot = in_slot;
  assign addr_in.addr = ring_base[in_cam] + (AXI_ADDR_W'(in_index) << SLOT_SHIFT);

  // ===========================================================================
  // Address and data queues
  // ===========================================================================
  logic                         addr_valid;
  usk_dma_addr_t                addr_out;
  logic                         data_valid;
  logic          [REC_BITS-1:0] data_out;
  // The credits keep room, so the queues are credited and their levels are
  // not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         addr_in_ready;
  logic                         data_in_ready;
  logic          [ LEVEL_W-1:0] addr_count;
  logic          [ LEVEL_W-1:0] data_count;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_fifo #(
      .WIDTH   ($bits(usk_dma_addr_t)),
      .DEPTH   (QUEUE_DEPTH),
      .CREDITED(1'b1)
  ) u_addr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (addr_in_ready),
      .in_data  (addr_in),
      .out_valid(addr_valid),
      .out_ready(addr_pop),
      .out_data (addr_out),
      .count    (addr_count)
  );

  usk_fifo #(
      .WIDTH   (REC_BITS),
      .DEPTH   (QUEUE_DEPTH),
      .CREDITED(1'b1)
  ) u_data_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (data_in_ready),
      .in_data  (in_data),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_out),
      .count    (data_count)
  );

  // ===========================================================================
  // Write address request
  // ===========================================================================
  // The response tracker must have room before the address leaves, because a
  // response can follow as soon as the burst is accepted.
  assign aw_valid = addr_valid && track_room;
  assign aw_id    = AXI_ID_W'(addr_out.cam);
  assign aw_addr  = addr_out.addr;
  assign aw_slot  = addr_out.slot;
  assign addr_pop = aw_valid && aw_ready;

  // ===========================================================================
  // Write data beats
  // ===========================================================================
  logic [BURST_BEAT_W-1:0] beat;

  assign w_valid  = data_valid;
  assign w_data   = data_out[beat*AXI_DATA_W+:AXI_DATA_W];
  assign w_last   = beat == BURST_BEAT_W'(BEATS - 1);
  assign data_pop = w_valid && w_ready && w_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (w_valid && w_ready) begin
      beat <= w_last ? '0 : beat + 1'b1;
    end
  end

endmodule
