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
   * - test ``core_exhaust``
     - A build with 64 labels hangs when a row needs more labels than are
       free: the sweep waits for a label that only a later row would free.
       Label exhaustion is therefore not handled in this release.
   * - test ``core_random_init``
     - Started from a random state, the equivalence table reads entries that
       were never written and counts ECC errors on a clean stream. The
       records stay exact, but ECC_CORR, ECC_UNCORR and the error log are
       wrong after a reset that does not clear the table RAM.
   * - Tallies ahead of the scan column
     - The labeler relies on the run-stream rule that a tally never goes out
       ahead of the scan column that passes its upper run. The run encoder
       keeps it. The labeling-core testbench's ``tally_ahead`` case breaks
       the rule on purpose, stalls the sweep for good, and is not in the
       suite.
