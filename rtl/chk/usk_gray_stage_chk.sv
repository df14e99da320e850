// =============================================================================
// usk_gray_stage_chk.sv : gray stage handshake and row order assertions
// =============================================================================

module usk_gray_stage_chk
  import usk_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           in_valid,
    input logic           in_ready,
    input usk_beat_t      in_data,
    input logic           out_valid,
    input logic           out_ready,
    input usk_gray_beat_t out_data
);

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  in_hold :
  assert property (@(posedge clk) in_valid && !in_ready |=> in_valid && $stable(in_data));

  out_hold :
  assert property (@(posedge clk) out_valid && !out_ready |=> out_valid && $stable(out_data));

  reset_closed :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !in_ready && !out_valid);

  out_known :
  assert property (@(posedge clk) !$isunknown(out_valid));

  // ===========================================================================
  // Output row order
  // ===========================================================================
  logic              last_seen;
  logic              last_end;
  logic [BEAT_W-1:0] last_index;
  logic [ ROW_W-1:0] last_row;
  logic [SLOT_W-1:0] last_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_seen <= 1'b0;
    end else if (out_valid && out_ready) begin
      last_seen  <= 1'b1;
      last_end   <= out_data.base.last_beat;
      last_index <= out_data.base.beat;
      last_row   <= out_data.base.row;
      last_slot  <= out_data.base.slot;
    end
  end

  first_flag :
  assert property (@(posedge clk)
    out_valid |-> out_data.base.first_beat == (out_data.base.beat == '0));

  beat_order :
  assert property (@(posedge clk)
    out_valid && last_seen && !last_end |->
      (out_data.base.beat == last_index + 1'b1) && (out_data.base.row == last_row)
      && (out_data.base.slot == last_slot));

  row_order :
  assert property (@(posedge clk) out_valid && last_seen && last_end |-> out_data.base.first_beat);

  // ===========================================================================
  // Derived sources
  // ===========================================================================
  function automatic logic outside_clear(input usk_gray_beat_t beat);
    logic clear;
    clear = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int source = 0; source < SOURCES - 1; source++) begin
        if (!beat.base.in_frame[lane] && beat.derived[source][lane] != '0) clear = 1'b0;
      end
    end
    return clear;
  endfunction

  derived_in_frame :
  assert property (@(posedge clk) out_valid |-> outside_clear(out_data));

  fg_clear :
  assert property (@(posedge clk) out_valid |-> out_data.base.fg == '0);

endmodule
