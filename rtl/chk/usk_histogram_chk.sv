// =============================================================================
// usk_histogram_chk.sv : histogram buffer, port and output assertions
// =============================================================================

module usk_histogram_chk
  import usk_pkg::*;
#(
    parameter int unsigned BUFFERS = 2,
    parameter int unsigned BUF_W   = 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     commit_valid,
    input logic                                     buffer_free,
    input logic                                     release_valid,
    input logic           [ SLOT_W-1:0]             release_slot,
    input logic           [BUFFERS-1:0]             held,
    input logic           [BUFFERS-1:0][SLOT_W-1:0] owner,
    input logic                                     end_seen,
    input logic           [  BUF_W-1:0]             end_buffer,
    input logic                                     waiting,
    input logic           [  BUF_W-1:0]             waiting_buffer,
    input logic                                     summing,
    input logic           [  BUF_W-1:0]             sum_buffer,
    input logic                                     sum_read,
    input logic                                     sum_finish,
    input logic           [BUFFERS-1:0][ LANES-1:0] all_written,
    input logic           [  LANES-1:0]             fresh_count,
    input logic           [  LANES-1:0]             fresh_sum,
    input logic           [BUFFERS-1:0]             count_access,
    input logic           [  LANES-1:0]             forward_near,
    input logic           [  LANES-1:0]             forward_far,
    input logic                                     rec_valid,
    input logic                                     rec_ready,
    input usk_rec_entry_t                           rec_entry
);

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Buffer ownership
  // ===========================================================================
  commit_has_buffer :
  assert property (@(posedge clk) commit_valid |-> !(&held));

  commit_after_reset :
  cover property (@(posedge clk) $past(!rst_n) && commit_valid);

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    // A buffer is given back only after its sum and records are done
    release_after_sum :
    assert property (@(posedge clk)
      release_valid && held[b] && owner[b] == release_slot |->
        !(summing && sum_buffer == BUF_W'(b)) && !(waiting && waiting_buffer == BUF_W'(b)) &&
        !(rec_valid && rec_entry.slot == release_slot));

    frame_end_held :
    assert property (@(posedge clk) end_seen && end_buffer == BUF_W'(b) |-> held[b]);

    // The count pipeline and the sum never share a buffer
    no_shared_buffer :
    assert property (@(posedge clk) sum_read && sum_buffer == BUF_W'(b) |-> !count_access[b]);

    count_held :
    assert property (@(posedge clk) count_access[b] |-> held[b]);
  end

  // ===========================================================================
  // Sum order
  // ===========================================================================
  single_waiting :
  assert property (@(posedge clk) end_seen |-> !waiting);

  waiting_not_summed :
  assert property (@(posedge clk) end_seen && summing |-> end_buffer != sum_buffer);

  // Repeated bins one and two cycles apart
  near_forwarded :
  cover property (@(posedge clk) |forward_near);

  far_forwarded :
  cover property (@(posedge clk) |(forward_far & ~forward_near));

  // A sum running while the next frame counts
  sum_beside_count :
  cover property (@(posedge clk) sum_read && (|count_access));

  // ===========================================================================
  // Bin flags
  // ===========================================================================
  // Every bin of a summed buffer has been written
  summed_all_written :
  assert property (@(posedge clk) sum_finish |-> &all_written[sum_buffer]);

  fresh_bin_counted :
  cover property (@(posedge clk) |fresh_count);

  fresh_bin_summed :
  cover property (@(posedge clk) |fresh_sum);

  // ===========================================================================
  // Output
  // ===========================================================================
  rec_hold :
  assert property (@(posedge clk) rec_valid && !rec_ready |=> rec_valid && $stable(rec_entry));

  rec_kind :
  assert property (@(posedge clk) rec_valid |-> rec_entry.kind == ENTRY_HISTOGRAM);

  reset_no_buffer :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !buffer_free);

  reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !rec_valid);

endmodule
