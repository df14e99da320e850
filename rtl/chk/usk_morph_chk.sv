// =============================================================================
// usk_morph_chk.sv : morphology stage handshake and row order assertions
// =============================================================================

module usk_morph_chk
  import usk_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      in_valid,
    input logic      in_ready,
    input usk_beat_t in_data,
    input logic      out_valid,
    input logic      out_ready,
    input usk_beat_t out_data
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
      last_end   <= out_data.last_beat;
      last_index <= out_data.beat;
      last_row   <= out_data.row;
      last_slot  <= out_data.slot;
    end
  end

  first_flag :
  assert property (@(posedge clk) out_valid |-> out_data.first_beat == (out_data.beat == '0));

  beat_order :
  assert property (@(posedge clk)
    out_valid && last_seen && !last_end |->
      (out_data.beat == last_index + 1'b1) && (out_data.row == last_row)
      && (out_data.slot == last_slot));

  row_order :
  assert property (@(posedge clk) out_valid && last_seen && last_end |-> out_data.first_beat);

  // ===========================================================================
  // Foreground
  // ===========================================================================
  fg_in_frame :
  assert property (@(posedge clk) out_valid |-> (out_data.fg & ~out_data.in_frame) == '0);

  flush_empty :
  assert property (@(posedge clk) out_valid && out_data.flush |-> out_data.fg == '0);

endmodule
