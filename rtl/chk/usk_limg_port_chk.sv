// =============================================================================
// usk_limg_port_chk.sv : burst order checks of a label-image port
// =============================================================================

module usk_limg_port_chk #(
    parameter int unsigned ORDER_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                             order_room,
    input logic                             order_push,
    input logic                             order_send,
    input logic                             order_pop,
    input logic                             order_valid,
    input logic                             order_head_send,
    input logic [  $clog2(ORDER_DEPTH)-1:0] order_read,
    input logic [$clog2(ORDER_DEPTH+1)-1:0] order_count
);

  localparam int unsigned LEVEL_W = $clog2(ORDER_DEPTH + 1);

  // Reset is taken as the flops sample it, as in the other checkers
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Order entries
  // ===========================================================================
  a_order_room :
  assert property (@(posedge clk) order_push |-> order_room)
  else $error("usk_limg_port: burst ordered without room");

  a_order_limit :
  assert property (@(posedge clk) order_count <= LEVEL_W'(ORDER_DEPTH))
  else $error("usk_limg_port: order count past depth");

  a_order_pop_valid :
  assert property (@(posedge clk) order_pop |-> order_valid)
  else $error("usk_limg_port: order entry taken while empty");

  a_order_read_moves :
  assert property (@(posedge clk) ##1 order_read != $past(order_read) |-> $past(order_pop))
  else $error("usk_limg_port: order read pointer moved without a pop");

  a_order_held :
  assert property (@(posedge clk) order_valid && !order_pop |=> $stable(order_head_send))
  else $error("usk_limg_port: order entry changed while it waited");

  // Every burst leaves the order queue as sent or dropped, as it entered
  bit expected[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (order_pop) begin
        a_order_kept :
        assert (expected.size() != 0 && order_head_send == expected[0])
        else $error("usk_limg_port: burst left the order queue out of order");
        if (expected.size() != 0) void'(expected.pop_front());
      end
      if (order_push) expected.push_back(order_send);
    end
  end

endmodule
