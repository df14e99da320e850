========================
Ustka-CCL Test Plan
========================

1 Approach
==========

Every unit with its own testbench is checked against independent code in
that testbench. The labeling core has a testbench of its own, driven by a
run-stream model and checked against an independent 8-connected labeling.
The top level is checked against the transaction-level reference model in
``dv/model`` and, for the directed images, against expected records from
``scipy.ndimage.label`` with the 8-connected structure. Bound checker
modules in ``rtl/chk`` carry the handshake, FIFO and invariant assertions in
every test. Each test has a fixed seed and is listed in ``dv/tests.list``.

2 Tests by Area
===============

The table below maps each area to its tests. Top-level tests run in the
minimal build (``top_*``), in the default build (``top_default_*`` and
``top_limg_*``) and in the builds ``stages`` and ``stats``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Area
     - Cases
     - Tests
   * - Primitives
     - RAM read-during-write and every macro tiling, SECDED over every
       single-bit position and sampled double-bit pairs, FIFO and skid
       buffer under random handshakes, LFSR period
     - ``prim_*``
   * - Ingress and context
     - Every integrity rule, one-row frames behind a waiting frame, set
       rewrite during a frame, injection with the next frame arriving,
       reset in mid-traffic
     - ``ingress*``, ``top_faults``, ``top_contexts``
   * - Classifier, gray stage, morphology
     - Threshold, LUT pages and pair addressing, ROI union, every source,
       Sobel shift, erode, dilate and pass with random masks, narrower and
       wider frames back to back
     - ``classifier*``, ``gray*``, ``morph*``, ``top_stages_*``
   * - Run encoder
     - Every width modulo 4, pieces and markers, tallies, window totals,
       two-sided comb stream
     - ``run_encoder*``
   * - Labeling core
     - U shapes, both-sided merges, diagonal chains, rings, inverted T,
       three bars, square then empty row, recycled labels, V pairs, review
       case S3, wide frame then narrow, exhaustion, random start state, two
       merges into one root in one clock, a run pair sharing an upper run, a
       lane-0 merge forwarded to lane 1, and every dense pattern with the
       feature store decoupled and any input stall failing the test
     - ``label*``, ``core_*``, ``core_lanes``, ``core_lab_*``
   * - Feature store and filter
     - Merge chains, back-to-back merges, truncation rule, filter, ECC
       injection, per-frame ECC counts, two operations per clock on comb and
       dust rows, provisional IDs up to and past 65,535
     - ``feat*``, ``feat_rate``, ``feat_pid_full``, ``top_faults``,
       ``top_stages_cuts``
   * - Histogram
     - Back-to-back frames, both buffers held, reset in mid-frame, a commit
       in the first cycle after reset
     - ``hist*``, ``hist_first*``
   * - Record DMA and rings
     - Ring full mid-frame, SLVERR and DECERR then restart, stray
       responses, reset mid-burst, frame end behind many records
     - ``dma*``, ``top_ring``, ``top_reset``
   * - Registers and error log
     - Reset values, read-back, PSLVERR, W1C and counter collisions, log
       order and overflow, access right after reset
     - ``regs*``
   * - Throughput and latency
     - Comb, checkerboard, spiral, two-sided comb, staircase, stripes and
       dust at width 8,192
     - ``top_throughput``, ``top_stages_throughput``, ``core_tp_*``
   * - Error injection
     - Single and double bits into every protected memory
     - ``label_inject*``, ``feat``, ``top_inject``
   * - Label image
     - Every pixel and remap entry of every published frame checked against
       the reference model, a comb of scattered IDs joined by one bar with
       zero input stalls (review S6), IDs 0 and 2 of one blob merged while
       ID 1 completes first and a speck dropped by the filter (review F2),
       more than 65,535 IDs, SLVERR inside a label image, a frame dropped
       for a full ring, registers in both builds, frame ends that arrive
       after the next frame's first row, and frames with no foreground
     - ``limg*``, ``dma_limg_random``, ``top_limg_*``, ``top_default_*``
   * - Synthesized netlist
     - One top-level test on the synthesized top, and every control output
       known after reset from an unknown state
     - ``make gls``, ``make gls-reset``

3 Cover Points
==============

The cover points of the top-level cases are in ``dv/tb/usk_tb_cover.sv``,
which is bound into ``tb_usk`` in every top-level test. Points on the ports
watch the reset, APB accesses, the error-log entries that software reads and
the record writes. The other points are sampled by the scoreboard after a
frame's records and frame-end record have matched the reference model, so a
case counts only once the design has handled it. Image shapes are found on
the model's labeler input, with labels ranked in raster order of their first
run as the labeler ranks them.

``make coverage`` runs every test under Verilator, lists each cover point with
its hit count over the passing tests, and fails when one is never hit. A
covergroup bin is reported as ``group.coverpoint.bin`` and a cover property
by its label. The table below gives each cover point, its case and the tests
that hit it.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Cover point
     - Case
     - Tests
   * - ``cg_shape.cp_shape.deep_merge``
     - A run joins two labels that both started at least eight rows above it
       (U shape whose arms merge many rows down)
     - ``top_corners``
   * - ``cg_shape.cp_shape.both_sides``
     - A run meets a label with lower-ranked labels on both its left and its
       right
     - ``top_corners``
   * - ``cg_shape.cp_shape.diagonal_chain``
     - One-pixel runs on four rows or more, each meeting the one above only
       at a corner
     - ``top_corners``
   * - ``cg_shape.cp_shape.wide_merge``
     - One run joins 16 labels or more (comb bar)
     - ``top_corners``, ``top_throughput``
   * - ``cg_frame.cp_kind.one_hole``, ``cg_frame.cp_kind.two_holes``
     - Records with Euler number 0 and below 0 (rings with holes)
     - ``top_corners``
   * - ``cg_switch.cp_kind.camera_narrower``,
       ``cg_switch.cp_kind.camera_wider``,
       ``cg_switch.cp_kind.camera_same_width``
     - Back-to-back frames of two cameras, the second narrower, wider or as
       wide (review R2 and F3)
     - ``top_contexts``, ``top_stages_switch``
   * - ``cg_switch.cp_kind.set``
     - Back-to-back frames of one camera with different sets
     - ``top_contexts``
   * - ``cg_in_flight.cp_kind.set_rewrite``, ``cg_in_flight.cp_kind.select``
     - Another set of the camera written, or CAM_SELECT written, while a
       frame of that camera streams (review R15)
     - ``top_contexts``
   * - ``cg_frame.cp_kind.then_idle``
     - A frame completes with no beat on any camera after its last one
       (review R1)
     - ``top_idle``
   * - ``cg_frame.cp_kind.one_row_behind_waiting``
     - One-row frames of three other cameras between two frames of one camera
       (review S2)
     - ``top_contexts``
   * - ``cg_frame.cp_kind.hist_back_to_back``
     - A frame with histogram records right behind another frame (review R5)
     - ``top_stats_hist``
   * - ``cg_frame.cp_kind.many_records``, ``cg_frame.cp_kind.max_width``
     - A frame with 1,024 records or more, and a frame 8,192 pixels wide
       (review R7, R10 and S5)
     - ``top_throughput``
   * - ``cg_frame.cp_kind.cut_far_short``,
       ``cg_frame.cp_kind.cut_far_timeout``
     - A blob flagged incomplete that ends on the row above a short line or
       a timeout, right of the cut column (review S1 and F6)
     - ``top_faults``, ``top_stages_cuts``
   * - ``cg_frame.cp_kind.after_drop``
     - A published frame whose frame-end record reports a dropped frame
       before it (review F4)
     - ``top_ring``
   * - ``cg_frame.cp_kind.limg_on``, ``cg_frame.cp_kind.limg_off``
     - Frames with the label image on and off
     - ``top_default_*``, ``top_limg_*``, every top-level test
   * - ``cg_error_log.cp_code.short_line``, ``long_line``, ``no_sof``,
       ``early_sof``, ``extra_line``, ``timeout``
     - Each frame-integrity fault read from the error log
     - ``top_faults``
   * - ``cg_error_log.cp_code.lost_entries``
     - ERRLOG_COUNT read with lost entries
     - ``top_faults``
   * - ``cg_error_log.cp_code.ring_full``, ``slverr``, ``decerr``,
       ``stray_resp``, ``restart_drop``
     - Ring and bus errors read from the error log
     - ``top_ring``
   * - ``cg_ring.cp_kind.full_mid_frame``
     - A ring slot written for a frame that was then dropped for a full ring,
       and written again before the head passed it
     - ``top_ring``
   * - ``cg_ring.cp_kind.bus_error_mid_frame``
     - The same for a frame halted by an error response
     - ``top_ring``
   * - ``cg_ring.cp_kind.slverr_restart``, ``cg_ring.cp_kind.decerr_restart``
     - SLVERR or DECERR on a ring, CAM_CTRL.RESTART, then a published frame
       (review R12)
     - ``top_ring``
   * - ``c_reset_mid_stream``, ``c_reset_mid_burst``, ``c_reset_writes_open``
     - ``rst_n`` falls while a camera offers a beat, inside a write burst, and
       with writes waiting for their response (review R12)
     - ``top_reset``
   * - ``c_apb_first_cycle``, ``c_stream_first_cycle``
     - An APB setup phase and a stream beat in the first cycle after reset
     - ``top_reset``
   * - ``c_w1c_err_collision``, ``c_w1c_cam_collision``
     - A W1C write clearing every enabled bit of ERR_IRQ or CAM_IRQ while
       hardware sets a bit, seen as the interrupt staying high through the
       write and the cycle after it
     - none yet
