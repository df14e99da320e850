// =============================================================================
// usk_row_window_chk.sv : line buffer bank and read-ahead assertions
// =============================================================================

module usk_row_window_chk
  import usk_pkg::*;
#(
    parameter int unsigned STEP_W = BEAT_W + 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic [BEAT_W-1:0] in_beat_index,
    input logic              taking,
    input logic [STEP_W-1:0] column,
    input logic [       1:0] bank_en,
    input logic [       1:0] bank_we,
    input logic              write_valid,
    input logic              read_now,
    input logic              read_valid,
    input logic              row_start,
    input logic              pop,
    input logic              push,
    input logic [       1:0] fetch_count
);

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Banks
  // ===========================================================================
  write_done :
  assert property (@(posedge clk) write_valid |-> (bank_we != '0));

  read_or_write :
  assert property (@(posedge clk)
    write_valid && read_now |-> (bank_en == 2'b11) && (bank_we != 2'b11));

  one_read :
  assert property (@(posedge clk) read_now |-> (bank_en & ~bank_we) != '0);

  // ===========================================================================
  // Read-ahead queue
  // ===========================================================================
  fetch_ready :
  assert property (@(posedge clk) pop |-> fetch_count != '0);

  fetch_room :
  assert property (@(posedge clk) push && !pop |-> fetch_count < 2'd2);

  // Every word read for a row is used within that row
  fetch_empty_at_row_end :
  assert property (@(posedge clk) row_start |-> (fetch_count == 2'd0) && !read_valid && !read_now);

  fetch_bound :
  assert property (@(posedge clk) fetch_count <= 2'd2);

  // ===========================================================================
  // Input
  // ===========================================================================
  drain_holds_input :
  assert property (@(posedge clk) !taking |-> !in_ready);

  beat_in_step :
  assert property (@(posedge clk) in_valid && in_ready |-> (STEP_W'(in_beat_index) == column));

  column_bound :
  assert property (@(posedge clk) column <= STEP_W'(LINE_BEATS));

endmodule
