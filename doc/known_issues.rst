=======================
Ustka-CCL Known Issues
=======================

1 Open Items
============

This list holds every failing test, missed target and feature not yet built
in this release, one line each with its reason. A failing test is named here
as test ``NAME`` (misses ``FIGURE``), where the figure is ``stall`` for input
stall cycles, ``latency`` for record latency or ``overhead`` for the worst
overhead of a frame's densest rows, and figures are joined by "and". Such a
test does not fail a test target (``make test``, ``make test-release`` or
``make test-full``) or ``make coverage`` when every error it reports is a
miss of a figure named for it, and it is then reported on a line of its
own. Any other error, a failed assertion or a watchdog stop fails the run as
it does for any other test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Flatten rate
     - The flatten resolves two merge-log entries per clock, newest first, and
       the row after a chain row looks up the chain oldest first, so it waits
       for nearly the whole flatten. A single row of 4,095 chained merges stays
       inside the elastic buffer, with the lag behind the block input peaking
       at 1,529 cycles in ``top_stair_chain`` and 1,526 in ``top_stair_split``
       (``make test-release``). Chains of 3 to 63 merges repeated as often as
       their ranks allow are not kept up with (interface specification, section
       12.2). test ``top_rate_chain`` (misses ``stall`` and ``latency``) and
       test ``top_default_rate_chain`` (misses ``stall`` and ``latency``), with
       64 chains of 63 merges every 67 rows over 268 rows, stall the input
       5,791 cycles in the minimal build, with the lag peaking at 4,523 cycles,
       and 6,607 cycles in the default build (``make test``). The row after a
       chain row is held up to 3,269 cycles, more than the 2,033 cycles of the
       flatten alone, because the flatten also waits for the feature store to
       take its merges. By the count of section 12.2, chains of 63 merges would
       need four entries per clock even with that wait removed, and chains of
       31 merges or fewer six or more. The fix chosen is per-row merge sets, in
       which a chain of any length only renames one set and the next row reads
       each merged label's root from its set's entry, with a union log
       flattened newest first and lookups that follow up to two forward hops
       themselves (design review M1 to M5). It has not been built.
   * - Merge-set rate tests
     - These tests hold patterns for the merge sets to zero input stalls at
       width 8,192. They stall on the present table, which flattens
       merge-log entries newest first, and the stalls were not traced to
       their cause.
       test ``top_rate_stairs`` (misses ``stall`` and ``latency`` and ``overhead``), with bands of staircases of 3, 7 and 15
       merges over 268 rows, stalls the input 98,398 cycles, with the lag
       peaking at 7,146 cycles, the latency at most 7,315 cycles and the
       worst densest row at 19 cycles (mean 13).
       test ``top_default_rate_stairs`` (misses ``stall`` and ``latency`` and ``overhead``) stalls 113,222 cycles, with the lag
       peaking 7,882 cycles above its least row, the latency at most
       7,324 cycles and the worst densest row at 26 cycles (mean 13). That frame uses more than
       65,534 IDs, so its label image is marked invalid and LIMG_FULL is
       logged, as the testbench expects. test ``top_rate_three_hop`` (misses ``stall`` and ``latency``), with
       three-level nests every 16 rows over 270 rows, stalls the input 581
       cycles, with the lag peaking at 2,780 cycles and the latency at most
       5,003 cycles. test ``top_default_rate_three_hop`` (misses ``stall`` and ``latency`` and ``overhead``) stalls 14,550
       cycles, with the lag peaking 3,700 cycles above its least row and the
       latency at most 5,807 cycles. Its densest rows, the stripes under
       each lookup row, lose 127 cycles on average and 249 at most with the
       label image on, against a mean of 14 in the minimal build.
       The comb of review case M1 (``top_rate_m1_comb``,
       ``top_default_rate_m1_comb``) passes with no stall. The present
       labeler folds merges of one clock that form a chain into merges to
       the last winner, so in that comb's 7-column form every run stores its
       final root and no lookup on the row below finds a forwarded set. Its 12-column arch form logs 681
       unions per union row and is looked up in forwarded sets
       (``core_unwritten``).
   * - Row overhead above 16 cycles on some dense rows
     - The densest row must leave 16 of its 32 blanking cycles (interface
       specification, section 12.3). The comb meets it in both builds, at 14
       cycles on its worst row in the default build with the label image on.
       Three rate tests that run with no input stall and meet the latency
       bound have a worst densest row above 16 cycles, with a mean well
       below: test ``top_default_rate_checker`` (misses ``overhead``), the
       checkerboard in the default build with the label image on, 25 cycles
       against a mean of 9, and test ``top_rate_comb2`` (misses ``overhead``)
       and test ``top_default_rate_comb2`` (misses ``overhead``), the
       two-sided comb, 23 and 25 against 8 (``make test``). The rate tests
       check only the rows with the frame's highest event count. Those
       rows were not traced, so which part of the row sequence they lose is not
       known.
   * - Relabel drop beside a job end
     - A job end is reported a cycle after a drop of the same cycle, and
       RELABEL_STATUS then shows the job that ended (interface
       specification, section 11). This row was written from the design,
       and no test drops a job in the cycle another job of its camera ends.
   * - Testbench limits
     - When an injection poisons a record that the filter drops, the
       top-level scoreboard sees no poisoned record in the frame and takes
       a clear status bit 7 as the sign of a poisoned frame, so it picks
       that frame's expectation from the design's own status
       (``top_default_pair_inject``). The AXI4 memory model flags a burst
       whose beat count differs from AWLEN + 1 when its WLAST comes, but
       not a burst whose WLAST never comes before the test ends. The
       stripes of ``top_stair_split`` end 4,096 records on one row, beyond
       the bus bandwidth, so their latency is printed and not checked. The
       label-image unit test draws its poisoned frames from a fixed seed,
       and its random test reaches a frame end behind the next frame's
       first row only two to six times a run. ``top_meet_reset_traffic``
       resets the block at the first cycle, after a random wait, in which a
       beat is offered while a write response is pending, among two short
       frames on each camera. Under Verilator, whose random draws differ, the
       frames had ended before that wait was over, and the test failed its
       own check that such a cycle came. It passes in the simulator, and
       coverage leaves it out (test plan, section 4).
   * - CI processor time
     - ``.ci/run`` takes more than its budget of 100 processor-minutes. A
       clean run with an empty HOME on eight cores of this machine took 146.7
       processor-minutes, 93.4 of them in ``make test``, 36.8 in ``make
       coverage`` and 9.0 in ``make formal`` (README, section 4), and the run
       before it took 163.0 with 103.2 in ``make test``.
       The longest tests and the repeats of CI tests in other builds already
       run in ``make test-release`` (33.0 processor-minutes), outside CI. The 14
       listed rate and latency tests alone take about 20 processor-minutes of
       ``make test``, so meeting the budget would take about two thirds of the
       remaining top-level test time out of CI. The release before took 100.3 to 107.6
       on the machine that measured it. This machine runs the same tests about
       twice as slowly: ``top_relabel_bank`` and ``top_rate_three_hop`` took
       172 processor seconds together on the testbench and RTL of the release
       before and 173 on those of this release, one run beside the other,
       against 53 in ``dv/tests.times``. The processor time of one test also
       moves by up to four fifths between runs, with the run order and the
       simulator's build cache.
   * - Frame sizes in a build narrower than the register fields
     - SET_FRAME_SIZE keeps only the bits that the build's MAX_WIDTH and
       MAX_HEIGHT need, so in a build with a smaller maximum, such as the
       2,048-pixel layout build, a written size above the field wraps before
       it is taken (a width of 4,096 becomes 0 and is taken as 1, not as
       2,048), and it reads back wrapped. The shipped builds keep the whole
       field. No test runs such a build at the top level.
   * - Uncorrectable error counts within one cycle
     - ECC_UNCORR and the frame-end ecc_uncorrected count take at most one
       uncorrectable error per cycle from the labeling core and one from the
       feature store, and the feature store logs at most one ECC_DOUBLE
       entry per cycle. The labeling core logs every error as its own entry
       (``core_ecc_queue``).
   * - Formal proofs of the labeling invariants
     - Apart from the equivalence table alone, every proof of the labeling
       invariants is bounded, and none covers two whole frames. The table
       alone, driven by every sequence that the labeler's interface rules
       allow, is proved unbounded for recycling (a label is handed out only
       while free, and a merged label is released only while live and out of
       reach of every lookup) and, by k-induction at depth 3, for the rank of
       link lookups (``make formal``, tasks ``free``, ``release`` and
       ``link``). The root copies, the flatten output and root array, and the
       root lookups are proved the same way, also on this release, by ``make
       formal-slow`` (tasks ``copy``, ``forest``, ``word``, ``flat`` and
       ``root``, 36 processor-minutes side by side, outside CI). On the RTL of
       release 1.0, runs with each of these properties made false failed only
       in the induction step for the forest, word, flat and root tasks, so they
       do not show that the conditions of those properties are reached from
       reset. The bounded tasks check the same properties without helper
       invariants at depth 13 on the whole table, at depth 9 with the free
       lists cut away (``make formal-eqt-bounded``), and at depth 18 with one
       lane of each kind and no completions (``make formal-eqt_narrow``). The
       table proofs take SECDED stand-ins that report no error, so they do not
       cover the error paths, and the lookup properties exclude an answer that
       waits or is poisoned. The table proofs take two interface rules as
       given: a completion never frees a label that a merge of the same cycle
       names, and a row logs at most MAX_WIDTH merges. The ``top_twins_*``
       tests check both rules and the table's helper invariants in simulation,
       except the merge-log pending-source and log-read invariants
       (``h_log_*``, ``h_forest_merged``, ``h_word_target``, ``h_word_read``),
       because a full-size log holds 8,192 entries. The link, forest and lookup
       invariants are checked there at the labels that each merge, lookup and
       flatten log read names, the answer cache in every cycle, and the copies'
       words, the root array entries and the lookup read stage through the
       reads and answers, not at every label in every cycle.

       The labeling proof and the feature-store proof meet at the feature
       operation stream, whose rules ``formal/usk_feat_rules.sv`` holds once.
       The labeling proof asserts them of the labeler and the table and assumes
       that the completion offers only closed labels, and the feature-store
       proof assumes the rules and asserts the offer. The rules require that an
       add is a run whose area is its length or a tally of zero area, that a
       fresh add is never a tally, and that the runs of one operation share a
       row and do not overlap. The store does not guard against a stream that
       breaks them. The ``top_twins_*`` tests check the same rules in the
       simulator, except that no operation is poisoned, because an injected
       uncorrectable error poisons operations by design.

       The labeling proof (run encoder, labeler and table, 16 pixels wide, two
       rows high, frames of any size back to back with any gaps) is bounded at
       depth 18, which ends before the first merge (``make formal``, 273 to
       295 processor seconds, 170 to 190 of them in bitwuzla on the word-level
       model). Its cover task reaches the first log swap at step 16, the first
       frame end with foreground at step 21 and the first merge at step 28
       (``make formal-cover-label``). The covers of frames fixed to 4 x 2
       pixels (``make formal-cover-label-frame``), the reach task (``make
       formal-reach-label``) and ``make formal-deep`` (depth 116, two frames
       with merges) were run only on the RTL of release 1.0. There the frame
       covers reached the first close at step 35 and the first free at step 36,
       the reach task reached no frame end by step 41, and ``make formal-deep``
       checked steps 0 to 31 and was stopped, so it has not been completed.

       The feature-store proof (feature store and completion, 16 labels, the
       area and border filters off) runs on a trimmed build (``USK_FEAT_TRIM``)
       whose records hold only the area and the bounding box, so the other
       fields, the label image and the gray statistics are not covered. It is
       split at the records that leave the store. The record properties are
       that every record is of a closed label not yet recorded, in its slot,
       with the area of its runs and merged labels, that a frame end follows
       every record of its frame, and that a label is freed only after its
       record. They are bounded only. Task ``bmc`` checks them all at depth 11,
       before the first component record (``make formal-feat``, 140 processor
       seconds, outside CI). The deeper and unbounded tasks were run only on an
       earlier RTL of this release, before finished components left the store
       two a clock. There task ``records`` (depth 19, without the frame-end
       checks, ``make formal-feat-deep``) checked every step up to 17 and did
       not decide step 18, where the first component record came. k-induction
       at depth 8 failed its induction step on ``p_ended_pending`` from an
       unreachable state and abc pdr gave no answer (``make
       formal-feat-unbounded``), because no helper invariants are written for
       the store's pipeline. The cover task (``make formal-cover-feat``)
       reached no frame end after two records and not two whole frames with a
       merge, a close and a free in each (``c_two_frames_full``), so no bounded
       depth is shown to cover two such frames. Task ``deep`` (depth 40) has
       not been run. The area sum is stated in its invariant form for
       1-induction with the store and the completion cut away (``make
       formal-feat-sum``), and the solvers have not decided it, so the area sum
       is not proved. The ``top_twins_*`` tests check the sum and its helper
       invariants in every cycle, except the sums over labels, the open labels
       of an ended frame and the label slots of the stream rules, which they
       check at frame ends. The records that leave the record queue are checked
       against the frame's areas and closes only in the ``top_twins_*`` tests.
       The labeling side of the same claims, with ghost label states against
       the table with merge sets, is not written. The FIFO, error log and
       context proofs are unbounded, the error log with its six sources, the
       relabel engine among them, and the record DMA proof is bounded at depth
       14.
   * - Coverage of short forms and failing tests
     - ``dv/coverage_skip.txt`` was chosen by ``make coverage-survey`` from the
       per-test data of a coverage run of the whole list on this release's RTL,
       in which the rate tests of the comb, two-sided comb, checkerboard,
       nested U shapes and chains ran on 140 rows and the staircases on 512
       steps beside their full forms. The short forms that passed each reached
       what their full forms reached and took their places, and the selection
       keeps none of them. The short forms of the chain tests, of the two-sided
       comb in both builds and of the checkerboard in the default build missed
       their figures as their full forms do, so they have no data in it. Seven
       points of that run's union are spared, each reached only by tests that
       cost at least 15 processor seconds a point (``COVERAGE_SPARE_RATE``):
       two lines and three branches of ``usk_feat_burst.sv`` and
       ``usk_completion.sv`` (``feat``), ``usk_label_errq.sv`` line 112
       (``core_ecc_queue``) and ``usk_classifier.sv`` line 234
       (``classifier_random``). These tests still run in ``make test``. A
       listed test that runs under coverage and fails by its listed misses
       alone merges its data, so the selection counts such data too. It keeps
       ``top_relabel_rate_idle`` for a cover point of the plan that only the
       two full-rate relabel tests reach, and leaves the other listed tests
       out. In the coverage run of this release, lines 341 and 342 of
       ``usk_eqt_replay.sv`` and 16 branches (``usk_context.sv`` 5,
       ``usk_eqt_flatten.sv`` 5, ``usk_ingress_frame.sv`` 3, one each in
       ``usk_feat_burst.sv``, ``usk_limg_pass.sv`` and ``usk_regs.sv``) were
       hit by no test that ran and have no exclusion. Which branches they are was not looked up. The
       survey's union held 99.9% of lines (3,442 of 3,444) and 99.2% of
       branches (2,118 of 2,136), and all 72 cover points of the plan.
   * - Timing of full-size synthesis
     - Both builds meet 575 MHz in the synthesis estimate of this release,
       under the even port budgets: the minimal build by 53.8 ps (``make
       synth``) and the default build by 13.5 ps (``make synth
       SYN_BUILD=default``), on a path of depth 33 from the completion's stage
       read pointer (``u_completion.c2_read``) to the write data of its output
       queue's RAM. Each figure rests on one run, and the estimate of the
       default build has moved by up to 120 ps after changes far from its
       worst path. Earlier runs of this release missed by 5.0 ps, from the
       feature store's run pair read pointer through the room that dispatch
       reads to a done bank's queue, and by 109.1 ps in the free lists, and
       neither path was changed since.
   * - Place and route
     - ``make pnr`` lays out the 2,048-pixel default build unit by unit, with
       the labeler and the equivalence table as one block (``label_core``).
       Thirteen blocks were laid out on the RTL of this release, and the
       histogram and the registers on an earlier RTL of this release, which
       differs for them only in package constants, a package type that
       neither uses and the formatting of one file. All use the port budgets
       of ``syn/usk_top.sdc`` (README, section 5.1). All 15 route with no DRC
       violation and no unrouted net, meet setup and hold at both corners and
       pass both equivalence proofs. Each margin rests on one layout, and
       layouts of nearly the same RTL gave margins over 100 ps apart. The
       feature store meets setup by 22.3 ps. A layout of it with the dispatch
       room registered (previous item) missed by 106.6 ps, on the path from
       dispatch (``u_dispatch.head_pending``) through the frame end to the
       write data of a done bank's RAM, and by 64.4 ps on ``done.data``,
       behind a buffer tree of 24 stages from the done pair's read pointer
       (``u_retire.pair_read``), which selects every bit of the port. A
       layout with three reading clean-ups (next item) missed by
       45.9 ps inside the delta stages (``u_delta``), whose netlist those
       changes left unchanged. The labeling core meets setup by 34.0 ps, and
       an earlier layout of the same labeler loop, from the window's held
       runs (``u_window.held``) to the sweep's merge register
       (``u_sweep.merge_q``), missed by 110.6 ps. The relabel engine meets by
       60.3 ps at 45% utilization, because at 50% the power grid could not be
       completed between its macros and at 55% it missed setup by 36.3 ps and
       hold by 71.8 ps. A layout of it with its read buffer credited missed
       setup at the slow corner by 105.8 ps, on paths from the reset input to
       its read and write valids behind buffers added for hold, so the buffer
       was left as it was. The run FIFO between the run encoder and the
       labeler and the glue logic of ``usk_top`` belong to no block and have
       never been laid out (next item).
   * - Findings of the RTL reading review
     - A reading of the RTL of every unit in this release found the hazards
       and reading faults below, which were left as they are. Two defects that
       it found were reproduced and mended (``core_flat_order``,
       ``top_relabel_range``). Nothing below was simulated, and the hazards
       were not checked against a timing report unless a figure is given.

       The run FIFO between the run encoder and the labeler (512 entries of
       504 bits at full size, a RAM of 64 register-file macros) sits in
       ``usk_top`` with the injection-done decode, the feature store's
       ECC_DOUBLE entry and the EXHAUSTED decode, and no laid-out block holds
       them. ``make synth`` times them at full size. The FIFO is not credited,
       so the labeler's ``runs.ready`` reaches the run encoder's ``out.ready``
       through it in the same cycle.

       The labeling core keeps five bitmaps of one bit a label (``stored``,
       ``continued``, ``merged_cur``, ``merged_prev`` and ``flat_written``),
       about 41,000 flops at 8,192 labels with an 8,192-to-1 multiplexer for
       each reader, and two of the reads are indexed by a RAM output in the
       same cycle (``continued[head_read.root]`` in the retirement and
       ``merged_prev[raw_parent]`` in the root lookup). These were laid out
       only at 2,048 labels. The run stream's valid and data, which get half
       the period at the labeling core's input, reach the event queue's load
       selects, the tally RAMs' write enables and the geometry compares in
       the same cycle.

       In the feature store a frame end goes from dispatch's decision to the
       done banks' RAM write in one cycle, which is the path of the layout
       miss of 106.6 ps in the previous item, and ``list_ready`` reaches the
       load enables of the seven delta stages, about 17,000 flops.
       ``usk_fifo`` without ``CREDITED`` passes ``out_ready`` to ``in_ready``
       and to its write enables, and besides the run FIFO some instances in
       the ingress, the record DMA, the relabel engine and the label image use
       it so. In the relabel engine ``m_axi_rvalid`` reaches the read buffer's
       RAM write enable, and the buffer is not credited although the engine
       keeps room for every beat it asks for. In the record DMA the writers'
       valids pass through their bypass buffers to the address stage's load
       enables. Its order FIFO is not credited, because the arbiter pushes
       into it when full in the cycle of a pop (11 times in ``dma_default``),
       and a credited FIFO would take those addresses a cycle later.

       Reading faults left in the labeling core are a third close lane of the
       watch list that can never act and would lose a root if it did, a
       ``flat_poison`` port tied to zero (a merge-log entry lost in both
       codewords vanishes with no poison mark, where the specification covers
       one bad codeword), fourth variants of the shifted queues of the input,
       the window and the geometry that the two-lane step never selects,
       literal widths for the window and lane counts, and three throughput
       counters and a ``source_rank`` port that only testbenches and checkers
       read. In the feature store the apply stage keeps two pairs of equal
       registers (synthesis merges them), the retirement drives an unread
       ``link_pending`` output, and ``ACC_COUNT_W`` is a fixed 8 where the
       queue sizes give 139 values at most. The registers keep a second copy
       of each camera's sequence counter for CAM_SEQ, the relabel queue
       repeats record bit positions as local constants, and the status field
       of ``usk_end_rec_t`` is untyped.
   * - Port timing in layout
     - Ports are timed against a virtual clock that follows the block's own
       clock tree at each corner (``tools/README.rst``, section 4). Its early
       and late values span the block's earliest and latest registers, so a
       path from the reset input to an output, the only kind of path from an
       input straight to an output that the units keep, loses that spread.
   * - Equivalence of the routed blocks
     - Ingress, the run encoder, the gray stage, the label image and the
       feature store are proved module by module (``tools/README.rst``, section
       5), and the other blocks flat. Where the reference's findings name an x,
       the proof lets the netlist take any value there, in the flat proofs too.
       Ingress's top needs this for reads past the end of the three-entry
       output queue of ``usk_fifo_flop`` and of a RAM wrapper, where simulation
       gives x, and gave no answer in 900 s without it. On the layouts of this
       release every proof of every block passed (``make pnr-eq``).
   * - Four cameras at full height
     - ``top_cams`` and ``top_default_cams`` stream frames of 128 rows. Whole
       5,120-row frames were not simulated, so the figure of 20 frames per
       second is worked out from the per-line and per-switch figures.
   * - Label-image pacing not proved
     - The formal proofs of the labeler and the feature store are built
       without the label image, where no progress mark is sent, so the
       label-image writer's pacing is checked only in simulation. The late
       end entry of ``top_limg_late_end`` is that of the frame behind the
       halted one. It waits behind the first row of the next frame, which
       carries a dot every 16 columns, and so follows the slot's release in
       both simulators (``make test``, ``make coverage``).
   * - Simulator slow mode in long tests
     - On a loaded machine the simulator can restart a long run in a slower
       mode, and ``core_lab_stair``, ``top_stair_chain`` and
       ``top_stair_split`` then reached the 30-minute limit of the test runner,
       at load averages near 60. Each passed when run again alone. On one
       thread the two staircase tests take about 200 processor seconds each
       (``dv/tests.times``). The simulator's build cache and its cost are
       described in ``tools/README.rst``, section 3.
   * - Record latency beside full-rate relabeling
     - test ``top_relabel_rate`` (misses ``latency``) streams four frames 8,192
       wide and 16 rows high back to back with the label image on (comb,
       checkerboard, spiral and 327 blobs), first with relabeling off and then
       with each frame relabeled while the next one is labeled, with the bus
       ready 70% of the time (review E4). Neither pass stalls the input, and
       all four final images are correct. A record leaves up to 9,266 cycles
       after the block input beat that completes its last pixel's windows with
       relabeling off and up to 11,051 with it on (means 4,852 and 6,461),
       against 4,416, and up to 8,265 and 8,574 cycles after its last pixel
       entered the run encoder (``make test``). Counted from the run encoder
       input, every late record belongs to the spiral, or to the blobs frame
       behind it. The spiral's last row ends about 512 components while the
       first row of the blobs frame is swept, and that row's label image needs
       1,024 beats of the same line. The line then asks for about 3,070 write
       beats, against about 1,460 cycles of a bus ready 70% of the time, so the
       records fall behind. This record rate is beyond the bus bandwidth for
       which section 12 of the specification states the bound, so the test
       holds the design to more than the specification asks. The same test on
       three frames (``top_relabel_rate_idle``), with the spiral last and
       followed by idle, keeps every record within 3,961 and 4,006 cycles of
       the run encoder input, but misses the bound from the block input (next
       item). Record writes take priority on the address channel only, so a
       record's data waits behind the label-image bursts granted before it
       (interface specification, section 7.4). Only a record address may enter
       the record DMA's address stage beside an address that waits on the
       bus, so an address of the label image, the remap table or the final
       image that follows another address reaches the bus a cycle after a
       record address would. Whether this adds to the latency with relabeling
       on was not traced. Whether the pattern or the bound of this test
       changes is open. The pass with relabeling on depends on the
       testbench's register traffic. On an earlier RTL of this release, with a
       relabel watcher that made three APB accesses a poll instead of one, it
       stalled the input 45 cycles and its worst record came 11,517 cycles
       after its reference beat. The cause was not traced.
   * - Record latency from the block input
     - Section 12 of the interface specification counts a record's latency
       from the block input beat that completes the 3x3 windows of its
       component's last pixel. After a frame ends, its last rows pass the
       run encoder at its own width before the next frame's first beat does
       (section 12.1), so a narrow frame that follows a wide one has late
       records. test ``top_latency_switch`` (misses ``latency``) offers frames 312 to 576 wide
       and 6 rows high on camera 1 while a frame of 8,192 x 6 is on the wire
       from camera 0, with 32 cycles of blanking, and their worst records
       leave 2,112 to 2,249 cycles after the reference beat, against bounds
       of 476 to 608. test ``top_default_latency_switch`` (misses ``latency``) gives 9,895 to
       10,215 cycles against the same bounds. The frames of 8,192 stay within
       their bound of 4,416, at most 2,151 and 4,106 cycles.
       test ``top_default_latency_idle`` (misses ``latency``) sends a frame of 1,754 x 11 on
       camera 1 once a frame of 2,808 x 11 on camera 3 has been published
       and the block has gone idle. The record of a component ending at
       (10, 0) is written 1,492 cycles after input pixel (13, 3) is taken,
       against 2 x 471 + 256 = 1,198. The run encoder took that pixel at
       least 698 cycles after input pixel (13, 3), more than the three rows
       and three columns that the stages are credited, and the cause was not
       traced. test ``top_relabel_rate_idle`` (misses ``latency``) misses at 4,967 cycles with
       relabeling off and 5,884 with it on, against 4,416, on the last row of
       the spiral, its third frame. The worst record of each frame grows from
       the first frame to the third (2,211, 3,976 and 4,967 cycles with
       relabeling off), which suggests that the lag left by each switch adds
       up over frames sent back to back, but this was not traced. The tests
       that stall the input miss as well, because their beats wait in the
       elastic buffer: test ``top_rate_chain`` (misses ``stall`` and ``latency``) at 7,104 cycles and test ``top_default_rate_chain`` (misses ``stall`` and ``latency``) at 8,099, besides the merge-set tests
       above. All figures are from ``make test``.
   * - Relabel ID-limit test
     - ``top_relabel_ids`` reaches 65,534 and 65,535 IDs with combs of one
       tooth per ID, which give 16 records a frame. The remap table at the
       limit therefore holds few distinct record indices, and no record index
       near 65,533 is written beside the background and dropped codes.
