// =============================================================================
// usk_run_encoder_chk.sv : run encoder stream and credit assertions
// =============================================================================

module usk_run_encoder_chk
  import usk_pkg::*;
#(
    parameter int unsigned CREDITS  = 16,
    parameter int unsigned CREDIT_W = 5
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_valid,
    input logic                        in_ready,
    input usk_beat_t                   in_data,
    input logic                        out_valid,
    input logic                        out_ready,
    input usk_runbeat_t                out_data,
    input logic                        xfer_valid,
    input logic                        xfer_ready,
    input logic         [CREDIT_W-1:0] credits_used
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

  // Nothing is accepted while the unit is in reset
  reset_closed :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !in_ready);

  // ===========================================================================
  // Credits
  // ===========================================================================
  credit_bound :
  assert property (@(posedge clk) credits_used <= CREDIT_W'(CREDITS));

  queue_space :
  assert property (@(posedge clk) xfer_valid |-> xfer_ready);

  // ===========================================================================
  // Transfer shape
  // ===========================================================================
  // Only the span fields of the runs are checked here
  // verilator lint_off UNUSEDSIGNAL
  usk_run_t first;
  usk_run_t second;
  // verilator lint_on UNUSEDSIGNAL

  assign first  = out_data.run[0];
  assign second = out_data.run[1];

  run_order :
  assert property (@(posedge clk)
    out_valid && second.valid |-> first.valid && first.x_end < second.x_start && !first.open);

  run_span :
  assert property (@(posedge clk)
    out_valid && first.valid |-> first.x_start <= first.x_end
                               && first.x_end <= out_data.scan_col);

  second_span :
  assert property (@(posedge clk)
    out_valid && second.valid |-> second.x_start <= second.x_end
                                && second.x_end <= out_data.scan_col && !second.open);

  piece_at_scan :
  assert property (@(posedge clk)
    out_valid && first.valid && first.open |-> first.x_end == out_data.scan_col);

  tally_order :
  assert property (@(posedge clk) out_valid && out_data.tally[1].valid |-> out_data.tally[0].valid);

  row_end_closed :
  assert property (@(posedge clk) out_valid && out_data.row_end |-> !(first.valid && first.open));

  // ===========================================================================
  // Scan column
  // ===========================================================================
  logic             in_row;
  logic [COL_W-1:0] last_scan;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_row    <= 1'b0;
      last_scan <= '0;
    end else if (out_valid && out_ready) begin
      in_row    <= !out_data.row_end;
      last_scan <= out_data.scan_col;
    end
  end

  scan_rising :
  assert property (@(posedge clk) out_valid && in_row |-> out_data.scan_col >= last_scan);

endmodule
