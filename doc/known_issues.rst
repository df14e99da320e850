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
   * - Sustained rate with the label image on
     - At width 8,192 a row of 4,096 runs keeps the sweep, the feature store
       and the label-image path at two runs per clock, so the 32 cycles of
       blanking must cover every per-row cost. With the label image on, the
       sweep loses 9 cycles at each row start, 5 in retirement and about 6 in
       row sequencing, the rightmost-run table's write queues hold it 14
       more, and the feature store's bank queues 6 to 12 more. Probes
       outside the suite, on the first 96 rows (``+rate_height=96``), found
       that the label-image unit never held the store. On every other row
       the store's reorder buffer of 64 runs was full for 6 cycles, and the
       store held the labeler 13 cycles on that row against 5 on every row
       with the label image off. The lag grows
       about 8 cycles a row, and test ``top_default_rate_comb`` stalls the
       input 2,466 cycles over 512 rows. Deeper queues only move the hold,
       so the sweep's row-start and retirement cycles must overlap the row
       before. The minimal build keeps the lag at 12 cycles.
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
       them.
       The labeling proof and the feature-store proof meet at the feature
       operation stream. The labeling proof shows that the labeler and the
       table keep the stream rules of ``formal/usk_feat_rules.sv``, and the
       feature-store proof assumes exactly those rules, while the
       completion's offer of closed labels is shown by the second proof and
       assumed by the first. The labeling proof builds 16 pixels wide and
       two rows high and is bounded at depth 18, which ends before the first
       merge. Its cover task reaches the first log swap at step 16 and the
       first frame end at step 23, and with a fixed frame of 4 x 2 pixels
       the first merge at step 30. A frame of two rows with a merge takes
       about 51 cycles in the labeler, so two whole frames with merges would
       need a depth of about 111. The feature-store proof, with completion,
       is bounded at depth 11, before its first component record at step 20,
       so one record per component and the area sum are not proved. Both
       engines stall at step 11 of the feature-store proof, and abc bmc3
       slows down sharply past step 16 of the labeling proof. The FIFO, error log and
       context proofs are unbounded, and the record DMA proof is bounded at
       depth 14.
   * - Coverage outside CI
     - CI runs ``make lint elab mutants test formal``, which took 37 minutes
       and 178 processor-minutes on an eight-core machine shared with other
       jobs, so about 90 minutes are expected on two cores. ``make coverage``
       needs 31 Verilator builds (29 when the folded stats and stages builds are not
       counted twice). Measured builds took 177 to 277 s of processor time
       for the labeler and labeling-core testbenches. The default top-level
       build took 109 s of processor time and 2.0 GB to generate, then 655 s
       to compile at two jobs with at most 0.8 GB per compiler, in 10 minutes
       at a load average of about 28. The minimal top-level build took 739 s
       and 1.8 GB. The 98 top-level tests took 3,132 s of processor time
       (``make coverage COVERAGE_ONLY=^top_``). With about 42
       processor-minutes for the unit and labeling-core builds and tests,
       the whole run is estimated at 120 processor-minutes, over the 40 to
       50 that CI can spare, so it stays outside CI.
   * - Coverage not complete
     - ``make coverage`` was not completed on this release. The top-level
       tests were run on their own (``make coverage COVERAGE_ONLY=^top_``) on
       commit e893e4c, with the exclusions of commit 26442e8. Of 98 tests, 75
       passed and 23 failed under Verilator, 5 of them known failures listed
       here. The other 18 pass in the simulator: ``top_stats_gray``,
       ``top_stats_morph``, ``top_stats_morph_x``, ``top_stats_switch``,
       ``top_stats_switch_wide``, ``top_stats_hist``,
       ``top_default_switch``, ``top_default_cams``, ``top_cams``,
       ``top_limg_switch_all``, ``top_rel_sizes``, ``top_rel_faults``,
       ``top_stages_rel_faults``, ``top_stats_rel_ring_multi``,
       ``top_default_rel_ring_multi``, ``top_default_rel_reset``,
       ``top_default_rel_slow_bus`` and ``top_stats_rel_set_reset``. In most
       of them a frame handed to a camera is never committed. Seventeen of
       them failed because the camera model made two nonblocking writes to
       TVALID in one time step at the end of a frame, and Verilator with
       timing does not let the last one win as the language requires, so a
       frame reached the design without its start-of-frame beat and was
       dropped as specified. The model now drives its pins at the falling
       edge from values set with blocking writes. The seventeen tests passed
       under Verilator with that model and the coverage options, and every
       top-level test passes or fails as before in the simulator, but the
       coverage figures below were not measured again with it.
       ``top_stats_rel_set_reset`` fails because the fold runs it in the
       default build, where it sets the label image option directly, so it
       repeats the default-build test of a set kept through reset, whose
       expectation changed on this release, and the fold must leave it out.
       A second pass on the same tree ran 15 of the 33 unit and
       labeling-core builds and 67 of their tests before it was stopped
       (``limg_random`` failed, on an end-row assertion of the label-image
       checker that was corrected later on this release for late frame-end
       entries). Over the 141 passing tests, 99.9% of lines and 99.0% of
       branches are hit (``rtl/label`` 99.8% and 99.1%, ``rtl/regs`` 98.7%
       and 96.8%, ``rtl/ingress`` 100.0% and 96.4%, every other folder 100%
       of lines and at least 97.4% of branches), and all 51 cover points.
       ``usk_ram_banked.sv``, ``usk_ram_sp.sv`` and the SECDED files are
       measured only in unit tests that did not run, so they have no
       figure and four exclusions of ``usk_ram_sp.sv`` match no point.
   * - Timing margin of full-size synthesis
     - Both builds meet 575 MHz in the synthesis estimate, the default build
       by 7.2 ps (``make synth SYN_BUILD=default``). Two runs of the minimal
       build whose RTL differed only in the completion's corner-count add,
       which was on neither run's worst path, gave +10.9 ps and +43.5 ps
       (``make synth``), so a margin of a few picoseconds can become a miss
       after an unrelated change. The worst path of the default build, from
       a link port's forwarding register in the equivalence table to its
       root answer cache, was also the worst of the first minimal run.
   * - Place and route
     - ``make pnr`` lays out the 2,048-pixel default build unit by unit, with
       the labeler and the equivalence table as one block (``label_core``).
       Every block routes with no DRC violation and no unrouted net, and 13
       of the 14 meet setup and hold at both corners. The labeling core
       misses on its feature operation outputs alone: setup at the slow
       corner by 0.3 ps (``featop.data[746]`` and ``[773]``, total -0.5 ps)
       and hold at the fast corner by 93.8 ps (``featop.data[231]`` and
       ``[481]``, total -1,851.6 ps). Each such path runs from an entry of
       the labeler's feature operation queue (``u_ops.fo_mem``) through the
       queue's read multiplexer to the port. Hold needs about 95 ps more
       delay at the fast corner, and the slow corner has no setup slack left
       for it, which is the port timing item below. Its paths between
       registers meet, with 32.4 ps of setup slack at the slow corner and
       9.0 ps of hold slack at the fast one. The table's link copies and
       error flags, on which earlier layouts missed, now meet, and setup
       repair was enabled on this block again. Completion and the label
       image, which missed before, drive their ready and bus outputs from
       registers (``make pnr-block BLOCK=label_core``, ``make pnr-report``).
   * - Port timing in layout
     - Ports are timed against a virtual clock that the router gives one
       latency for both corners, taken from the slow corner's tree, with the
       earliest register as its early value and the latest as its late one.
       At the fast corner an output then needs about 200 ps more delay than
       the fast tree asks for, and a path from an input straight to an output
       loses the spread between the two values (242 ps in the label image)
       from the 260 ps that the port budgets leave it. The label image's hold
       misses came from this, not from short paths, so such paths are cut by
       registers. Latencies for each corner were not set up.
   * - Equivalence of the routed blocks
     - The routed netlist of every laid-out block was proved equal to its
       layout-size netlist. The proof of the RTL against that netlist passed
       for the error log, registers, context, histogram, classifier, record
       DMA, morphology and completion, and gave no answer within 900 s for
       ingress, run encoder, gray stage, label image, the feature store and
       the labeling core (``make pnr-eq``). On ingress, tried by hand on the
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
