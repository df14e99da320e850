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
every test. Each test has a fixed seed and is listed either in
``dv/tests.list``, which CI runs (``make test``), or in
``dv/tests_release.list``, which runs before a release
(``make test-release``). The release list holds passing tests whose scenario
a test of the CI list runs in another build or on a smaller frame (README,
section 4). Before the tests, each test target checks the verdicts of the
known-failure reader (``dv/scripts/known_failures_check.py``): a listed miss
alone is a known failure, and an entry that names no figure, a failed
assertion, a testbench error, a miss of a figure not listed, a watchdog stop
and a simulator crash are not.

2 Tests by Area
===============

The table below maps each area to its tests. Top-level tests run in the
minimal build (``top_*``), in the default build (``top_default_*``,
``top_limg_*`` and ``top_relabel_*``) and in the builds ``stages`` and
``stats``. ``top_limg_regs_minimal`` runs in the minimal build, and
``top_pair_fates_limg`` in the minimal build with the label image.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Area
     - Cases
     - Tests
   * - Primitives
     - RAM read-during-write and every macro tiling, SECDED over every
       single-bit position and sampled double-bit pairs, FIFO and skid
       buffer under random handshakes, LFSR period, the banked RAM against an
       array model with random bank collisions, forwarding from the write
       queues, folded writes, hold and a mid-run reset
     - ``prim_*``
   * - Ingress and context
     - Every integrity rule, one-row frames behind a waiting frame, set
       rewrite during a frame, injection with the next frame arriving,
       reset in mid-traffic. Frame sizes of 0 and above the maximum, taken
       in the slot and read back as written. The camera enable set or
       toggled twice inside a discarded frame, also across a pause longer
       than the timeout, and cleared inside an accepted frame. A long last
       line without TLAST cut by a timeout or by the next start of frame,
       in both builds. A CAM_SELECT write and a threshold write to the
       selected set placed cycle by cycle around a commit, whose cycle a
       CAM_FRAMES clear placed the same way finds two cycles before the
       count. A write before the commit must reach it and one in its cycle
       or later must not. Long lines on three rows of one frame, each logged
       with its row, and three and two lines after the ends of two frames,
       each run logged once
     - ``ingress*``, ``top_faults``, ``top_contexts``, ``top_tail_*``,
       ``top_default_tail_*``, ``top_meet_commit``, ``top_meet_log``
   * - Classifier, gray stage, morphology
     - Threshold, LUT pages and pair addressing, ROI union, every source,
       Sobel shift, erode, dilate and pass with random masks, narrower and
       wider frames back to back. Runs of LUT_DATA writes from index 4,092
       of page 0 into page 1 and from page 1 around to page 0, over entries
       first written with the opposite bits, with LUT_ADDR read after each
       run, then frames of gray values at both ends of the range under every
       combination code on both pages, codes 5 to 7 included, LUT sources of
       codes 0 and 5 to 7 and morphology mode 3, in the minimal and the
       default build
     - ``classifier*``, ``gray*``, ``morph*``, ``top_stages_*``,
       ``top_spec_lut``, ``top_default_spec_lut``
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
       feature store decoupled and any input stall failing the test. Double-bit
       errors in one or both table codewords, in the merge log and in the
       rightmost-run table, with every record kept and the watched roots
       completed poisoned, and a lookup that must read the root array.
       The error queue with forced error counts in mid-frame: two errors of
       one memory in consecutive cycles, every kind in one cycle, and eight
       cycles of five errors that overrun the four-cycle queue, checked entry
       by entry and loss by loss against a model of the queue. Double-bit
       errors in every rightmost-run read of the row below nine bars, so the
       ninth root finds the watch list full: one WATCH_FULL entry, eight
       records poisoned, the ninth record, component and pixels missing from
       the frame, and its label neither released nor allocated again while
       240 labels of a 64-label build are taken in later frames. At the top
       level, in a build of 1,024 labels, a frame of 8,192 x 3 that opens
       2,048 components on its first row logs EXHAUSTED once with row 0 and
       reports the overflow. The areas of its records and its unlabeled
       pixels must add up to its foreground pixels, every record below row 0
       must be flagged overflowed, and the next frame must be exact
     - ``label*``, ``label_wide_inject``, ``label_lost``,
       ``label_inject_mark``, ``core_*``, ``core_lanes``, ``core_lab_*``,
       ``core_watch``, ``core_ecc_queue``, ``core_watch_full``,
       ``top_meet_exhaust``
   * - Labeler stream rules
     - Tallies sent ahead of the scan column by a run-stream model with lazy
       pieces, which the labeler's checker must catch for the test to pass.
       A tally may lead the scan column only as far as the column before the
       beat that holds its upper run's last pixel. Every test that contains
       the labeler also checks that no two runs of one label on one row
       overlap and that the rightmost-run table is read only for roots
       written in the row before
     - ``core_tally_ahead``, every test that contains the labeler
   * - Flatten merges after the retirement of their row
     - A row whose flatten starts while the release of the merge log two
       rows up is still running, so that its row_ready comes after the
       flatten has started. The flatten of the row before holds the row's
       closes until 16 of them are queued, with the upper runs of two
       components A and B behind them, each with a tally, and the row joins
       B into the older A. The log two rows up outlasts the log of the row
       before by 16, 40, 100 and 300 merges, and it has an early release
       pass alone or also a late one for a stored source. One more frame
       queues 16 closes and none behind them. Every record is checked
       against the core's reference labeling, and the feature operation
       rules of ``formal/usk_feat_rules.sv`` are bound in the testbench.
       Every labeling-core test fails on a flatten merge taken while its row
       still retires. These two also fail when the flatten never starts in
       that window with the close queue full, and they print the cycles of
       the window and of those with the queue full
     - ``core_flat_order``, ``core_flat_order_late``, every ``core_*`` test
   * - Feature store and filter
     - Merge chains, back-to-back merges, truncation rule, filter, ECC
       injection, per-frame ECC counts, two operations per clock on comb and
       dust rows, provisional IDs up to and past 65,535, merge bursts into
       one winner with writes merged, and the checkerboard and two-sided
       comb with the feature store attached and any input stall failing the
       test. Six rows of 4,000 one-pixel components, each followed by their
       4,000 closes with every record dropped, where a single cycle with
       fewer than two closes taken fails the test. Twelve and 48 rows of
       dust at width 8,192 in the labeling core, store and completion, with
       any input stall failing the test. A burst of completed roots held
       back and then freed two a clock in random lane patterns, where ready
       may be low on at most 2% of the paired clocks. The done queue alone,
       at 32 and at 8 entries, with paired dones, frame ends in either lane
       and links ahead of dones, while done.ready toggles at random, comes in
       stretches of up to 300 clocks or stays high, and through a reset in
       mid-traffic. A push-order scoreboard checks that no done is lost,
       doubled or offered ahead of an older link, that the credits all come
       back, and that two dones a clock pass with ready held high. A frame
       whose row 0 holds 1,100 one-pixel components in a build of 1,024
       labels, with shapes on rows 5 to 8, read from the ring by the test:
       status bit 1 alone set, every record a component of the model with
       the overflowed flag on each that ends below row 0, a shape of every
       later row recorded, the record areas and the unlabeled pixels adding
       up to fg_pixels, and the EXHAUSTED entry for row 0. In the default
       build the label image holds an ID on the recorded pixels alone,
       status bit 7 is clear and the relabel job ends INVALID without a bus
       access. A frame after it is exact
     - ``feat*``, ``feat_rate``, ``feat_pid_full``, ``feat_close_rate``,
       ``feat_done_queue``, ``feat_done_queue_bursty``,
       ``feat_done_queue_depth8``,
       ``core_store_checker``, ``core_store_comb2``, ``core_tp_dust``,
       ``core_tp_dust_long``, ``label_free_burst``, ``top_faults``,
       ``top_stages_cuts``, ``top_spec_exhaust``, ``top_default_spec_exhaust``
   * - Histogram
     - Back-to-back frames, both buffers held, reset in mid-frame, a commit
       in the first cycle after reset
     - ``hist*``, ``hist_first*``
   * - Record DMA and rings
     - Ring full mid-frame, SLVERR and DECERR then restart, stray
       responses, reset mid-burst, frame end behind many records. Write
       responses held while a frame of 24 to 40 records is written: RING_HEAD,
       CAM_IRQ.FRAME and irq_cam stay put, STATUS shows the slot in use and
       16 bursts are outstanding, no more, and once the responses return at
       3% of the cycles the pin rises only after the camera's last one. A
       frame of one pixel on camera 1 after the frame-end record of a frame
       of 30 records on camera 0, with response latencies of up to 1,200
       cycles, published after camera 0 although its responses come first.
       CAM_CTRL written with RESTART every few cycles while four cameras
       stream, with every frame published and nothing dropped, halted or
       logged. With relabeling on in every set, a frame dropped for a full
       ring and then halted by an SLVERR on its own label image, restarted
       while it streams, counted once and not logged again, and four DECERR
       responses held on one frame's records logged once, with a frame
       discarded while halted writing nothing and neither counted nor given
       a job. Two one-pixel frames of camera 1 waiting behind a frame of
       camera 0 whose responses come 1,500 cycles or more late, the second
       halted by SLVERR and RESTART written while both hold their slots: the
       first published, the second dropped, counted and logged as
       RESTART_DROP. RING_TAIL written while a frame is being written that
       needs the slots it frees, and the frame then published whole.
       CAM_CTRL.RESTART taking effect one cycle before, in, and one and four
       cycles after an SLVERR response, with the write responses held and
       released to place the error. The ring must stay halted in the first
       two cases, with no frame dropped at the restart that ends the halt, and
       be running in the last two
     - ``dma*``, ``top_ring``, ``top_reset``, ``top_spec_publish``,
       ``top_spec_order``, ``top_spec_restart``, ``top_spec_wait``,
       ``top_default_spec_drop``, ``top_meet_tail``, ``top_meet_restart``
   * - Registers and error log
     - Reset values, ID 0x55530101, read-back, PSLVERR, W1C and counter
       collisions, log order and overflow (a full log, a partly lost cycle,
       the lost count saturating at 65,535), ECC_CORR and ECC_UNCORR
       saturating when loaded close to the top, queue losses counted with
       an empty and a full log, access right after reset. INJECT at the top bit
       of every memory taken, and at the codeword width, at bit 1023 and
       with memory 6 or 7 refused with ARM clear, REFUSED set and an armed
       injection cancelled, and bits kept through an INJECT_BITS write.
       At the top level in the minimal, stats and default builds: BUILD from
       the build's options, reserved bits of CTRL, LUT_ADDR, CAM_CTRL and
       CAM_IRQ_EN, FINAL_BASE, FINAL_STRIDE, RELABEL_STATUS and RELABEL_DROPS
       at reset, read back on every camera, and refused with PSLVERR and no
       effect on any other register without RELABEL, SET_OPTIONS bit 1 as
       written and bit 2 only with RELABEL, and a set with every option
       through a reset, whose next frame has no label image and no job. At
       the top level, every global and camera register of the build reads
       its reset value after a reset of an idle block and after a one-cycle
       reset in four-camera traffic, in the minimal and the default build.
       Before each reset, counters, interrupt causes and enables, a halted
       ring, a full log with lost entries, ECC counts, LUT_ADDR and an armed
       injection are moved from their reset values, and with the relabel
       engine jobs wait in its queue. The outputs of the last reset cycle
       must be low. In the first cycle after reset a CTRL write and a start
       of frame on three cameras must be taken. Frames on every camera then
       publish with no ECC event, and beats without a start of frame log
       NO_SOF with sequence number 0. The interrupt pins are timed against
       the writes that move them: irq_cam at the edge that ends the first
       access cycle of a CAM_IRQ_EN write, irq_err one cycle after that edge
       for an ERR_IRQ_EN write, and both at that edge for a W1C write. A
       truncated frame dropped for a full ring is counted in CAM_TRUNCS and
       CAM_DROPS and sets no CAM_IRQ.TRUNC
     - ``regs*``, ``top_spec_regs``, ``top_stats_spec_regs``,
       ``top_default_spec_regs``, ``top_meet_reset_*``,
       ``top_default_meet_reset_*``, ``top_meet_irq``
   * - Register access under load
     - Four cameras send 16 frames back to back with 0 to 8 cycles of
       blanking after each line, with the gray stage, both LUT pages, pair
       addressing and one dilation in their contexts, and the memory taking
       a tenth of the address and data beats. Before each frame firmware
       writes LUT_ADDR and short runs of LUT_DATA across 64-entry boundaries
       into entries 2,048 to 4,095, which no frame looks up because every
       gray value is below 2,048. Every APB access is timed on the bus from
       its first access-phase cycle to PREADY and held to its bound
       (16 cycles for a LUT_DATA write or a context-set access, four for the
       others), and every record is checked. The test prints the LUT_DATA
       writes by cycles taken
     - ``top_default_lut_load``
   * - Throughput and latency
     - Comb, checkerboard, spiral, two-sided comb, staircase, stripes and
       dust at width 8,192, with the latency of every record counted from
       the block input beat that completes its last pixel's 3x3 windows
       (section 12 of the interface specification) and held to the bound on
       each pattern whose records fit the bus. A staircase whose row of
       4,095 chained merges is followed by stems that look up the whole
       chain, or by one pixel that looks up its oldest label and then stripes
       of their own, with zero input stalls (review R8 and F5) and the same
       latency bound on every row whose records fit the bus. The 4,096
       stripes of the second form all end on the last row, beyond the bus
       bandwidth, so their latency is printed and not held. Sustained
       rate on frames of 64 to 512 rows at width 8,192 with 32 cycles of
       blanking and the memory under random backpressure, in the minimal
       build and in the default build with the label image on: a comb, a
       two-sided comb repeated every eight rows, a checkerboard, spirals as
       high as the frame, nested U shapes whose arms merge up to 126 rows
       down, dashes that open and end 64 components on every row, chains of
       63 merges repeated every 67 rows with dense rows between (section 12.2
       of the interface specification), two bands of teeth closed by full
       rows with 16 empty rows between them, 16 empty rows above teeth
       that reach a full last row, and, in the default build alone, 64 empty
       rows above and below a comb closed by a full row, whose label image and remap table are checked
       pixel by pixel against the reference model. The default-build tests
       run with the label image on and AW, W and B under random
       backpressure. Each fails on any input stall, on any record later
       than two line times plus 256 cycles, and on a frame whose worst
       densest row has more than 16 cycles of overhead (section 12.3 of the
       interface specification). It prints the peak lag of the run encoder
       input behind the block input, the peak count of beats between the
       two, the cycles the run encoder input was held, which shows the run
       FIFO full, the lag on the first and last rows, the most lag recovered
       from one row to the next, the peak fill of the label-image writer's
       run queue, and the worst and mean overhead of the frame's densest rows
     - ``top_throughput``, ``top_default_throughput``,
       ``top_stages_throughput``, ``top_stair_chain``, ``top_stair_split``,
       ``top_rate_*``, ``top_default_rate_*``, ``core_tp_*``,
       ``core_store_checker``, ``core_store_comb2``
   * - Filtered dust at full rate
     - One camera at width 8,192 with 32 cycles of blanking and a bus that
       is always ready. Even rows hold one pixel on every other column,
       starting at column 0 on rows 0, 4, 8 and so on and at column 1 on
       rows 2, 6, 10 and so on, and odd rows are empty. SET_AREA_MIN is 2,
       so all 4,096 components of each dust row are dropped and no record is
       written. The frame has 8 rows in the minimal build and 12 in the
       default build. Any input stall fails the test as a stall miss, and
       the stall cycles are printed by row. The frame-end record is checked
     - ``top_dust_filtered``, ``top_default_dust_filtered``
   * - Dust rows that finish many components
     - Frames at width 8,192 with 32 cycles of blanking whose rows open and
       close thousands of one-pixel components. Every record, frame-end record
       and, where it is on, the label image and remap table are checked
       against the reference model. Any input stall fails the test as a
       stall miss, and the stall cycles are printed by row with the lag of
       the run encoder input. The filtered dust above runs over 12 rows in the
       default build with the label image on, where every dust ID must map to
       0xFFFF, and over 48 rows in the minimal build, which is longer than
       the elastic buffer can hide. In partly kept dust one slot in every
       group of a dust row becomes a two-pixel run and the slot to its right
       stays empty, so only the pairs pass SET_AREA_MIN 2. Groups of 16 slots
       run over 16 rows in the minimal build with the memory at 70 percent,
       and groups of 32 slots over 12 rows in the default build with the
       label image on and a bus that is always ready. Both keep the records
       well within the bus, so each record is also held to two line times
       plus 256 cycles. Shifted dust has one pixel every four columns on
       every row, from column 0 on even rows and column 2 on odd rows, so
       each row opens 2,048 components and closes the 2,048 of the row above.
       It runs over 24 rows in both builds, with the label image on in the
       default build. In the two-camera case, cameras 0 and 1 each keep their
       next frame of 8 rows of filtered dust waiting, six frames in all in
       the minimal build. The frames must be granted in turn with at most
       eight beats taken before the grant. A stall of the granted camera
       inside its frame, or at a switch later than eight cycles after the
       last beat before it, fails the test
     - ``top_default_dust_limg``, ``top_dust_filtered_long``,
       ``top_dust_kept``, ``top_default_dust_kept``, ``top_dust_shifted``,
       ``top_default_dust_shifted``, ``top_dust_cams``
   * - Components that finish side by side
     - Dense bands of small components, one empty row apart, whose
       neighbours all end on one row and so close next to each other in the
       sweep of the row below. The bands hold bars on every second column,
       one to three rows tall and ending together, or random connected
       shapes of one to three columns on two rows, some of which merge two
       arms on the row they end. Area limits and border removal keep some
       neighbours and drop others, and each test prints its neighbours by
       fate (kept or dropped, first and second). Frames of 1,024 to 8,192
       pixels wide with the label image on wherever it is built, in the
       minimal build, the default build and the minimal build with the label
       image, where the remap table must name the records in ring order and
       give every dropped component 0xFFFF. Each of the four fate pairs must
       occur at least 100 times. The same bands against a bus that takes a
       beat on 15% of the cycles, so the record queue fills and the input
       stalls while closes arrive, on frames that open more components than
       the build has labels, also in a build of 1,024 labels. Three cameras
       with sets of their own send short frames back to back, each ending a
       band on its last row or the row above and starting one on its first
       row, and at least six switches must find the next frame waiting at
       its input. Double-bit and single-bit injections into the feature
       store armed while a frame's bands are on the input, first with every
       component kept, where exactly one poisoned record must be seen, then
       with mixed fates. Reset once eight records leave within 64 cycles in
       a dense frame, then two clean frames, the first on the set as kept
       through reset without its label image option
     - ``top_pair_*``, ``top_default_pair_*``
   * - Latency after a frame switch or an idle block
     - Frames of camera 1 offered while a frame of 8,192 x 6 with a few
       rectangles is on the wire from camera 0, 344, 312, 456 and 576 wide
       and 6 rows high with small blobs, both with 32 cycles of blanking, in
       the minimal and the default build. A frame of 2,808 x 11 on camera 3
       published and followed by idle, then a frame of 1,754 x 11 on camera
       1 with single pixels on its first row, in the default build. Every
       frame is held to two line times of its own width plus 256 cycles,
       counted from the block input, and the test prints each frame's worst
       record with its last pixel
     - ``top_latency_switch``, ``top_default_latency_switch``,
       ``top_default_latency_idle``
   * - Merge sets
     - Patterns for the per-row merge sets of the equivalence table. They
       use only the block's ports and the probes that the labeling-core
       testbench already had, so that they run on any table behind the same
       interfaces and probe names. At the top
       level, over 256 rows and more at width 8,192 with 32 cycles of
       blanking, in the minimal build and in the default build with the
       label image on: bands of staircases of 3, 7 and 15 merges, each
       period's chains joined by the full row below the chain row so that
       the frame fits the ring and the bus (``top_rate_stairs``). The comb
       of review case M1 with teeth every 7 columns and 1,170 gaps on each
       union row, alternating with an arch form every
       12 columns whose union falls in a clock of its own and whose lone run
       stores the label that the row below looks up in the forwarded set
       (``top_rate_m1_comb``). Three-level nests repeated every 16 rows with
       two rows of one-pixel stripes between: a chain of 15 sets whose
       innermost set is forwarded into a strictly taller set at every level,
       so its lone label is three hops from its root whichever set a union of
       equal heights keeps, beside a balanced comb of 8 sets
       (``top_rate_three_hop``). Each is held to zero input stalls, the
       latency bound and the row overhead, and prints the peak lag as the other
       rate tests do. In the labeling core, with every record checked against
       the core's reference labeling, the merges at the table port are
       replayed into the four owner cases, set heights and forward pointers,
       and each lookup of the next row is given the forward hops of its
       label's set under both tie rules of a union. Each test fails if its
       case is not seen there: every owner case (new set, join, rename,
       union), a rename and a union into one root in one clock, and a lookup
       three hops from its root. Further cases with records checked: the
       comb in arch form at width 8,192 whose first lookup reads the set of
       the row's first union, staircases ending on the last column of odd
       widths and a mirrored staircase that joins one set, U shapes whose
       arms meet 40 rows down around recycled labels, a run that meets
       lower-ranked labels on both sides after the left one has won a set,
       and half-row fields of 2,048 dots closed by bars on alternating halves
       (review case M2) at width 8,192, with every label handed out counted
       back as a freed root or a released merged label at the end
     - ``top_rate_stairs``, ``top_rate_m1_comb``, ``top_rate_three_hop``,
       ``top_default_rate_stairs``, ``top_default_rate_m1_comb``,
       ``top_default_rate_three_hop``, ``core_owner_cases``,
       ``core_rename_union``, ``core_three_hop``, ``core_unwritten``,
       ``core_stair_last``, ``core_u_recycled``, ``core_both_sides_sets``,
       ``core_m2``
   * - Four cameras at full rate
     - Four cameras at width 5,120 stream frames of 128 rows back to back,
       each with its next frame waiting at its input, so the arbiter switches
       on every frame. The frames hold rectangles with holes, square rings and
       diagonal chains, the memory answers under random backpressure, and the
       last frame changes width and set. One camera alone then sends frames of
       16 rows with changing sets and widths. Every record, frame-end record,
       ring head, CAM_FRAMES and CAM_DROPS is checked. A stall of the granted
       camera, or more than eight beats taken from a camera before its grant,
       fails the test. The test prints the pixels per clock, the cycles of
       every switch at the input and at the run encoder input, and each
       camera's stall cycles split into its own window, switches and waiting
       for the grant. A second run in the default build streams four frames
       of 8,192 x 64
     - ``top_cams``, ``top_default_cams``, ``top_default_cams_wide``
   * - Error injection
     - Single and double bits into each of the six memories, armed between
       frames and in mid-frame, on frames whose merged labels are looked up
       on later rows: ARM clearing, ECC_CORR and ECC_UNCORR, the frame-end
       counts and the ECC_DOUBLE entry, with every record exact except the
       one record that a feature-store or rightmost-run error may poison
       (review R13 and R14), and an armed injection replaced by a second
       write. Writes refused for a bit at the codeword width of each memory
       and for memories 6 and 7, with no error in the frame behind them, and
       the top bit of the rightmost-run table taken after a refusal. Two
       double-bit injections into the merge log, the second armed as soon as
       the first is applied (14 cycles apart), logged as two entries and
       counted twice
     - ``label_inject*``, ``feat``, ``top_inject`` (memories 0 to 2),
       ``top_inject_feat``, ``top_inject_free``, ``top_inject_watch``,
       ``top_default_inject``, ``top_inject_range``, ``top_inject_twice``
   * - Injection cancelled or replaced
     - A double-bit injection of bits 2 and 5 is armed for the feature
       store. It is then cancelled by a write refused for bit 1023 (INJECT
       reads 0x26), after which no ECC count, poisoned record or log entry
       may follow, or replaced by a single-bit injection of bit 3 into the
       free lists, which must clear ARM and be counted once in ECC_CORR with
       nothing else. Two frames of 64 x 12 random pixels follow, in the
       minimal and the default build. INJECT_BITS rewritten while an
       injection is armed, to bit 3 twice under a double-bit injection of
       bits 2 and 9 into the table, and out of range under a single-bit
       injection of bit 5 into the merge log. The armed bits must strike
       once and be counted once
     - ``top_inject_refused``, ``top_inject_replaced``,
       ``top_default_inject_refused``, ``top_default_inject_replaced``,
       ``top_meet_inject_bits``
   * - Label image
     - Every pixel and remap entry of every published frame checked against
       the reference model, a comb of scattered IDs joined by one bar with
       zero input stalls (review S6), IDs 0 and 2 of one blob merged while
       ID 1 completes first and a speck dropped by the filter (review F2),
       more than 65,534 IDs, SLVERR inside a label image, a frame dropped
       for a full ring, registers in both builds, frame ends that arrive
       after the next frame's first row, a frame end that reaches the label
       image only after its slot was released (a halted camera's frame ahead
       of a 2,048-wide frame under a slow bus, cover point ``c_late_end``),
       progress marks and row-end marks in random frames, and frames with no
       foreground. Completed roots two a clock over 4,096 IDs of one frame,
       in ID order, in random order and all in one bank, with and without
       link entries beside them, and the remap table checked
     - ``limg*``, ``dma_limg_random``, ``top_limg_*``, ``top_default_*``
   * - Label image of a poisoned frame
     - Camera 0 sends frames of 512 x 32 with mixed blobs, all components
       kept, with the label image and relabeling on. A double-bit
       feature-store injection is armed in the middle of a frame, in three
       cases: the second of three spaced frames, the second of four
       back-to-back frames (so the next frame commits while the struck one
       holds its remap buffer) and the second and third of four back-to-back
       frames. Each struck frame must be published in order with one
       poisoned record and status bit 7 clear. Its ceil(ids/32) remap blocks
       must hold only 0xFFFF, each foreground pixel of its label image an ID
       below ids or 0xFFFF, and its relabel job must end INVALID without bus
       access.
       The other frames keep the full label-image, remap and final-image
       checks, with their jobs DONE. One ECC_DOUBLE entry with memory 3 is
       logged for each struck frame. The scoreboard applies the same rule to
       any frame in which a poisoned record is seen. In the label-image unit
       test, poisoned frame ends on both buffers while they still hold
       unwritten entries, with the burst splits and the next frame on each
       buffer checked
     - ``top_default_limg_poison``, ``top_default_pair_inject``, ``limg``,
       ``limg_random``
   * - Relabel engine
     - Every final image checked pixel by pixel against the reference model,
       which maps each provisional ID to the ring index of its component's
       record, with the read and write beats of every job counted against
       the specification. One camera alternating two areas, with an empty
       frame and a frame cut by a short line, and four cameras with
       relabeling on in some sets, under random backpressure and latency on
       all five channels. A full queue, with three jobs dropped, reported and
       counted. An area reused by the next frame back to back, under a
       running job and under a queued job, aborted with no relabel address
       later than 16 cycles after the overwriting burst (review E1). Image
       ranges overlapping by part of a frame, adjacent above and below
       without an abort, a shared remap area, an image over a remap table
       and another camera's image (review E2). Teeth whose four IDs in every
       beat share one bank, with the rate measured against four pixels per
       clock (review E3). Four frames 8,192 wide back to back with the label
       image on, first with relabeling off and then with each frame
       relabeled while the next one is labeled, each pass held to zero input
       stalls and the record latency bound (review E4), and the same on the
       first three frames, the spiral last and followed by idle. SLVERR and
       DECERR on a label-image read, a remap read and a final-image write,
       with no ring halted and the next job done, and a stray response with
       the relabel ID (review E5). 65,534 IDs relabeled and 65,535 IDs
       reported invalid with no access, on combs whose teeth each take an ID
       (review E6). Reset in the middle of a job, with an access in the first
       cycle after it. A one-row frame whose only label-image burst waits
       behind its own records and is its last write, released while its
       start is still in the queue's area pipeline, over seven offsets of the
       publication of the frame ahead of it, with the later job over its
       image area done. Random frames with relabeling in
       half of the sets. A later image written right behind the remap blocks
       a job reads, or right below the last row of a cut frame, or at the
       remap base of a job with no IDs, with the job done, and one block or
       one row further in, with the job aborted. A job with few IDs run after
       one with many, whose label image and remap table are written by the
       test before its reads with IDs at and past ids, IDs of kept and
       dropped components on background pixels, 0xFFFF on foreground pixels
       and nonzero entries past ids, each final pixel checked against the
       table of the specification. With four jobs held, a RELABEL_DROPS clear
       and a CAM_IRQ.RELABEL W1C placed one cycle before, in and after the
       drop of a published frame's job, the count reading 1 and the bit set in
       the first two. A frame published while the running job waits for reads,
       and one cycle before, in and one cycle after the end of that job,
       whose first read answers SLVERR. Its job must be dropped in the first
       case and queued and done from the cycle of the end on
     - ``top_relabel_*``, ``top_default_spec_areas``, ``top_default_spec_final``
   * - Four cameras under stress
     - Small rings on four cameras whose readers stop at random, so frames
       of every camera are dropped while the others publish, with the frames
       sent less the frames published equal to the rise of CAM_DROPS and to
       the RING_FULL entries. A frame that needs exactly RING_SIZE - 1 slots
       is published and the next one dropped, with the head moved each time,
       and a ring of one slot drops every frame. SLVERR and DECERR on a
       record slot or a label-image row of one camera while the others
       stream, restarted when idle, while a committed frame streams, or by
       RESTART written every few cycles around the error response, with
       CAM_DROPS equal to the RESTART_DROP entries. Widths of 1 to 13, 2,044,
       2,047 and 8,192 pixels with heights of 1 to 3 rows back to back on
       every camera. Random protocol faults on four cameras at once, with
       beats without a start of frame after each timeout. Four resets at
       random points of four-camera traffic, held for one to six cycles, or
       for one cycle each. A bus that takes a beat on a fifth to a third of
       the cycles, with a timeout in every set that the block's own stall
       must outlast and not trip. A frame whose first beat also ends its
       first line, on every camera and behind another camera's frame.
       CAM_CTRL.ENABLE and CTRL.ENABLE cleared in mid-frame. A set with the
       label image and border removal on, read back and used unchanged by
       the first frame after a reset, which has no label image, and written
       again for a second frame, which has it
     - ``top_rel_*``, ``top_default_rel_*``, ``top_stats_rel_*``,
       ``top_stages_rel_faults``
   * - Frame sizes and late enables
     - SET_FRAME_SIZE with a width or height of 0, and with widths of 8,193
       to 16,383, checked against the reference model, which takes such a
       size as 1 or as the build's maximum. The camera sends the lines of
       the frame as taken, one beat for width 0 and 2,048 beats above the
       maximum. A frame of 0 x 0 and one pixel, frames of 16,383 x 2 and
       16,383 x 0, and a run on column 8,191 of a frame over 8,192 wide and
       six rows high, which is a border record and is dropped under border
       removal. Width 0 under the smoothed, Sobel, maximum and minimum
       sources, with random pixels past the width on every beat. Relabel
       jobs of two-row frames programmed 0, 16,383 and 8,200 wide, with
       every final-image burst held to 16 beats inside 256 bytes and to the
       final image of the frame as taken. Beats without a start of frame
       after reset logged once as NO_SOF, and no entry when CAM_CTRL.ENABLE
       is set, or set, cleared and set, or CTRL.ENABLE is set during a
       frame that started disabled, with the camera's next frame published
     - ``top_size_*``, ``top_default_size_*``, ``top_sof_enable``,
       ``top_default_sof_enable``
   * - Synthesized netlist
     - One top-level test on the synthesized top, and every control output
       known after reset from an unknown state. The netlist runs the same
       testbench with USK_GATE_LEVEL defined, which leaves out the internal
       error-flag probe of ``top_inject_twice``, so that test fails on a
       netlist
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
run as the labeler ranks them. Frames are put in processing order by their
frame-end records on the bus, because a short frame can wait whole in its
camera's input buffer. A frame is back to back with the one processed before
it when its first beat was taken before that frame's frame-end record was
written.

Two tests aim at single cycles. ``top_reset_burst`` asserts ``rst_n`` right
after beat 1, 2 or 3 of a record burst while cameras stream, offers an APB
access and a stream beat in the first cycle after reset, and then runs
normal frames on every camera. ``top_w1c`` measures the cycles from a stray
write response, or from the release of a frame's held write responses, to the
rise of ``irq_err`` or ``irq_cam``, and from the first access cycle of a W1C
write to the fall of the pin. It then places that access cycle so that the
write takes effect one cycle before, in and after the cycle ERR_IRQ.ENTRY or
CAM_IRQ.FRAME is set. The bit must read set in the first two trials and
clear in the third, and the pin must stay high through the collision.

``make coverage`` runs the tests under Verilator, lists each cover point with
its hit count over the merged tests and the first tests that hit it, and
fails when a point of the table below is never hit or is missing from the
data. Section 4 says which tests it runs. A covergroup bin is reported as
``group.coverpoint.bin`` and a cover property by its label. The table below
gives each cover point, its case and tests that hit it.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Cover point
     - Case
     - Tests
   * - ``cg_shape.cp_shape.deep_merge``
     - A run joins two labels that both started at least eight rows above it
       (U shape whose arms merge many rows down)
     - ``top_corners``, ``top_random``, ``top_default_corners``
   * - ``cg_shape.cp_shape.both_sides``
     - A run meets a label with lower-ranked labels both left and right of it
     - ``top_corners``, ``top_contexts``, ``top_default_corners``
   * - ``cg_shape.cp_shape.diagonal_chain``
     - One-pixel runs on four rows or more, each meeting the one above only
       at a corner
     - ``top_corners``, ``top_smoke``, ``top_random``
   * - ``cg_shape.cp_shape.wide_merge``
     - One run joins 16 labels or more (comb bar)
     - ``top_corners``, ``top_throughput``, ``top_random``
   * - ``cg_frame.cp_kind.one_hole``, ``cg_frame.cp_kind.two_holes``
     - Records with Euler number 0 and below 0 (rings with holes)
     - ``top_corners``, ``top_contexts``, ``top_ring``
   * - ``cg_switch.cp_kind.camera_narrower``,
       ``cg_switch.cp_kind.camera_wider``
     - Back-to-back frames of two cameras with different sets, the second
       narrower or wider (review R2 and F3)
     - ``top_contexts``, ``top_corners``, ``top_default_switch``
   * - ``cg_switch.cp_kind.camera_same_width``
     - Back-to-back frames of two cameras of the same width
     - ``top_contexts``, ``top_faults``, ``top_random``
   * - ``cg_switch.cp_kind.set``
     - Back-to-back frames of one camera with different sets
     - ``top_default_contexts``, ``top_default_switch``,
       ``top_limg_switch_all``
   * - ``cg_in_flight.cp_kind.set_rewrite``, ``cg_in_flight.cp_kind.select``
     - Another set of the camera written, or CAM_SELECT written, between a
       frame's first beat and its frame-end record (review R15)
     - ``top_contexts``, ``top_corners``, ``top_random``
   * - ``cg_frame.cp_kind.then_idle``
     - A frame completes with no beat on any camera after its last one
       (review R1)
     - ``top_idle``, ``top_smoke``, ``top_default_idle``
   * - ``cg_frame.cp_kind.one_row_behind_waiting``
     - One-row frames of three other cameras processed between two frames of
       one camera, the second already waiting (review S2)
     - ``top_contexts``, ``top_default_contexts``
   * - ``cg_frame.cp_kind.hist_back_to_back``
     - A frame with histogram records right behind another frame (review R5)
     - ``top_default_contexts``, ``top_default_corners``, ``top_limg_f2``
   * - ``cg_frame.cp_kind.many_records``, ``cg_frame.cp_kind.max_width``
     - A frame with 1,024 records or more, and a frame 8,192 pixels wide
       (review R7, R10 and S5)
     - ``top_throughput``, ``top_default_throughput``, ``top_limg_full``
   * - ``cg_frame.cp_kind.cut_far_short``,
       ``cg_frame.cp_kind.cut_far_timeout``
     - A blob flagged incomplete that ends on the row above a short line or a
       timeout, right of the cut column (review S1 and F6)
     - ``top_faults``, ``top_default_faults``, ``top_default_cuts``
   * - ``cg_frame.cp_kind.after_drop``
     - A published frame whose frame-end record reports a dropped frame
       before it (review F4)
     - ``top_ring``, ``top_limg_drop``, ``top_limg_slverr``
   * - ``cg_frame.cp_kind.limg_on``, ``cg_frame.cp_kind.limg_off``
     - Frames with the label image on and off
     - ``top_default_*`` and ``top_limg_*`` (on), the minimal-build tests
       (off)
   * - ``cg_error_log.cp_code.short_line``, ``long_line``, ``no_sof``,
       ``early_sof``, ``extra_line``, ``timeout``
     - Each frame-integrity fault, read from the error log
     - ``top_faults``, ``top_default_faults``
   * - ``cg_error_log.cp_code.lost_entries``
     - ERRLOG_COUNT read with lost entries
     - ``top_faults``, ``top_default_faults``
   * - ``cg_error_log.cp_code.ring_full``, ``slverr``, ``decerr``,
       ``stray_resp``, ``restart_drop``
     - Ring and bus errors, read from the error log
     - ``top_ring``, ``top_default_ring``
   * - ``cg_ring.cp_kind.full_mid_frame``
     - A ring slot written for a frame that was then dropped for a full ring,
       and written again before the head passed it
     - ``top_ring``, ``top_default_ring``, ``top_limg_drop``
   * - ``cg_ring.cp_kind.bus_error_mid_frame``
     - The same for a frame halted by an error response
     - ``top_ring``, ``top_default_ring``
   * - ``cg_ring.cp_kind.slverr_restart``, ``cg_ring.cp_kind.decerr_restart``
     - SLVERR or DECERR on a ring, CAM_CTRL.RESTART, then a published frame
       (review R12)
     - ``top_ring``, ``top_default_ring``
   * - ``c_reset_mid_stream``, ``c_reset_mid_burst``, ``c_reset_writes_open``
     - ``rst_n`` falls while a camera offers a beat, inside a write burst, and
       with writes waiting for their response (review R12)
     - ``top_reset_burst``, ``top_default_reset_burst``
   * - ``c_apb_first_cycle``, ``c_stream_first_cycle``
     - An APB setup phase and a stream beat in the first cycle after reset
     - ``top_reset``, ``top_reset_burst``, ``top_default_reset_burst``
   * - ``cg_relabel_outcome.cp_outcome.done``, ``dropped``, ``aborted``,
       ``invalid``, ``read_error``, ``write_error``
     - A relabel job ending with each outcome, after the job was checked
     - ``top_relabel_alternate``, ``top_relabel_reuse``,
       ``top_relabel_errors``, ``top_relabel_ids``, ``top_relabel_queue``
   * - ``cg_relabel_outcome.cp_outcome.done_full_width``
     - A job done on a frame 8,192 pixels wide
     - ``top_relabel_rate_idle``, ``top_relabel_ids``
   * - ``cg_relabel.cp_kind.abort_queued``, ``abort_running``
     - A job aborted by the next frame at its base, while queued and while
       reading (review E1)
     - ``top_relabel_reuse``
   * - ``cg_relabel.cp_kind.adjacent_kept``, ``shared_remap``,
       ``image_on_remap``, ``other_camera``
     - A later image right next to a job's image without an abort, and an
       abort by a shared remap area, by an image over the remap table and by
       another camera's image (review E2)
     - ``top_relabel_overlap``
   * - ``cg_relabel.cp_kind.same_bank``, ``full_rate``
     - The same-bank teeth relabeled at four pixels per clock or more (review
       E3), and relabeling beside full-rate labeling with no input stall
       (review E4)
     - ``top_relabel_bank``, ``top_relabel_rate_idle``
   * - ``cg_relabel.cp_kind.read_slverr``, ``read_decerr``,
       ``write_slverr``, ``write_decerr``
     - Each error response on a relabel read and write, ended with the
       matching outcome (review E5)
     - ``top_relabel_errors``
   * - ``cg_relabel.cp_kind.ids_at_limit``, ``ids_over_limit``
     - 65,534 IDs relabeled and 65,535 IDs reported invalid (review E6)
     - ``top_relabel_ids``
   * - ``cg_relabel.cp_kind.reset_mid_job``
     - ``rst_n`` falls while a job writes its final image
     - ``top_relabel_reset``
   * - ``c_reset_reads_open``
     - ``rst_n`` falls while read bursts are open
     - ``top_relabel_reset``
   * - ``c_ar_held``, ``c_r_gap``, ``c_read_slverr``, ``c_read_decerr``
     - Read address held by backpressure, read data paused by the memory
       inside a burst, and each read error response taken. The block never
       holds read data back, which its checker asserts.
     - ``top_relabel_alternate``, ``top_relabel_errors``
   * - ``c_w1c_err_collision``, ``c_w1c_cam_collision``
     - A W1C write that clears every enabled bit of ERR_IRQ or CAM_IRQ takes
       effect in the cycle hardware sets a bit, seen as the interrupt high
       in the write's first access cycle and the next
     - ``top_w1c``, ``top_default_w1c``

4 Coverage Test List
====================

``make coverage`` runs the tests of both lists under Verilator, less
the tests named in ``dv/coverage_skip.txt`` and the rules of ``coverage.mk``.
A test that the skip list does not name is run, so a new test is covered
from its first run. The skip list is written by ``make coverage-select``
from the per-test data of a coverage run of both lists. ``make
coverage-survey`` makes such a run, with each short form of
``COVERAGE_SHORTEN`` beside its full form, and then the selection. Tests are
kept in order of new points per processor second, a build counted with its
first test, until the kept tests reach every line, branch and cover point
that the whole suite reaches. A short form takes the place of its full form
only where each point of the full form is reached by the short form or by
another test. A build or test is then left out where it alone reaches at
most ``COVERAGE_SPARE`` line or branch points (12 in all) and saves at least
``COVERAGE_SPARE_RATE`` processor seconds (15) for each of them, to save
processor time in CI. A cover
point is never spared, and the list names every spared point. A listed test
that fails by its listed misses alone runs to its end and merges its data,
and the selection weighs its data as it weighs a passing test's. Every other
test is named in the list with its reason. The selection is repeated when
tests or RTL change much, because a test left out may become the only one to
reach a point after an RTL change, and the report then shows the loss.

Tests are also left out by rule, as the table below gives.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Tests and reason
   * - Skip pattern
     - ``top_twins_*`` repeat top-level tests of the same arguments with the
       formal twins bound, which are not RTL
   * - Late skip pattern
     - ``top_spec_*``, ``top_meet_*`` and ``top_default_spec_exhaust`` were
       added after the last selection in the minimal build or in builds of
       1,024 labels, which no kept test uses. Each such build takes about 14
       processor-minutes under Verilator, so they wait for the next selection
       (``COVERAGE_SKIP_LATE``)
   * - Fold
     - Tests of the ``stages`` and ``stats`` builds run in the default build
       with the label image off in every set (``+limg=0``), which keeps their
       stimulus. The macro tests of the feature store, the histogram and the
       label image run without ``USK_ASAP7_MACROS``, because the define only
       selects the RAM models, and the primitive tests measure the RAM
       wrappers in both forms
   * - Repeat
     - A test whose build, seed, start state and arguments equal another's
       after a fold runs once, so each stages test is left out as a repeat of
       the stats test with the same arguments
   * - Short form
     - ``COVERAGE_SHORTEN`` gives shorter frames for the long rate and
       staircase tests, which run the same checks. ``make test`` and
       ``make test-release`` run the full forms. The skip list of this
       release leaves out every rate and staircase test, so none of the
       short forms runs
