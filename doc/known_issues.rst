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
   * - Labeler rate
     - The sweep takes one run per clock, not two. Dense rows at width 8,192
       need about twice the line time: the labeling-core throughput tests
       measure up to 8,065 stall cycles on the bar row of a comb and about
       3,100 per row on average, against zero. The zero-stall target at
       width 8,192 is missed.
   * - Equivalence table structure
     - The table is two one-read-one-write arrays instead of four
       single-port banks with queues, the flatten replays one merge-log
       entry per clock instead of eight, the logs hold one entry per word,
       and a lookup of a label merged in the previous row waits for the
       whole flatten instead of only when its target was merged later.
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
   * - Label image not built
     - The provisional label image, the on-chip remap buffers and the remap
       table output (LABEL_IMAGE) are not built, so the default build with
       every option on does not elaborate. Review cases S6 and F2 belong to
       this part.
   * - Gray features in every build
     - The gray sum, minimum and maximum are kept in every build, while the
       plan ties them to GRAY_STATS. A build without GRAY_STATS therefore
       carries their storage.
   * - Control-word watch list not built
     - A double-bit error in a root's record poisons that record, but the
       watch list that completes a root whose control word failed is not
       built (review R14).
   * - Timing of the stats build
     - Synthesized at full size, the stats build misses 575 MHz by 86.1 ps at
       the slow corner (``make synth SYN_BUILD=stats``) on the labeler's path
       from the input event register through the merge decision to the
       feature-operation register (depth 40). The minimal build meets by
       25.9 ps, with the same path family close to the edge. Two rounds of
       pipelining brought the labeling core from -212 ps to these figures.
   * - Record latency
     - Measured from the component's last input beat, records leave 8,154
       to 18,767 cycles later at width 8,192 in the minimal build
       (``top_throughput``), against two line times plus 256 cycles from the
       run encoder input. The labeler rate above is the main cause. The
       testbench cannot see the run encoder input, so the figure also holds
       the input buffering.
   * - Formal proofs of the labeling invariants
     - The labeling and area-sum properties are only bounded (depth 14 for
       the feature store and completion, 23 for the labeler), which stops
       before the first merge and the first frame end, so the 16-pixel
       proof that the specification asks for is not met. The labeling proof
       was run at width 128 with frames of at most 16 pixels, before the run
       encoder could be built at width 16.
   * - Coverage not complete
     - ``make coverage`` measures the unit and labeling-core tests only. The
       top-level testbench does not run under Verilator (its APB host drives
       ``psel`` twice in one time step, which Verilator orders differently),
       the gray stage and morphology tests fail under Verilator, and the
       histogram is not measured, so the target fails. No cover points are
       written yet.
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
   * - Sweep unit size
     - ``rtl/label/usk_label_sweep.sv`` holds about 890 lines and should be
       split into smaller modules.
   * - Formal twins repeat their models
     - The record DMA, feature store and labeling property modules in
       ``formal/`` and their concurrent twins still carry the same tracking
       logic in two copies. The FIFO, error log and context proofs share one
       tracking module with their twins.
