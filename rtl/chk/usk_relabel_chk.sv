// =============================================================================
// usk_relabel_chk.sv : relabel engine handshake and queue assertions
// =============================================================================

module usk_relabel_chk
  import usk_pkg::*;
  import usk_relabel_pkg::*;
#(
    parameter int unsigned AR_SLOTS     = 2,
    parameter int unsigned AR_SLOT_BITS = AXI_ADDR_W + 8 + GEN_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  arvalid,
    input logic                  arready,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic                  rvalid,
    input logic                  rready,

    input logic        aw_valid,
    input logic [11:0] aw_addr,
    input logic [ 7:0] aw_len,
    input logic        w_valid,
    input logic        w_ready,
    input logic        w_last,
    input logic        b_valid,
    input logic        b_expect,

    input logic [RELABEL_JOBS_W-1:0] jobs_held,
    input logic                      head_valid,
    input logic                      job_end,

    input logic                             read_push,
    input logic                             read_room,
    input logic [      $clog2(READS+1)-1:0] read_outstanding,
    input logic [$clog2(READ_BUFFER+1)-1:0] read_reserved,
    input logic                             write_push,
    input logic                             write_room,
    input logic [     $clog2(WRITES+1)-1:0] write_outstanding,
    input logic                             stat_drop,
    input logic                             end_now,

    input logic                                  ar_issue,
    input logic                                  ar_write,
    input logic                                  ar_read,
    input logic [AR_SLOTS-1:0]                   ar_full,
    input logic [AR_SLOTS-1:0][AR_SLOT_BITS-1:0] ar_slot,
    input logic                                  ar_tag_push,
    input logic [AR_SLOTS-1:0]                   ar_tagged,

    input logic               aw_take,
    input logic               burst_valid,
    input logic [BURST_W-1:0] burst_length,

    input logic              end_taken,
    input logic [SLOT_W-1:0] end_taken_slot,
    input logic              publish_valid,
    input logic [SLOT_W-1:0] publish_slot,

    input logic [SLOTS-1:0] range_valid,
    input logic [SLOTS-1:0] slot_started
);

  localparam int unsigned PAGE_BYTES = 4096;

  // Reset is taken as the flops sample it, as in the other checkers
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Read channels
  // ===========================================================================
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !arvalid && !rready)
  else $error("usk_relabel: read channel active in reset");

  a_ar_stable :
  assert property (@(posedge clk) arvalid && !arready |=> arvalid && $stable({araddr, arlen}))
  else $error("usk_relabel: read address changed before it was taken");

  a_ar_fields :
  assert property (@(posedge clk) arvalid |->
      arlen < 8'(BURST_BEATS) && araddr[3:0] == 4'd0 &&
      int'(araddr[7:0]) + 16 * (int'(arlen) + 1) <= 256)
  else $error("usk_relabel: read burst crosses a 256-byte block");

  a_r_always_taken :
  assert property (@(posedge clk) rvalid |-> rready)
  else $error("usk_relabel: read data held back");

  a_read_room :
  assert property (@(posedge clk) read_push |-> read_room)
  else $error("usk_relabel: read buffer overrun");

  a_read_limits :
  assert property (@(posedge clk)
      int'(read_outstanding) <= READS && int'(read_reserved) <= READ_BUFFER)
  else $error("usk_relabel: read limits exceeded");

  // Read address slots
  a_ar_slot_free :
  assert property (@(posedge clk) ar_issue |-> !ar_full[ar_write])
  else $error("usk_relabel: read address slot loaded while full");

  a_ar_read_moves :
  assert property (@(posedge clk) ##1 ar_read == ($past(ar_read) ^ $past(arvalid && arready)))
  else $error("usk_relabel: read address pointer moved without a transfer");

  a_ar_shown :
  assert property (@(posedge clk) arvalid == ar_full[ar_read])
  else $error("usk_relabel: read address valid is not the shown slot");

  a_ar_in_turn :
  assert property (@(posedge clk) ar_full[!ar_read] |-> ar_full[ar_read])
  else $error("usk_relabel: read address slot full behind an empty one");

  a_ar_tag_first :
  assert property (@(posedge clk) arvalid && arready |-> ar_tag_push || ar_tagged[ar_read])
  else $error("usk_relabel: read address taken before its tag was queued");

  for (genvar s = 0; s < AR_SLOTS; s++) begin : g_ar_slot
    a_ar_slot_held :
    assert property (@(posedge clk) ar_full[s] |=> $stable(ar_slot[s]))
    else $error("usk_relabel: read address slot changed while full");
  end

  // ===========================================================================
  // Final-image writes
  // ===========================================================================
  a_aw_fields :
  assert property (@(posedge clk) aw_valid |->
      aw_len < 8'(BURST_BEATS) && aw_addr[3:0] == 4'd0 &&
      int'(aw_addr[11:0]) + 16 * (int'(aw_len) + 1) <= PAGE_BYTES &&
      int'(aw_addr[7:0]) + 16 * (int'(aw_len) + 1) <= 256)
  else $error("usk_relabel: write burst crosses a 256-byte block");

  a_write_room :
  assert property (@(posedge clk) write_push |-> write_room)
  else $error("usk_relabel: write buffer overrun");

  a_write_limit :
  assert property (@(posedge clk) int'(write_outstanding) <= WRITES)
  else $error("usk_relabel: too many writes outstanding");

  a_b_expected :
  assert property (@(posedge clk) b_valid |-> b_expect)
  else $error("usk_relabel: write response with nothing outstanding");

  // Burst on the data channel
  a_burst_free :
  assert property (@(posedge clk) aw_take |-> !burst_valid)
  else $error("usk_relabel: final-image burst taken while one has the data channel");

  a_burst_held :
  assert property (@(posedge clk) burst_valid |=> $stable(burst_length))
  else $error("usk_relabel: burst length changed while its data was sent");

  // Once its burst has the channel, the data never waits on the engine
  a_w_streams :
  assert property (@(posedge clk) w_valid && w_ready && !w_last |=> w_valid)
  else $error("usk_relabel: gap inside a final-image burst");

  // ===========================================================================
  // Job queue
  // ===========================================================================
  a_jobs_held :
  assert property (@(posedge clk) int'(jobs_held) <= RELABEL_JOBS)
  else $error("usk_relabel: queue past four jobs");

  a_end_has_job :
  assert property (@(posedge clk) job_end |-> head_valid)
  else $error("usk_relabel: job ended with an empty queue");

  a_end_not_with_drop :
  assert property (@(posedge clk) end_now |-> !stat_drop)
  else $error("usk_relabel: job end and drop logged in one cycle");

  // A frame-end record is stored a cycle after its take
  a_end_stored_first :
  assert property (@(posedge clk) end_taken |-> !(publish_valid && publish_slot == end_taken_slot))
  else $error("usk_relabel: frame published before its frame-end record was stored");

  // A released frame protects nothing, so a slot's overwrite area is kept
  // only from its first label-image grant until its release
  a_range_started :
  assert property (@(posedge clk) (range_valid & ~slot_started) == '0)
  else $error("usk_relabel: overwrite area kept for a released slot");

  // ===========================================================================
  // Cover points
  // ===========================================================================
  c_full_queue :
  cover property (@(posedge clk) int'(jobs_held) == RELABEL_JOBS);
  c_drop :
  cover property (@(posedge clk) stat_drop);
  c_read_stall :
  cover property (@(posedge clk) arvalid && !arready);

endmodule
