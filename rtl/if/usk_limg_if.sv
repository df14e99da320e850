// =============================================================================
// usk_limg_if.sv : label image and remap events to the label-image unit
// =============================================================================

// The store sends labeled runs and the labeler's progress marks in the order
// their feature operations were taken, lane 0 before lane 1, and a frame end
// after the frame's last run. Every row ends with a row-end mark. The frame
// end can come behind the next frame's first row, because the labeler ends a
// frame only once it has swept the row after it.
// It presents a merge's link entry here before it hands the winner's record
// to the completion, and the completion sends each root's entry and then the
// frame end. The completion sends up to DONE_LANES entries a transfer, in
// any lanes, and a frame end alone in lane 0. done_ready takes every valid
// lane at once. The receiver takes waiting link entries ahead of done
// entries, so every merge lands before the pass that resolves its frame.
interface usk_limg_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  localparam int unsigned LANES_RUN = 2;

  // Labeled runs from the feature store
  logic            [ LANES_RUN-1:0] run_valid;
  usk_limg_run_t   [ LANES_RUN-1:0] run;
  logic                             run_ready;

  // Merged IDs from the feature store
  logic            [ LANES_RUN-1:0] link_valid;
  usk_remap_t      [ LANES_RUN-1:0] link;
  logic                             link_ready;

  // Completed roots and frame ends from the completion unit
  logic            [DONE_LANES-1:0] done_valid;
  usk_remap_done_t [DONE_LANES-1:0] done;
  logic                             done_ready;

  modport store(
      output run_valid,
      output run,
      input run_ready,
      output link_valid,
      output link,
      input link_ready
  );

  modport comp(output done_valid, output done, input done_ready);

  modport limg(
      input run_valid,
      input run,
      output run_ready,
      input link_valid,
      input link,
      output link_ready,
      input done_valid,
      input done,
      output done_ready
  );

  modport mon(
      input run_valid,
      input run,
      input run_ready,
      input link_valid,
      input link,
      input link_ready,
      input done_valid,
      input done,
      input done_ready
  );

endinterface
