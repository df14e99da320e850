=======================
Ustka-CCL Known Issues
=======================

1 Open Items
============

This list holds every failing test, missed target and feature not yet built
in this release, one line each with its reason. A failing test named here as
``test NAME`` does not fail ``make test``, which reports it on a line of its
own.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Flatten rate
     - The flatten resolves two merge-log entries per clock, newest first, and
       the row after a chain row looks up the chain oldest first, so it waits
       for nearly the whole flatten. A single row of 4,095 chained merges
       flattens in 2,065 cycles and the lag peaks at 1,583 cycles, inside the
       elastic buffer (``top_stair_chain``, ``top_stair_split``). Chains of 3
       to 127 merges repeated as often as their ranks allow are not kept up
       with (interface specification, section 12.2). test ``top_rate_chain``
       and test ``top_default_rate_chain``, with 64 chains of 63 merges every
       67 rows, stall the input 11,936 cycles over 268 rows in the minimal
       build, with the lag peaking at 5,661 cycles, and 11,140 cycles in the
       default build. The row after each chain row is held 2,710 to 3,290
       cycles, more than the 2,033 of the flatten alone, because the flatten
       also waits for the feature store to take its merges, and the rows
       between recover only 14 cycles each. The flatten was not widened. By
       the count of section 12.2, chains of 63 merges would need five entries
       per clock with the feature store's wait removed, and chains of 31
       merges or fewer more than eight.
   * - Row overhead above 16 cycles on some dense rows
     - The densest row must leave 16 of its 32 blanking cycles (interface
       specification, section 12.3). The comb meets it in the default build
       with the label image on, at 14 cycles on its worst row. Other rate
       tests print a worst densest row above 16 cycles, with a mean well
       below: the checkerboard in the default build with the label image on
       (``top_default_rate_checker``) 25 cycles against a mean of 9, the
       nested U shapes in the same build (``top_default_rate_nest``) 1,388
       against 23, and the two-sided comb in the minimal build
       (``top_rate_comb2``) 23 against 8. These tests pass with no input
       stall. Those rows were not traced, so which part of the row sequence
       they lose is not known. A probe outside
       the suite, on the first 12 rows of the comb, found 5 of its 14 cycles
       in the feature store, whose bank queues were full at one cluster of
       labels in one bank.
   * - Two-sided comb with the label image on
     - The label-image writer sends a beat of the image only once the next
       labeled run lies past it, and an empty row brings it no run. In the
       two-sided comb every eighth row is empty, so the writer sends the last
       beat of the row above it and the 1,024 blank beats of the empty row only
       when the first run of the next band arrives. It sends at most one beat a
       cycle, and with the bus taking a data beat in 70% of cycles the blank
       row took 1,389 to 1,485 cycles. Its run queue is full for nearly all of
       them, the feature store stops taking the labeler's operations, the run
       FIFO fills, and the run encoder input is held 1,387 to 1,481 cycles on
       row 16 and every eighth row after it (929 on row 8). The writer then
       takes 2,048 to 2,099 cycles on each of the other rows of teeth, 2,067 on
       average, and these rows recover only about 13 cycles each. About 1,300
       cycles of lag are added every eight rows, and test
       ``top_default_rate_comb2`` stalls the input 59,588 cycles. The hold
       begins on row 8, long before the frame runs out of IDs at the last tooth
       of row 120, and keeps its size after it. The remap buffers and the link
       and done paths never held. The stall is therefore a rate shortfall of
       the writer and no cost of LIMG_FULL, because the image needs half a data
       beat a cycle on average, within the bus bandwidth. The minimal build
       (``top_rate_comb2``) and the default build with the label image off
       (``+limg=0``, run by hand) run the same frame with no stall. The cycle
       counts were taken with ``+rate_trace`` and with probes of the writer
       outside the suite.
   * - Empty rows with the label image on
     - The label-image writer sends the blank beats of a run of empty rows only
       when the next labeled run arrives, every beat of each row at most one a
       cycle, and holds the labeler until they are sent. The default build with
       the label image on runs two frames 8,192 wide and 64 rows high in
       test ``top_default_rate_gaps``. The first holds two bands of teeth, each
       closed by a full row, with 16 empty rows between them. It stalls the
       input 20,411 cycles, and the lag at the run encoder input peaks on row
       40, the first row after the gap. The second holds 16 empty rows and then
       teeth down to a full last row. It stalls the input 20,399 cycles with
       the lag peaking on row 16, because the writer sends its first 16 rows
       only at the first run. The run encoder input is held up to 23,007 cycles
       on one row. With 4 empty rows (``+gap_rows=4``, run by hand) the two
       frames stalled 2,629 and 2,622 cycles. The minimal build
       (``top_rate_gaps``) and the default build with the label image off
       (``+limg=0``, run by hand) run the same frames with no stall. A probe of
       the writer outside the suite found that the 16 empty rows took it 23,584
       cycles.
   * - Uncorrectable error counts within one cycle
     - ECC_UNCORR and the frame-end ecc_uncorrected count take at most one
       uncorrectable error per cycle from the labeling core and one from the
       feature store, and the feature store logs at most one ECC_DOUBLE
       entry per cycle. The labeling core logs every error as its own entry
       (``core_ecc_queue``).
   * - Formal proofs of the labeling invariants
     - Apart from the equivalence table alone, every proof of the labeling
       invariants is bounded, and none covers two whole frames. The
       equivalence table alone, driven by every sequence that the labeler's
       interface rules allow, is proved unbounded for recycling: a label
       is handed out only while free, and a merged label is released only
       while live and out of reach of every lookup (``make formal-eqt``,
       tasks ``free`` and ``release``). It is also proved unbounded, by
       k-induction at depth 3, that a link lookup of a label merged in the
       current row returns a label of lower rank together with that label's
       rank (task ``link``), that a granted read of a root copy returns the
       root that the flatten last wrote for the label (task ``copy``), that
       every flatten output pair names two live labels with the winner of
       lower rank and every root array write gives the label's root as of
       the swap with that root's lower rank (tasks ``forest``, ``word`` and
       ``flat``), and that a root lookup that neither waits nor is poisoned
       gives the label itself when it was not merged, and otherwise its root
       as of the swap in one step with that root's lower rank (task
       ``root``). The bounded tasks check the same properties without helper
       invariants at depth 13 on the whole table, at depth 9 with the free
       lists cut away so that labels come back in any order (task
       ``table``), and at depth 18 with one lane of each kind and no
       completions (``make formal-eqt_narrow``). The table proofs take
       SECDED stand-ins that report no error, so they do not cover the
       error paths, and the lookup properties exclude an answer that waits
       or is poisoned. The table proofs
       take two interface rules as given: a completion never frees a label that
       a merge of the same cycle names, and a row logs at most MAX_WIDTH
       merges. The ``top_twins_*`` tests check both rules and the table's
       helper invariants in simulation, except the merge-log pending-source and
       log-read invariants (``h_log_*``, ``h_forest_merged``,
       ``h_word_target``, ``h_word_read``), because a full-size log holds
       8,192 entries. The link, forest and lookup invariants are checked
       there at the labels that each merge, lookup and flatten log read
       names, the answer cache in every cycle, and the copies' words, the
       root array entries and the lookup read stage through the reads and
       answers, not at every label in every cycle. The eight unbounded table tasks of ``make formal-eqt``
       took 24 processor-minutes together, of which the copy, forest, word,
       flat and root tasks added 19, above the 15 that were planned for
       them. Each task was run once more on a copy with its property made
       false. The copy task's copy failed from reset at step 8, and a planted
       fault (the oldest queued write taken instead of the newest) broke its
       proof. The copies of the forest, word, flat and root tasks failed only
       in the induction step, so these runs do not show that the conditions
       of those properties are reached from reset, and a bounded run of the
       flat setup was stopped at depth 12, before the flatten's first root
       array write.
       The labeling proof and the feature-store proof meet at the feature
       operation stream, whose rules ``formal/usk_feat_rules.sv`` holds once.
       The labeling proof asserts them of the labeler and the table and assumes
       that the completion offers only closed labels, and the feature-store
       proof assumes the rules and asserts the offer. The ``top_twins_*`` tests
       check the same rules in the simulator, except that no operation is
       poisoned, because an injected uncorrectable error poisons operations by
       design. The labeling proof (run encoder, labeler and table, 16 pixels
       wide, two rows high, frames of any size back to back with any gaps) is
       bounded at depth 18, which ends before the first merge (``make
       formal-label``, 412 processor seconds, 104 of them in abc bmc3). Its
       cover task reaches the first log swap at step 16, the first frame end
       with foreground at step 23 and the first merge at step 30 (``make
       formal-cover-label``, stopped during step 31 after 24 minutes). With
       every frame fixed to 4 x 2 pixels, any foreground and a beat offered in
       every cycle, the covers reach the first log swap at step 16, the first
       merge at step 30, the first frame end with foreground at step 31, the
       first close at step 35 and the first free at step 36 (``make
       formal-cover-label-frame``, stopped at step 36 after 32 minutes, short
       of its depth of 70). ``make formal-deep`` runs these frames to depth 116
       outside CI, the earlier estimate of 111 cycles for two frames with
       merges plus the feature operation register and a margin. The step at
       which the second such frame ends was not measured, as the reach task
       with one fixed frame (``make formal-reach-label``) was stopped during
       step 41 after 27 minutes with no frame end reached. ``make formal-deep``
       has not been completed. Its run on this release checked every step up to
       31, which takes in the first merge and the first frame end but not the
       first close, in 1,066 s of abc bmc3, and was stopped after step 32 had
       run for 13 minutes. The feature-store proof (feature store and
       completion, 16 labels, the area and border filters off) is bounded at
       depth 11 (``make formal-feat``, task ``bmc``, 185 processor seconds). A
       frame end with no component reaches the completion at step 11. In runs
       on the completion before its skid change, the frame-end checks (every
       closed component recorded before its frame end, the area sum, the queued
       and filtered counts) kept abc bmc3 on step 11 for 15 minutes and yices
       for 3 minutes, when the runs were stopped, and abc bmc3 had not finished
       step 11 after 5 minutes in a trial with one lane of each kind and every
       consumer ready. These checks are therefore never exercised, and one
       record per component and the area sum are not proved. Without them (task
       ``records``) the proof is bounded at depth 19 (186 processor seconds): a
       record is written only for a closed component not yet recorded, and a
       label is freed only after its record. This takes in the first component
       dones, at steps 17 and 18, and abc bmc3 had not finished step 19, the
       first free, after 7 minutes. The covers reach the first merge at step 2,
       the second frame-end record, of two empty frames, at step 15, the first
       free at step 19, the first component record at step 20 and a frame-end
       record after two component records at step 22 (``make
       formal-cover-feat``). That run was stopped after 21 minutes, during step
       23, without reaching the end record of a second frame with a merge. The
       record queue's RAM is replaced by a stand-in that keeps its first 32
       words and reads any value above them. It is exact for every task,
       because at most one record is pushed a cycle and no task of
       ``formal/feat.sby`` is deeper than 32 steps. No helper invariants were
       written for the store's pipeline, so neither property was tried with
       induction. The processor seconds were measured at a load average of 13
       to 30 on the eight-core machine. The FIFO, error log and context proofs
       are unbounded, and the record DMA proof is bounded at depth 14.
   * - CI time
     - CI runs ``make lint elab mutants test coverage formal``. On a clean
       clone with an empty HOME it passed in 37.0 minutes on an eight-core
       machine with little else running, over the half hour it aims at, and
       took 228.7 processor-minutes (``.ci/run``). A two-core machine would
       therefore need about 115 minutes or more, close to the two-hour limit
       rather than well inside it. Of that, ``make coverage`` took 99.7
       processor-minutes (28 builds in 3,068 s, 186 tests in 2,917 s) and at
       most 1.9 GB a build. The two top-level builds took 1,291 s and the
       other builds, mostly the labeler, labeling-core and feature-store
       testbenches, most of the rest, while the unit tests themselves run
       briefly. ``make test`` takes about 75 processor-minutes after the
       simulator was set to one thread a test with a compile cache. The
       coverage builds share one runtime library, the stats, stages and
       RAM-macro builds are folded into others, and the primitive and
       register builds are compiled without optimisation. Shorter frames were
       tried for four more tests and each missed points that its longer form
       reached, so none was taken: dashes of 32 rows instead of 128 missed 2
       branches, the four-camera test with frames of 32 rows instead of 128
       missed 6 points, a staircase of 128 steps instead of 512 missed 5, and
       the two-sided comb of 72 rows instead of 140 missed 2. Those points
       were compared with each test's own full form only, not with the union
       of the suite.
   * - Coverage of short forms and failing tests
     - Under coverage the rate tests of the comb, two-sided comb,
       checkerboard and chains run on 140 rows and the staircases on 512
       steps. Only the comb was compared with its full form (256 rows), and
       its short form reached every point the full form did. The two-sided
       comb, checkerboard, chains and staircases were not compared, so a point
       that only their full forms reach would go unseen. A test that fails
       under Verilator is not merged, so the points that only
       ``top_rate_chain``, ``top_default_rate_chain``,
       ``top_default_rate_comb2`` and ``top_default_rate_gaps`` reach are not
       counted. Lines 341 and 342 of ``usk_eqt_replay.sv`` and 15 branches
       (``usk_eqt_flatten.sv`` 5, ``usk_ingress_frame.sv`` 5, two in
       ``usk_limg_pass.sv``, one each in ``usk_context.sv``,
       ``usk_feat_burst.sv`` and ``usk_regs.sv``) are hit by no test and have
       no exclusion (``make coverage``, run in ``.ci/run``).
   * - Timing margin of full-size synthesis
     - Both builds meet 575 MHz in the synthesis estimate, the minimal build
       by 22.4 ps (``make synth``) and the default build by 5.7 ps
       (``make synth SYN_BUILD=default``). The worst path of the default
       build runs in the feature store, from a slot's label-image flag to
       the scheduler's bank ready flags, and that of the minimal build in the
       labeler's sweep. Earlier runs of the minimal build whose RTL differed
       only in the completion's corner-count add, which was on neither run's
       worst path, gave +10.9 ps and +43.5 ps, and the default build gave
       +7.2 ps before the labeler's feature operation outputs were moved
       onto registers, with its worst path then in the equivalence table. A
       margin of a few picoseconds can therefore become a miss after an
       unrelated change.
   * - Place and route
     - ``make pnr`` lays out the 2,048-pixel default build unit by unit, with
       the labeler and the equivalence table as one block (``label_core``).
       Every block routes with no DRC violation and no unrouted net, and 13
       of the 14 meet setup and hold at both corners. The labeling core
       misses setup at the slow corner by 178.8 ps, with a total of
       -49,884.1 ps, and meets hold at both corners, by 7.7 ps at the fast
       one (``make pnr-block BLOCK=label_core PNR_CORES=2``,
       ``make pnr-report``). It was laid out again after its feature
       operation outputs were moved onto registers, which removed the hold
       miss of 93.8 ps on ``featop.data``. The worst path now runs between
       registers, from the labeler's upper-run stage (``u_upper.stage_run``)
       to a forwarding register of the table's root copies, and the next
       ones end in the table's free lists and root answer cache. The estimate of the layout-size synthesis met
       every path of the block by 23.7 ps or more, and the layout before the
       change met its paths between registers by 32.4 ps. The outputs miss
       as well, ``runs.ready`` by 61.3 ps, on a path that holds about 400 ps
       of the buffers that hold repair added, and ``featop.data``, which now
       leaves its register with no logic behind it, by up to 33.7 ps. Both
       fall under the port timing item below. The path to ``featop.data``
       was not reported in full, so its hold buffers were not read. This was
       the second attempt at the block's output timing, and the block was
       left as it is. Completion and the label image, which missed before,
       drive their ready and bus outputs from registers.
   * - Port timing in layout
     - Ports are timed against a virtual clock that the router gives one
       latency for both corners, taken from the slow corner's tree, with the
       earliest register as its early value and the latest as its late one.
       At the fast corner an output then needs about 200 ps more delay than
       the fast tree asks for, and a path from an input straight to an output
       loses the spread between the two values (242 ps in the label image)
       from the 260 ps that the port budgets leave it. The label image's hold
       misses came from this, not from short paths, so such paths are cut by
       registers. In the labeling core the virtual clock reaches the ports
       338 ps after the edge at the slow corner, while the register behind
       ``runs.ready`` is clocked 611 ps after it, and the delay that hold
       repair adds for the fast corner then takes the rest of the slow
       corner's output budget (place and route item). Latencies for each
       corner were not set up.
   * - Equivalence of the routed blocks
     - The routed netlist of every laid-out block was proved equal to its
       layout-size netlist. The proof of the RTL against that netlist passed
       for the error log, registers, context, histogram, classifier, record
       DMA, morphology and completion, and gave no answer within 900 s for
       ingress, run encoder, gray stage, label image, the feature store and
       the labeling core (``make pnr-eq``). After its first stage was built
       on the skid buffer primitive, the proof of completion gave no answer
       on one thread (``make pnr-eq BLOCK=completion PNR_CORES=1``) and
       passed within 900 s on two (``PNR_CORES=2``). On ingress, tried by hand on the
       same job, a run of 1,500 s, registers paired by name, a search of
       moved registers only, registers without reset started from a value
       chosen after reset, and a netlist synthesized with no power-up value
       chosen and no rewrites that are hard to prove each gave no answer.
       Synthesis
       leaves 43 fewer register bits in ingress than the RTL has, 14 of them
       found constant, so the registers cannot be paired one to one.
   * - Four cameras at full height
     - ``top_cams`` and ``top_default_cams`` stream frames of 128 rows. Whole
       5,120-row frames were not simulated, so the figure of 20 frames per
       second is worked out from the per-line and per-switch figures.
   * - Late frame-end entry of the label image not reached
     - The writer of the label image can finish a frame when the next
       frame's run arrives, and the frame's slot can then be released before
       its own frame-end entry reaches the label image, which drops it. The
       label image checker counts such late entries (cover point
       ``c_late_end``). Only the random test of the default build with seed
       1,006, run on the design before the label image's bus outputs were
       registered, was seen to reach the case. On this release it was not
       reached by that test, by the same test with seeds 3, 1,001 to 1,005
       and 1,007, by ``top_limg_random_all`` or by seven
       ``top_default_rel_*`` tests, so no test is known to drive a late end
       entry.
   * - Simulator slow mode in long tests
     - On a loaded machine the simulator sometimes restarts a long run in a
       slower mode, and ``core_lab_stair``, ``top_stair_chain`` and
       ``top_stair_split`` then reached the 30-minute limit of the test
       runner. Each passed when run again alone. The two staircase tests
       reached the limit again after 339 and 278 processor seconds in
       ``make test JOBS=8`` at a load average near 60. On one thread they
       take about 400 processor seconds each. The simulator also records the
       slow mode in its build cache, and for a while after that every test
       of the same build starts in the slow mode and leaves the cached code
       unused. In ``make test JOBS=3`` four builds were marked in the last
       eight minutes of the run. Run alone through ``tools/sim.sh``,
       ``top_rel_faults`` then took 21 processor seconds with the mark, and
       17 and then 7.5 from a copy of the cache without it. The marks are
       not cleared.
