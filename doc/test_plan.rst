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

The table below maps each area to its tests. Rows marked as planned belong
to parts that are not built yet.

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
       case S3, wide frame then narrow, exhaustion, random start state
     - ``label*``, ``core_*``
   * - Feature store and filter
     - Merge chains, back-to-back merges, truncation rule, filter, ECC
       injection, per-frame ECC counts
     - ``feat*``, ``top_faults``, ``top_stages_cuts``
   * - Histogram
     - Back-to-back frames, both buffers held, reset in mid-frame
     - ``hist*``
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
   * - Label image (planned)
     - A comb of scattered IDs joined by one bar with zero input stalls and
       the remap table checked (review S6). IDs 0 and 2 of one blob merged
       while ID 1 completes first, and a speck dropped by the filter (review
       F2)
     - none yet
