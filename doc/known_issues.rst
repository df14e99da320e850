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
     - The flatten resolves two merge-log entries per clock, not eight
       (review F5), and its root array is indexed by label rather than by
       log index. A staircase of 4,095 chained merges takes 2,065 cycles to
       flatten. Followed by dense rows at width 8,192 it still runs with no
       input stall, because the lag behind the input peaks at 1,583 cycles
       inside the elastic buffer (``top_stair_chain`` and
       ``top_stair_split``).
   * - Timing of the default build
     - Synthesized at full size, the minimal build meets 575 MHz by 12.3 ps
       (``make synth``), but the default build misses it by 6.0 ps
       (``make synth SYN_BUILD=default``) on the feature store's adder that
       joins two folded runs. An earlier run of the default build missed by
       1.1 ps in the labeler's count of unlabeled pixels, which is now
       registered.
   * - Injection bit range
     - An injection whose bit number is at or above the codeword width of
       the chosen memory, which the specification does not allow, flips
       nothing and stays armed.
   * - Error log under repeated errors
     - Two uncorrectable errors of one memory within a few cycles in the
       labeling core are logged as one ECC_DOUBLE entry, while ECC_UNCORR
       counts both.
   * - Watch list full
     - A ninth watched root is dropped as the specification states, but no
       test reaches WATCH_FULL.
   * - Tallies ahead of the scan column
     - The labeler relies on the run-stream rule that a tally never goes out
       ahead of the scan column that passes its upper run. The run encoder
       keeps it. The labeling-core testbench's ``tally_ahead`` case breaks
       the rule on purpose, stalls the sweep for good, and is not in the
       suite.
   * - Unchecked stream rules
     - The feature store folds same-label runs of one transfer into one
       update, which relies on the labeler never sending overlapping runs of
       one label on one row. The rightmost-run table is read only for roots
       written in the row before. Neither rule has an assertion.
   * - Gray features in every build
     - The gray sum, minimum and maximum are kept in every build, while the
       plan ties them to GRAY_STATS. A build without GRAY_STATS therefore
       carries their storage.
   * - Formal proofs of the labeling invariants
     - The labeling and area-sum properties are only bounded (depth 21 for
       the labeler and table, 14 for the feature store and completion), which
       stops before the first merge and the first frame end, so the
       16-pixel proof that the specification asks for is not met. The
       labeling proof runs at width 128 with frames of at most 16 pixels. The
       feature-store proof was run on the store before its last timing
       changes (paired adds, split adders, one more pipeline stage).
   * - Coverage not complete
     - ``make coverage`` over 114 tests (every test but the top-level tests
       of the builds ``stages`` and ``stats`` and the formal twins) measured
       99.8% of lines and 99.2% of branches, with all 51 cover points hit and
       no stale exclusion, but on the tree before the labeling core moved to
       banked single-port RAMs and the feature store to merge bursts. The
       reworked labeler, table and feature store have not been measured, so
       the target is not shown for this release.
   * - Coverage and formal proofs outside CI
     - CI runs ``make lint elab mutants test``. ``make coverage`` and
       ``make formal`` are not in CI, because together they would take CI
       past half an hour on eight cores (the feature-store proof alone took
       about an hour of wall time on a loaded machine).
   * - Place and route
     - ``make pnr`` lays out the 2,048-pixel minimal build unit by unit,
       because the whole top is about 372,000 cells. Record DMA, registers,
       error log, context and run encoder route clean and meet setup and
       hold at both corners, and so does the classifier. The labeler, the
       equivalence table, the feature store, completion and ingress were not
       laid out again after the labeling core moved to banked single-port
       RAMs and the feature store to merge bursts. The whole top, the
       gate-level top test on the routed netlist and the start from X are
       not run.
   * - Formal twins repeat their models
     - The record DMA, feature store and labeling property modules in
       ``formal/`` and their concurrent twins still carry the same tracking
       logic in two copies. The FIFO, error log and context proofs share one
       tracking module with their twins.
