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
   * - test ``top_inject``
     - Error injection at the top level: a double-bit error in the equivalence table or merge log can change a
       record without poisoning it, injections into memory 1 (the duplicate
       parent) are never applied because no duplicate is kept, and
       ECC_DOUBLE log entries from the labeler carry a row instead of the
       memory number. The 100% correction and detection targets are
       therefore measured only in the unit tests.
   * - Equivalence table structure
     - The sweep takes two runs and two upper runs per clock, and the table
       serves two lookups of each level, two merges and two new labels per
       clock from copies of one-read-one-write arrays with a live-value
       table, instead of four banks of single-port macros with short
       queues (review R7 and R16). The copies cost area: the labeler
       synthesizes to about 256,000 cells and 1,160 macros, two and a half
       times the one-run design.
   * - Flatten rate
     - The flatten resolves two merge-log entries per clock, not eight, so a
       staircase of 4,095 chained merges needs about 2,050 cycles instead of
       about 512 (review F5). ``core_lab_stair`` flattens its 1,023-merge
       chain in 517 cycles with no input stall, but the 4,095-merge
       staircase followed by dense rows is not in the suite. A lookup of a label
       merged in the previous row waits until the flatten has written that
       label's root, not only when its target was merged later (review R6).
   * - Double-bit errors in the table
     - Detected, counted and logged, but not recovered from a second copy,
       and the watch list of the plan is not built. A dropped run or merge
       can leave a record open and leak its label.
   * - Injection bit range
     - An injection whose bit number is at or above the codeword width of
       the chosen memory never takes effect and stays armed.
   * - Tallies ahead of the scan column
     - The labeler relies on the run-stream rule that a tally never goes out
       ahead of the scan column that passes its upper run. The run encoder
       keeps it. The labeling-core testbench's ``tally_ahead`` case breaks
       the rule on purpose, stalls the sweep for good, and is not in the
       suite.
   * - Gray features in every build
     - The gray sum, minimum and maximum are kept in every build, while the
       plan ties them to GRAY_STATS. A build without GRAY_STATS therefore
       carries their storage.
   * - Control-word watch list not built
     - A double-bit error in a root's record poisons that record, but the
       watch list that completes a root whose control word failed is not
       built (review R14).
   * - Timing and area of the labeling core
     - Synthesized at full size, the minimal build misses 575 MHz by
       382.5 ps at the slow corner (``make synth``) and the default build
       by 458.9 ps (``make synth SYN_BUILD=default``), both on the
       equivalence table's path from a root-array copy's read register
       through the live-value pick (depth 46 and 40). Alone, the labeler meets the clock by
       11.4 ps and the feature store by 14.8 ps in the default build
       (5.2 ps short in the minimal build), while the table misses by
       247.5 ps (``make synth-unit``). The two-write array copies also
       double the block: 927,753 cells and 2,642 macros in the minimal
       build against 447,891 and 1,105 for the one-run design, and
       1,048,041 cells and 2,802 macros in the default build.
   * - mutant ``M032``, mutant ``M033`` and mutant ``M037``
     - Three of the nine faults drawn after the labeling-core rework
       survive ``core_random``: the flatten-read flag that steers error
       injection in the table (also survives ``label_inject2``), the reset
       value of the current merge-log count, which the first row end
       clears before any merge is logged, and the dropped write of a
       feature record that a later update took over (also survives
       ``feat_rate``). None has a killing test or an equivalence proof yet.
   * - Input stalls on merge-heavy rows
     - The labeler alone sweeps every dense pattern at width 8,192 without
       an input stall (``core_lab_*``). The whole block still stalls where a
       row merges thousands of runs into one component, because the feature
       store applies merges into one winner at about 0.73 per clock:
       ``top_throughput`` measures 2,112 input stall cycles on a four-row
       checkerboard and 44 on the two-sided comb, and ``core_tp_checker``
       18,142 over nine rows. The dust pattern stalls for 16,685 cycles
       because its records exceed the bus bandwidth, which the
       specification allows.
   * - Record latency
     - Measured from the component's last input beat, records leave 5,090
       to 10,666 cycles later at width 8,192 in the minimal build on the
       patterns whose records fit the bus (``top_throughput``), against two
       line times plus 256 cycles (4,416) from the run encoder input. The
       testbench cannot see the run encoder input, so the figure also holds
       the input buffering, and the latency target is not shown met.
   * - Formal proofs of the labeling invariants
     - The labeling and area-sum properties are only bounded (depth 14 for
       the feature store and completion, 23 for the labeler), which stops
       before the first merge and the first frame end, so the 16-pixel
       proof that the specification asks for is not met. The labeling proof
       was run at width 128 with frames of at most 16 pixels, before the run
       encoder could be built at width 16.
   * - Coverage not complete
     - The testbench now runs under Verilator, and a ``make coverage`` run
       over 79 of the tests (unit, labeling-core and the minimal and default
       top-level tests) measured 98.9% of lines and 97.8% of branches. The
       whole suite has not been measured in one run, one exclusion no
       longer matches its line, and three cover points were never hit
       (reset in the middle of a burst, and a W1C write meeting a hardware
       set in the error and camera interrupt registers), so the target
       fails.
   * - Coverage and formal proofs outside CI
     - CI runs ``make lint elab mutants test``. ``make coverage`` and
       ``make formal`` are not in CI yet, although every unit now runs at
       the top level, because together they would take CI past half an
       hour on eight cores (the feature-store proof alone took about ten
       minutes of CPU).
   * - Place and route
     - ``make pnr`` lays out the 2,048-pixel minimal build unit by unit,
       because the whole top is about 372,000 cells. Record DMA, registers,
       error log, context and run encoder route clean and meet setup and
       hold at both corners. Every block with the 128x64 register-file
       macro (classifier, ingress, completion, labeler, equivalence table)
       had router DRC violations at that macro's pins. The RAM wrapper no
       longer uses that macro, and the classifier then routes with no
       violation and meets setup and hold at both corners, but the other
       four blocks were not laid out again. The labeler and the
       equivalence table miss setup by 541 and 1,045 ps when laid out apart,
       because the interface between them is not registered. The feature
       store misses hold at the fast corner by 4.7 ps at a RAM pin. The
       whole top, the gate-level top test and the start from X are not run.
       Routed netlists of regs, record DMA, error log, context and
       classifier were proved equal to their RTL, and four others gave no
       answer within 900 s.
   * - Formal twins repeat their models
     - The record DMA, feature store and labeling property modules in
       ``formal/`` and their concurrent twins still carry the same tracking
       logic in two copies. The FIFO, error log and context proofs share one
       tracking module with their twins.
