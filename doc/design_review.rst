==================================
Ustka-CCL Design Review Findings
==================================

1 Scope
=======

The plan was reviewed before design work by readers who had no part in it
and who worked concrete cases through it. A second review and a review of the
fixes followed. A change of the equivalence table to per-row merge sets was
reviewed in the same way (M1 to M5), and so was the relabel engine when it
was added (E1 to E6). Each finding below names the failing case, its
severity, the fix in the plan, and the test or run that covers it. The
status column says what ``make test-full`` showed for that test in this
release, or that the fix has not been built.

2 Findings
==========

The table below lists every finding.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 25 17 10

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - P1
     - Serious
     - With recycled labels, a U-shaped component with label 8 encloses later
       components labelled 5, 3 and 1. A run below chains 8, 5, 3, 1, and a
       second run under the right arm reads T(T(8)) = 3, which is no root, so
       a later merge overwrites T(3) and the component splits.
     - Merges keep the lower rank (start row, start column), not the lower
       number.
     - U shapes around recycled low labels (``core_recycled``); merge rank
       assertion in the labeler checker
     - Passes
   * - P2
     - Serious
     - A zig-zag scan lets the flatten run ahead, but a right-to-left row
       starts only once it has fully arrived, so a component at the left edge
       completes about three lines after its last pixel.
     - Raster sweep with a fast newest-first flatten and a bounded wait.
     - Record latency in ``top_throughput`` and ``top_default_throughput``
     - Passes on every pattern whose records fit the bus (at most 2,219
       cycles against 4,416)
   * - R1
     - Serious
     - A single frame followed by idle leaves its last rows in the 3x3
       stages, so its components, frame-end record and head update never
       come.
     - Padded rows are injected after a frame at its width and slot.
     - ``top_idle`` and ``top_stages_lone``; ingress unit test
     - Passes
   * - R2
     - Serious
     - Back-to-back frames of two cameras with different widths and
       parameters: the last row of the first frame leaves a 3x3 stage with the
       second frame's parameters, and its components are filtered with the
       second frame's limits.
     - Every row and record carries its slot, parameters are latched where
       applied, the input is held while a wider row drains, and a slot lives
       until its frame-end record has left the DMA.
     - ``top_contexts``, ``top_stages_switch`` and ``top_stages_switch_wide``
     - Passes
   * - R3
     - Serious
     - Inverted T: the bar under the stem is still open when the scan passes
       the stem, so the stem would be retired and completed alone.
     - Open runs are sent as pieces and upper runs retire only once the scan
       has passed their end plus one.
     - ``core_inv_t`` and ``top_corners``; run encoder unit test
     - Passes
   * - R4
     - Serious
     - Three bars joined by one run: the second merge reads the first winner
       while the first write is in flight and loses its area. A blob followed
       by an empty row: the completion read misses the bottom tally.
     - One in-order feature pipeline with hazard checks on read and written
       labels, same-clock merge chains combined.
     - ``core_three_bars`` and ``core_square_empty``; area-sum check on every
       frame-end record
     - Passes
   * - R5
     - Serious
     - Back-to-back frames: summing the four histogram lane copies overlaps
       the next frame's first pixels.
     - Histogram copies double-buffered by frame and held until the
       frame-end record.
     - Histogram unit test ``hist`` with back-to-back frames
     - Passes, in the unit test and at the top level (``top_stats_hist``)
   * - R6
     - Minor
     - A row of V pairs whose right arm is older waits for the whole
       newest-first replay although no chain exists.
     - Only a lookup whose target was merged later waits. The others answer
       from the table entry at once.
     - ``core_v_pairs``, ``core_tp_v_pairs`` and ``core_lab_v_pairs`` with
       stall counts; root assertion in the table checker
     - Passes
   * - R7
     - Serious
     - A full-density comb needs two log appends and four table accesses per
       clock, more than the single-port banks give.
     - Two log entries per word, two merges and two lookups of each level
       per clock. The table arrays sit in four single-port banks with write
       queues, and each lookup lane reads its own copy, so no lookup waits
       for a bank. The sweep waits while a write queue is nearly full.
     - ``core_tp_comb``, ``core_lab_comb`` and ``top_throughput``
     - Zero input stalls on the comb at width 8,192
   * - R8
     - Serious
     - A staircase comb chains 4,095 merges, and a newest-first replay at one
       entry per clock stalls the input for one to two lines.
     - Planned: block replay of eight chained entries per clock. Built: a
       root array, newest-first replay of two entries per clock, and a run
       FIFO of 1,024 runs.
     - ``core_tp_stair`` and ``core_lab_stair`` (1,023-merge chain),
       ``top_stair_chain`` and ``top_stair_split`` (4,095-merge chain and
       eight dense rows) with stalls reported
     - Zero input stalls. The lag behind the input peaks at 1,529 cycles,
       inside the elastic buffer (flatten slower than planned, known issue)
   * - R9
     - Serious
     - Nested arches with round-robin label allocation put every arch in one
       feature bank, 168% of that bank's cycles.
     - The free list is chosen by an LFSR among non-empty lists.
     - ``core_tp_arches`` and ``core_lab_arches`` with new labels per bank
       reported
     - Passes; the busiest feature bank takes 14% of its cycles
   * - R10
     - Serious
     - Dense dust needs 63 bytes per clock of records on a 16-byte bus, so
       labels held behind the DMA run out and the latency bound fails.
     - Labels are freed when a record enters the queue, backpressure loses
       no record, and the latency condition is stated.
     - ``core_dust`` and the dust pattern of ``top_throughput``
     - No record lost; latency target missed beyond the bus bandwidth, as
       stated
   * - R11
     - Serious
     - Counted from the block input, three 3x3 stages alone take three lines
       against two lines plus 256 cycles.
     - Latency is counted from the block input beat that completes the
       last pixel's 3x3 windows, which credits the stages' look-ahead of one
       row and one column each and nothing more.
     - Latency measurement from that block input beat in ``top_throughput``
       and ``top_default_throughput``
     - Passes on every pattern whose records fit the bus
   * - R12
     - Serious
     - A ring restarted after SLVERR mid-frame publishes a partial frame. A
       reset mid-burst leaves the subordinate expecting beats.
     - Restart at the published head with the next committed frame, records
       of a halted ring discarded, every interface reset together, stray
       responses logged.
     - Record DMA unit test (SLVERR and DECERR mid-frame, restart, reset mid-
       burst); ``top_ring``, ``top_reset``, ``top_reset_burst`` and
       ``top_default_reset_burst``
     - Passes
   * - R13
     - Serious
     - An error injected on the next write can land in an entry that is never
       read, so the 100% figures cannot be measured.
     - Injection on the next read of the chosen memory.
     - Label unit tests ``label_inject1`` and ``label_inject2``, feature store
       unit test, ``top_inject``
     - Passes
   * - R14
     - Serious
     - A double-bit error in a root's rightmost-run index or a table parent
       loses the component or merges part of it into an unpoisoned record.
     - Every table and merge-log entry is kept in two codewords, and a root
       whose rightmost-run mark fails is watched and completed, poisoned, at
       the first row end it does not continue past.
     - ``top_inject``, ``top_inject_watch``, ``top_default_inject``,
       ``core_watch``, ``label_wide_inject`` and ``label_inject_mark``
     - Passes
   * - R15
     - Minor
     - Two APB writes to the selected set straddle a commit, which copies a
       rectangle that was never programmed.
     - Only unselected sets are rewritten and one selector write switches.
     - Ingress unit test (set rewrite during a frame); ``top_contexts``
     - Passes
   * - R16
     - Minor
     - A table entry of 46 bits or more is wider than the 2048x39 macro.
     - The RAM wrapper tiles any width from the available macros.
     - Synthesis report (``make synth``)
     - Passes: an entry of two 46-bit codewords takes three 2048x39 macros
   * - S1
     - Serious
     - A blob far from a short line's cut column ends one row above the cut,
       is closed normally by the padding and carries no incomplete flag.
       Timeouts and erosion hide a cut the same way.
     - The slot keeps the cut point, and the filter flags components within
       the reach of the exact rule of interface section 6.2.
     - ``top_faults``, ``top_stages_cuts`` and the feature store unit test
     - Passes
   * - S2
     - Serious
     - One normal frame then three one-row frames, with the first camera's
       next frame waiting for a slot: the first frame needs a row that only
       the waiting frame would send, and every camera hangs.
     - Padded rows are injected whenever no committed row can be sent, and
       the commit also waits for histogram and remap buffers.
     - Ingress unit test with three one-row frames behind a waiting frame
     - Passes in the unit test
   * - S3
     - Serious
     - A first-level lookup takes the rank of a source's first target, not of
       its root, links the wrong way and sends pixels to a merged record.
     - Log entries hold the target rank, root arrays hold the root rank, and
       a first-level lookup takes its rank from the root array.
     - ``core_s3``; merge rank assertion
     - Passes
   * - S4
     - Serious
     - A frame-end record waits in the queue behind 200 records while another
       camera's frame takes its freed slot, so the queued records go to the
       other camera's ring.
     - A slot is released only when the DMA has published or discarded its
       frame, and queued records carry their camera.
     - Record DMA unit test with a frame end queued behind 120 records
     - Passes
   * - S5
     - Serious
     - A two-sided comb at width 8,192: one open run holds back every upper
       run to the line end, and the input stalls for about 480 cycles.
     - Open runs go out as pieces and progress markers at least every 16
       beats, and upper runs retire as the scan passes them.
     - Run encoder unit test (two-sided comb stream); ``core_store_comb2``,
       ``core_lab_comb2``, the two-sided comb of ``top_throughput``, and the
       two-sided comb repeated over 384 rows in ``top_rate_comb2`` and
       ``top_default_rate_comb2``
     - Zero input stalls on the short frames and on 384 rows in both
       builds
   * - S6
     - Serious
     - Label image on: a comb of scattered IDs joined by one bar needs 4,095
       single remap writes in one row, far beyond the bus.
     - The remap table is collected on chip and burst at frame end.
     - ``top_limg_s6`` (scattered-ID comb at width 8,192, remap table
       checked); label-image unit test at 4,096 runs per row
     - Passes with zero input stalls and the remap table exact
   * - F1
     - Serious
     - A next frame arriving while two injected rows are still to come waits
       for both, about 1,600 cycles, and TREADY falls.
     - Injection is decided one row at a time, and the granted stream has an
       elastic buffer of at least 2,560 beats.
     - Ingress unit test with the next frame arriving during injection at width
       8,192
     - Passes, zero input stalls
   * - F2
     - Serious
     - A 16-bit remap entry cannot tell an ID from a record index, so two
       blobs merge or one splits, and a filtered speck keeps a stale value.
     - Entries carry a kind bit, and every completed root is written.
     - ``top_limg_f2`` and the label-image unit test (ID 2 merged into 0
       while ID 1 completes first, filtered speck)
     - Passes
   * - F3
     - Serious
     - A one-pixel blob on the last row of an 8,192-wide frame followed by a
       64-wide frame: its bottom windows are never tallied and its upper run
       never retires, so the frame never ends.
     - Bottom windows of a frame's last row are counted in that row's runs,
       and a row end retires every waiting upper run.
     - ``core_f3``; run encoder unit test
     - Passes
   * - F4
     - Serious
     - A frame dropped for a full ring frees its slot while it still streams,
       so its later records are filtered and written as another camera's.
     - Slots and buffers are released only after the frame-end record has
       passed the DMA and every write has its response.
     - Record DMA unit test (ring full and SLVERR mid-frame while other cameras
       start); ``top_ring``
     - Passes
   * - F5
     - Serious
     - A staircase of 4,095 chained merges in a log of two entries per
       single-port word takes 2,048 cycles to flatten.
     - At least two entries per clock, with the worst sustained lag derived
       in the interface specification (section 12.2). Built: two entries per
       clock.
     - ``core_tp_stair``, ``core_lab_stair``, ``top_stair_chain`` and
       ``top_stair_split``, flatten cycles and stalls reported. Repeated
       chains over 268 rows in ``top_rate_chain`` and
       ``top_default_rate_chain``
     - The 4,095-merge staircase followed by dense rows runs with zero input
       stalls. Chains of 63 merges repeated every 67 rows stall the input
       5,791 cycles in the minimal build and 6,607 in the default build
       (known issue). A wider flatten alone would need four entries per
       clock for such chains and more for shorter ones (interface
       specification, section 12.2)
   * - F6
     - Serious
     - A blob can leave on the bus before a short line below it reveals the
       cut, so a row-only rule flags by timing.
     - The rule uses the cut row and column, so every flagged component
       completes only after padded data reaches the labeler.
     - ``top_faults`` and ``top_stages_cuts`` against the reference model
     - Passes
   * - M1
     - Serious
     - A comb with teeth every 7 columns, a dot right of each tooth started
       on one row and a dot left of it on the next. Each gap makes a set
       owned by the right dot, which then meets the comb, so about 1,170
       unions of depth one are logged. On the row below, a lookup of the
       first left dot finds its set forwarded and waits about 585 cycles for
       a newest-first flatten, with about 1,000 runs queued.
     - A lookup follows forward pointers itself for up to two hops, and a
       union keeps the set of greater height, so a path of three hops needs
       eight sets in three levels of nesting.
     - ``top_rate_m1_comb`` and ``top_default_rate_m1_comb`` (that comb and
       an arch form of it over 270 rows, zero input stalls),
       ``top_rate_three_hop`` and ``top_default_rate_three_hop`` (nests of
       three levels repeated every 16 rows), ``core_three_hop`` and
       ``core_unwritten``
     - Not built. The table flattens merge-log entries newest first.
       The comb passes. The three-hop nests stall the input (known issue on
       the merge-set rate tests)
   * - M2
     - Serious
     - A row logs 2,047 merges in one log buffer. Two rows later a bar at
       column 0 writes the same buffer, with the row start overlapped,
       before the release walk of the first row has read it, so losers leak
       or the merge is held.
     - Merge logs, union logs and set tables rotate over three rows.
     - ``core_m2``: alternating half-row dot fields and bars at width 8,192,
       with every label handed out counted back as a freed root or a
       released merged label at the end
     - Not built. ``core_m2`` passes on the present table
   * - M3
     - Serious
     - Two bits flipped in a union-log entry on the flatten's read. The
       forwarded set is never written, and a lookup waiting on it hangs
       every camera or is released with a merged label as its root.
     - Union-log and set-table entries are kept in two SECDED copies, and the
       outcome of an error in both copies is specified with no hang.
     - Injected double-bit errors in each copy of a union-log and a
       set-table entry, and in both
     - Not built
   * - M4
     - Minor
     - After a staircase a, b, c, the table holds b for a, and a reaches c
       only through its set's entry, so the invariant stated on the table
       alone no longer holds literally.
     - The flattened table is the composed map from label to set to root,
       and the invariants are stated and proved on it.
     - Table proofs on the composed map (``make formal``)
     - Not built
   * - M5
     - Minor
     - The memory list lacked the set in merge-log entries, the second
       copies, the forwarded flag and the owner map.
     - Memory list corrected.
     - None needed
     - Not built, because the merge sets are not
   * - E1
     - Serious
     - Frames N and N + 1 of one camera share an image base. N + 1 writes row
       0 before N's remap table is published, so N's job, queued later, maps
       N + 1's IDs through N's table and reports success.
     - The overwrite check also runs when a job is queued, and such a job is
       queued as aborted.
     - ``top_relabel_reuse``: back to back at one base, under a running job
       and under a queued job, outcome and log checked
     - Passes
   * - E2
     - Serious
     - Image bases 1 MiB apart with 5,120 rows of 10,240 bytes, or two image
       areas sharing one remap area. An exact base compare misses both, and a
       corrupted image is reported as a success.
     - Address ranges of the image and remap areas are compared, with the
       addresses copied at commit.
     - ``top_relabel_overlap``: partial overlaps, adjacent areas, a shared
       remap area, an image over a remap table, another camera
     - Passes
   * - E3
     - Serious
     - One-pixel teeth whose IDs share their low bits fall in one bank of a
       single-port table, so each beat needs four reads of one bank.
     - Two copies of the relabel table, so each bank serves two reads per
       clock, and at most four IDs per beat.
     - ``top_relabel_bank``: same-bank teeth and random pixels, rate
       measured
     - Passes. The same-bank teeth relabel at 4.00 pixels per clock over the
       middle rows, and random pixels at 5.88
   * - E4
     - Serious
     - The later frame's first image write waited for an aborted job's
       reads, and a 256-beat relabel burst held the write data channel for
       256 cycles while the label image backed up.
     - No wait, late read data is discarded, and relabel bursts are at most
       16 beats, issued only when buffered.
     - ``top_relabel_rate`` and ``top_relabel_rate_idle`` (zero input
       stalls and record latency at width 8,192), ``top_relabel_reuse`` (no
       stall behind an aborted job)
     - No input stall with relabeling on or off. Both tests miss the
       latency bound of 4,416 cycles, on three frames by up to 4,967 cycles
       with relabeling off and 5,884 with it on, and on four frames by up to
       9,266 and 11,051 (known issues)
   * - E5
     - Serious
     - DECERR on a final-image write halted the camera's ring or was logged
       without camera and sequence number, and the job reported success.
     - Relabel writes have their own AXI ID and response count, and an error
       ends the job with an error outcome and touches no ring.
     - ``top_relabel_errors``: SLVERR and DECERR on image reads, remap reads
       and final writes, rings checked
     - Passes
   * - E6
     - Minor
     - A valid frame of 65,535 IDs leaves no code for background beside the
       dropped code.
     - The label image is invalid above 65,534 IDs.
     - ``top_relabel_ids``: 65,534 and 65,535 IDs
     - Passes
