=======================
Ustka-CCL Known Issues
=======================

1 Open Items
============

This list holds every failing test, missed target and feature not yet built
in this release, one line each with its reason. A failing test is named here
as test ``NAME`` (misses ``FIGURE``), where the figure is ``stall`` for input
stall cycles or ``latency`` for record latency, and two figures are joined by
"and". Such a test does not fail ``make test`` or ``make coverage`` when every
error it reports is a miss of a figure named for it, and it is then reported
on a line of its own. Any other error, a failed assertion or a watchdog stop
fails the run as it does for any other test. A test that a design fault not
yet mended makes fail is named as test ``NAME`` (fails). Any run of it that
ends without a simulator crash is reported on a line of its own as a known
failure and does not fail the run.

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
       with (interface specification, section 12.2). test ``top_rate_chain`` (misses ``stall`` and ``latency``) and test ``top_default_rate_chain`` (misses ``stall`` and ``latency``), with 64 chains of 63 merges every 67 rows, stall the input
       5,791 cycles over 268 rows in the minimal build, with the lag peaking
       at 4,523 cycles, and 6,607 cycles in the default build (``make
       test``). Release 1.0 stalled 11,936 and 11,140
       cycles. The row after each chain row is held longer than the 2,033
       cycles of the flatten alone, because the flatten also waits for the
       feature store to take its merges, and the rows between recover only
       part of their blanking. The flatten was not widened. By the count of
       section 12.2, chains of 63 merges would need five entries per clock
       with the feature store's wait removed, and chains of 31 merges or fewer
       more than eight. The fix chosen is per-row merge sets, in which a chain
       of any length only renames one set and the next row reads each merged
       label's root from its set's entry, with a union log flattened newest
       first and lookups that follow up to two forward hops themselves (design
       review M1 to M5). It has not been built, so the table and its proofs
       are unchanged.
   * - Merge-set rate tests
     - These tests hold patterns for the merge sets to zero input stalls at
       width 8,192. They stall on the present table, which flattens
       merge-log entries newest first, and the stalls were not traced to
       their cause.
       test ``top_rate_stairs`` (misses ``stall`` and ``latency``), with bands of staircases of 3, 7 and 15
       merges over 268 rows, stalls the input 98,398 cycles, with the lag
       peaking at 7,146 cycles and the latency at most 7,315 cycles.
       test ``top_default_rate_stairs`` (misses ``stall`` and ``latency``) stalls 113,222 cycles, with the lag
       peaking 7,882 cycles above its least row and the latency at most
       7,325 cycles. That frame uses more than
       65,534 IDs, so its label image is marked invalid and LIMG_FULL is
       logged, as the testbench expects. test ``top_rate_three_hop`` (misses ``stall`` and ``latency``), with
       three-level nests every 16 rows over 270 rows, stalls the input 581
       cycles, with the lag peaking at 2,780 cycles and the latency at most
       5,003 cycles. test ``top_default_rate_three_hop`` (misses ``stall`` and ``latency``) stalls 14,701
       cycles, with the lag peaking 3,700 cycles above its least row and the
       latency at most 5,823 cycles. Its densest rows, the stripes under
       each lookup row, lose 127 cycles on average and 254 at most with the
       label image on, against a mean of 14 in the minimal build.
       The comb of review case M1 (``top_rate_m1_comb``,
       ``top_default_rate_m1_comb``) passes with no stall. The present
       labeler folds merges of one clock that form a chain into merges to
       the last winner, so a probe outside the suite found that comb's
       7-column form logging 588 unions per union row rather than about
       1,170, and no lookup of a forwarded set on the row below, because
       every run stores its final root. Its 12-column arch form logs 681
       unions per union row and is looked up in forwarded sets
       (``core_unwritten``).
   * - Row overhead above 16 cycles on some dense rows
     - The densest row must leave 16 of its 32 blanking cycles (interface
       specification, section 12.3). The comb meets it in the default build
       with the label image on, at 14 cycles on its worst row. Other rate
       tests print a worst densest row above 16 cycles, with a mean well
       below: the checkerboard in the default build with the label image on
       (``top_default_rate_checker``) 25 cycles against a mean of 9, and
       the two-sided comb in the minimal build (``top_rate_comb2``) 23
       against 8. These tests pass with no input
       stall. Those rows were not traced, so which part of the row sequence
       they lose is not known. A probe outside
       the suite, on the first 12 rows of the comb, found 5 of its 14 cycles
       in the feature store, whose bank queues were full at one cluster of
       labels in one bank.
   * - Label image after an uncorrectable feature-store error
     - A double-bit error in a feature-store read clears the record's
       provisional ID, so that a damaged ID never reaches the label image.
       The completion then sends no remap entry for that root, and the store
       sends no link for a loser merged into it later. The remap pass reads
       every ID below the frame's count and so reads entries that were never
       written. In the simulator such an entry is unknown on a buffer's first
       use after reset, and the pass stops in mid-table: the frame is never
       published, the next frame is dropped for a full ring, and the beats
       already queued of the cut burst join the next frame's first remap
       burst (25 beats for AWLEN 15). In silicon the pass would finish and
       publish the frame with stale entries for those IDs and status bit 7
       clear. test ``top_default_pair_inject`` (fails) shows it, and
       ``top_default_pair_inject_limg_off`` passes the same injections with
       the label image off. A mend that marks such a frame at its frame end
       and writes its whole table as 0xFFFF ended every round when tried on
       a copy outside the tree, and is not built. That test then still
       differs from the reference model in status bit 7, which the RTL clears
       for a poisoned frame and neither the model nor section 7.4 of the
       interface specification does. The label-image check of the top-level
       testbench skips every frame with an injection.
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
       answers, not at every label in every cycle. The eight unbounded table
       tasks took 24 processor-minutes together, of which the copy, forest,
       word, flat and root tasks added 19, so those five run outside CI (``make
       formal-slow``). Each task was run once more on a copy with its property
       made false. The copy task's copy failed from reset at step 8, and a
       planted fault (the oldest queued write taken instead of the newest)
       broke its proof. The copies of the forest, word, flat and root tasks
       failed only in the induction step, so these runs do not show that the
       conditions of those properties are reached from reset, and a bounded
       run of the flat setup was stopped at depth 12, before the flatten's
       first root array write.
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
       run for 13 minutes.
       The feature-store proof (feature store and completion, 16 labels, the
       area and border filters off) runs on a trimmed build (``USK_FEAT_TRIM``)
       whose records hold only the area and the bounding box, so the other
       fields, the label image and the gray statistics are not covered. It is
       split at the records that leave the store. The record properties are
       that every record is of a closed label not yet recorded, in its slot,
       with the area of its runs and merged labels, that a frame end follows
       every record of its frame, and that a label is freed only after its
       record. They are bounded only, and no bounded run that passes yet
       reaches a component record. Task ``bmc`` checks them all at depth 11
       (``make formal-feat``, 354 processor seconds, outside CI). Task
       ``records`` checks them without the frame-end checks at depth 19 (``make
       formal-feat-deep``, outside CI), because the first component record
       comes at step 18 at the earliest. A copy with ``p_done_area_label`` made
       false passed at depth 18 (420 processor seconds), which shows that no
       record comes earlier, and at depth 19 failed from reset at step 18, on
       the first component record, after 102 s of abc bmc3. In two runs with
       abc bmc3, ``records`` checked every step up to 17 within about 9 minutes
       wall, front end included, and step 18 had not finished after 11 and 13
       more minutes, at load averages of 12 to 27, when the runs were stopped.
       With smtbmc and bitwuzla the same task reached step 8 in 6 minutes and
       was stopped. Task ``deep`` (depth 40, all checks) has not been run. The
       earlier failure of ``records`` at step 17 came from the stream rules,
       not from the store. They let through a fresh add with neither area nor
       tally, which the store drops as empty, so the label's record of its last
       use was closed in its place. Once that was ruled out, the task failed at
       step 18 on two overlapping runs of one label in one operation, whose
       joined area overflows the run's area field. The labeler sends neither.
       The rules now require that an add is a run whose area is its length or a
       tally of zero area, that a fresh add is never a tally, and that the runs
       of one operation share a row and do not overlap. The labeling proof
       asserts these rules of the labeler, and the five ``top_twins_*`` tests
       check them and pass. The store itself does not guard against a stream
       that breaks them. One record per component is not proved unbounded. No
       helper invariants were written for the store's pipeline. k-induction at
       depth 8 (task ``records_kind``, yices, 402 processor seconds) passed its
       base case and failed in the induction step on ``p_ended_pending`` from
       an unreachable state, and abc pdr (task ``records_pdr``) was stopped
       undecided after 21 minutes, both by ``make formal-feat-unbounded``.
       These were the two attempts, so the record properties stay bounded, at
       depth 19 for ``records``. The covers (``make formal-cover-feat``, smtbmc
       with yices) reached the first merge at step 2, the second frame-end
       record out of the queue at step 15, the first free at step 20 and the
       first component record out of the queue at step 21, and the run was
       stopped after 20 minutes in step 22. It had not reached a frame end
       after two records, nor two whole frames of at most 4 x 2 pixels with a
       merge, a close and a free in each (``c_two_frames_full``), so no bounded
       depth is shown to cover two such frames, and depth 19 does not. The area
       sum is stated in its invariant form for 1-induction with the store and
       the completion cut away (``make formal-feat-sum``): for a watched slot,
       the pixels counted so far equal the areas of the open labels, of the
       closed labels that wait for their records and of the records written,
       and at each frame end the record areas equal the frame's pixels. The
       solvers have not decided it, so the area sum is not proved and the task
       is not run in CI. With every slot at once, the induction step ran 16
       minutes with bitwuzla (3.5 processor-minutes) and 8 with yices, and abc
       pdr ran 9 minutes, with the sums cut to 8 bits bitwuzla ran 11 minutes
       and abc pdr 11, and with one watched slot bitwuzla ran 5 minutes (0.5
       processor-minutes), each without an answer when stopped, at a load
       average of 40 to 66 on the eight-core machine. A bounded run of the same
       setup from reset, with the frame-end sum made false, did not finish step
       2 in 8 minutes, so the sums over labels appear to be what the solvers
       cannot handle. They were not repeated after the stream rules changed.
       The ``top_twins_*`` tests check the sum and its helper invariants in
       every cycle, except the sums over labels, the open labels of an ended
       frame and the label slots of the stream rules, which they check at frame
       ends. The task takes the record properties as given. The records that
       leave the record queue are checked against the frame's areas and closes
       only in the ``top_twins_*`` tests. The labeling side of the same claims,
       with ghost label states against the table with merge sets, is not
       written. The FIFO, error log and context proofs are unbounded, the error
       log with its six sources, the relabel engine among them, and the record
       DMA proof is bounded at depth 14.
   * - Coverage of short forms and failing tests
     - ``dv/coverage_skip.txt`` was chosen by ``make coverage-survey`` from
       the per-test data of a coverage run of the whole list on this
       release's RTL, in which the rate tests of the comb, two-sided comb,
       checkerboard, nested U shapes and chains ran on 140 rows and the
       staircases on 512 steps beside their full forms. Each short form
       reached what its full form reached, and the selection keeps none of
       them. One branch of that run's union is spared, reached by a test
       whose build serves no other kept test: ``usk_classifier.sv`` line 234
       (``classifier``). The short forms of the chain tests missed their
       stall and latency figures as their full forms do, and
       ``top_limg_late_end`` failed in that run, so these have no data in
       it. That test has since been made to reach its case in both
       simulators, and it runs under coverage. A listed test that runs
       under coverage and fails by its listed misses alone merges its data,
       so the selection counts such data too. It keeps
       ``top_relabel_rate_idle`` for a cover point of the plan that only the
       two full-rate relabel tests reach, and leaves the other listed tests
       out. Lines
       341 and 342 of ``usk_eqt_replay.sv`` and 18 branches
       (``usk_context.sv`` 5, ``usk_ingress_frame.sv`` 5,
       ``usk_eqt_flatten.sv`` 5, one each in ``usk_feat_burst.sv``,
       ``usk_limg_pass.sv`` and ``usk_regs.sv``) are hit by no test of the
       list and have no exclusion. Which branches they are was not looked
       up. The survey's union held 99.9% of lines (3,437 of 3,439) and 99.2%
       of branches (2,118 of 2,136), and all 72 cover points of the plan.
   * - Timing of full-size synthesis
     - In the synthesis estimate of this release, under the even port
       budgets, the minimal build meets 575 MHz by 5.3 ps (``make synth``),
       on a path in a lane of the feature store's apply stage from its source
       register (``u_apply.source``) to its carry register
       (``u_apply.mid_carry``). The default build misses by 42.1 ps (``make
       synth SYN_BUILD=default``) on the path from ``rst_n`` to
       ``m_axi_rready``, which the relabel engine's read channel drives from
       the reset alone and which has the reset's budget of 20% of the
       period. A run of the default build on the RTL before the last change
       to the feature store's done queue, which is far from that path, met
       by 4.1 ps with its worst path from ``rst_n`` to ``irq_err``, and the
       relabel engine meets setup in its own layout. Runs of the same build
       have moved by 30 to 45 ps after changes away from their worst paths.
       Alone, under the earlier budgets, the labeler meets by 12.1 ps (``make
       synth-unit UNIT=labeler``).
   * - Place and route
     - ``make pnr`` lays out the 2,048-pixel default build unit by unit, with
       the labeler and the equivalence table as one block (``label_core``).
       The labeling core, the feature store, the completion and the label
       image were laid out on the RTL of this release, and the other eleven
       blocks in the release before, whose RTL of theirs differs from this
       release's only in a package constant that none of them uses. All use
       the port budgets of ``syn/usk_top.sdc`` (README, section 5.1). All 15
       route with no DRC violation and no unrouted net, meet hold at both
       corners and pass both equivalence proofs, and 14 meet setup at both
       corners.

       The feature store misses setup at the slow corner by 19.2 ps, with a
       total of -392.3 ps, and meets it at the fast one (``make pnr-block
       BLOCK=feature_store PNR_CORES=4``, ``make pnr-report``, 27 minutes
       wall and 12.0 GB at its peak). Its worst paths run from the
       ``done.ready`` input, which has half the period, to the enables of
       the done queue's port pair (``u_retire.out``), about 1,480 registers.
       That is its best figure of two layouts of this release. The first
       missed by 322.6 ps on paths from ``done.ready`` through the pair's
       load decision into the done banks, which no longer wait on that
       input. Its layout in the release before missed by 14.1 ps on the
       ``done.data`` port, which is now driven from registers.

       The labeling core meets setup by 39.9 ps. Its layout in the release
       before missed by 110.6 ps on the labeler's loop of one step a clock,
       from the window's held runs (``u_window.held``) to the sweep's merge
       register (``u_sweep.merge_q``). That loop did not change, so its
       margin rests on one layout.
   * - Port timing in layout
     - Ports are timed against a virtual clock that follows the block's own
       clock tree, with each corner in a timing mode of its own, so that the
       fast corner's port checks use the fast tree (``tools/README.rst``,
       section 4). The early and late values of the virtual clock span the
       block's earliest and latest registers, so a path from the reset input
       to an output, the only kind of path from an input straight to an
       output that the units keep, loses that spread. Only the steps that
       time the design run in two modes.
   * - Record latency with relabeling since the DMA's registered readies
     - The record DMA takes the label-image writers' addresses and data, and
       the final-image data, through bypass buffers whose readies are
       registers, and grants a final-image address from registered state, in
       which case it goes ahead of a label-image address that arrives in the
       same cycle. With relabeling on, the worst record of
       ``top_relabel_rate_idle`` rose from 4,951 to 5,549 cycles (mean 4,826)
       against 4,416, while that of ``top_relabel_rate`` fell from 10,645 to
       10,411, and the figures with relabeling off moved by at most 14
       cycles. With the finished components leaving the feature store two a
       clock, the worst records of ``top_relabel_rate`` are 9,218 cycles with
       relabeling off and 10,431 with it on (``make test``).
       Both tests missed ``latency`` before. The cause was not traced. A
       suspect is a label-image burst that waits behind a final-image burst
       of up to 16 beats granted in the same cycle.
   * - Equivalence of the routed blocks
     - Ingress, the run encoder, the gray stage, the label image and the
       feature store are proved module by module (``tools/README.rst``, section
       5). Their layout-size netlist keeps the modules named in
       ``PNR_KEEP_<block>`` with the ports of their text, each module is proved
       against its own RTL from reset, and the block's top against its RTL with
       these modules as black boxes, so registers that synthesis removes as
       constant are proved constant in the RTL. Where the reference's findings
       name an x, the proof lets the netlist take any value there. Ingress's
       top takes this for reads past the end of the three-entry output queue of
       ``usk_fifo_flop`` and of a RAM wrapper, where simulation gives x, and
       gave no answer in 900 s without it. The same rule applies to the flat
       proofs. On the layouts of this release every proof of every block
       passed (``make pnr-eq``), the labeling core's and the relabel engine's
       flat, where their earlier RTL proofs had given no answer within 900 s.
       The labeling core's RTL proof took about three minutes of its budget.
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
       carries a dot every 16 columns, and follows the slot's release by
       about 6,000 cycles in both simulators.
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
       not cleared. The simulator compiles the code that a run needs on a
       second thread while the run goes on, and keeps it in the build cache
       for the next run of the same build. ``core_tp_stair`` took 60
       processor seconds with an empty cache (28 of them on that thread),
       22 seconds when run again, and 27 after ``core_tp_comb`` had rewritten
       the entry. A third run in a row on a loaded machine replaced the
       compiled code with a slow mark and took 48 seconds. Running the
       quickest test of each build first, so that the long ones find its
       code, saved nothing: ``top_rate_comb`` took 116 processor seconds
       after ``top_smoke`` against 117 from an empty cache, and
       ``top_throughput`` 88 against 80. Turning off the simulator's own
       check of its compiled code against a plain run cut 11 to 17 percent
       but was not taken, because it is a check. These figures were taken
       at a load average of 25 to 50 on the eight-core machine. In a later
       measurement at a load average of 8 to 20, with an empty cache each
       time, ten top-level tests of 4 to 79 processor seconds (five of the
       minimal build, two of the stats build and three of the default build)
       took 352 and 307 processor seconds in all one at a time and 256 at two
       jobs, against 359 in the ``make test`` of ``dv/tests.times``.
       Alone, ``top_default_rate_comb`` took 212 against 219 and
       ``top_rate_comb2`` 203 against 150. No step like a slow mode was
       seen, and the spread follows the machine's load. The
       build cache holds one entry per build with the code of the last run
       that wrote it. ``top_rel_faults`` took 48 processor seconds from an
       empty cache, 8.4 right after itself and 34 to 36 after another test
       of its build. The ten tests took 246 on the cache of an earlier pass,
       so a cache kept between runs would save about a quarter, but a clean
       clone starts without one. A test with a random start state neither
       uses nor rewrites the entry. The simulator's profile of
       ``top_rate_comb`` counts the activity of each signal, not processor
       time, and no testbench signal in it changed more often than the cycle
       counters and the pixel stream, so no testbench hot spot was found.
       A later measurement, one test at a time through
       ``dv/scripts/run_tests.sh`` at a load average of 2 to 8, found that an
       entry holding suitable code saves most of a long test as well.
       ``top_rate_comb`` took 122 processor seconds from an empty cache and
       45 right after itself, and ``top_rate_gaps`` took 141 and 36. After
       ``top_rate_comb``, ``top_rate_gaps`` took 30 and ``top_rate_comb2`` 93.
       After ``top_rel_faults``, ``top_rate_gaps`` took 103 and left the
       entry marked slow. In the default build ``top_default_rate_gaps``
       took 241 from an empty cache and 57 after ``top_default_rate_comb``,
       which took 210 after it. Two runs of ``top_rate_comb`` right after
       itself gained nothing (107 against 105, 128 against 122), and each
       had started on an entry marked slow or not yet linked in place. The ten
       ``top_rate_*`` tests of the minimal build took 1,077 processor seconds
       at two jobs from one empty cache, against 1,352 in ``dv/tests.times``.
       The simulator keeps one entry per build and has no option for more. A
       cache folder per test saves nothing on a clean clone, where every
       test runs once.
       The simulator sizes its pool of worker threads by the processors that
       the run may use, whatever its thread options say. Alone and with no
       cache, ``top_rel_faults`` took 46 processor seconds with all eight
       processors, 31 when held to two and 19 when held to one, and
       ``top_rate_comb`` took 105 to 149, 97 and 86. Ten top-level tests of
       the minimal build took 345 processor seconds at two jobs with each run
       held to a processor of its own, against 436 without. This was not
       taken, because turning off the simulator's own check of its compiled
       code saved 8 of 46 seconds with all processors and nothing with one
       or two, so the check appears not to run on a held run. With the full
       check, one processor took 47 seconds.
       The simulator's Verilator-compatible mode built the minimal testbench
       ahead of time in 11.5 processor seconds, and the program ran
       ``top_rel_faults`` in 18 seconds but ``top_rate_comb`` in 384. Its
       batch mode, which elaborates once for many tests, took 653 processor
       seconds for the ten tests above. Neither was taken.
   * - Record latency beside full-rate relabeling
     - test ``top_relabel_rate`` (misses ``latency``) streams four frames 8,192 wide and 16 rows
       high back to back with the label image on (comb, checkerboard, spiral
       and 327 blobs), first with relabeling off and then with each frame
       relabeled while the next one is labeled, under 70% bus backpressure
       (review E4). Neither pass stalls the input, and all four final images
       are correct. A record leaves up to 9,218 cycles after the block input
       beat that completes its last pixel's windows with relabeling off and
       up to 10,431 with it on (means 4,852 and 6,034), against 4,416, and up
       to 8,217 and 8,865 cycles after its last pixel entered the run encoder
       (``make test``). Counted from the run encoder input, every late record
       belongs to the spiral, or to the blobs frame behind it. The spiral's
       last row ends about 512 components, which complete at about one
       record per four cycles while the first row of the blobs frame is
       swept, and that row's label image needs 1,024 beats of the same line.
       The line then asks for about 3,070 write beats, against 2,080 cycles
       with a ready bus and about 1,460 at 70% readiness, so the records
       leave one every 17 cycles or so and fall behind. This record rate is
       beyond the bus bandwidth for which section 12 of the specification
       states the bound, so the test holds the design to more than the
       specification asks. The same test on three frames
       (``top_relabel_rate_idle``), with the spiral last and followed by
       idle, keeps every record within 3,961 and 3,943 cycles of the run
       encoder input, but misses the bound from the block input (next item).
       A probe of the first pass over the 7,600 cycles after the spiral's
       last row found 1,852 record beats and 3,303 label-image beats on the
       data channel, the response tracker never full and the DMA's record
       input held in 6,395 cycles. A record's address wins, but its data
       waits in the arbiter's order behind the label-image bursts granted
       before it, and once four records wait the record queue is held. An
       arbiter that let at most two label-image bursts wait ahead of the
       records lowered the maxima to 7,554 and 7,491 cycles but not the
       record rate, and was not kept. Giving the records the data channel
       outright would take about 2,900 cycles for their 2,048 beats, and by
       an estimate the label image would then hold back the labeler for
       about 2,400 input beats, close to the 2,560 that the elastic buffer
       holds, so it would trade the latency miss for a likely input stall.
       Whether the pattern or the bound of this test changes is open. Note
       that the arbiter gives record writes priority on the address channel
       only, while section 7.4 of the specification gives them priority
       without that limit.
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
       relabeling off and 5,549 with it on, against 4,416, on the last row of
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
       near 65,533 is written beside the background and dropped codes. Its
       earlier form, one dot and one record per ID, reached that index but
       took 743 processor seconds under coverage in the CI run of release
       1.1.
