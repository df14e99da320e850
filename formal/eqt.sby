# =============================================================================
# eqt.sby : equivalence table alone at 16 labels and 16 pixels
# =============================================================================
# Reductions, each sound for the properties of its task:
#  - 16 labels is the smallest count at which the free lists build (two
#    words in each of eight lists), so the count stays at 16.
#  - SECDED stand-ins pass data through and report no error, as nothing is
#    injected. The RAM stand-ins behave as the wrappers' register arrays and
#    keep their words packed, so that the harness can name them.
#  - The free and release tasks each take the other side as proved. The
#    free task cuts the releases, swap, row_ready and merge_hold to free
#    inputs, assumes that a released label is live, differs from its pair
#    and from the completed roots and follows a cycle with room in the
#    release queue, and drops the merge, lookup and completion-root rules,
#    which only narrow its inputs. It keeps the rules that a completed
#    root is live and that the two lanes of a cycle free different roots.
#    The release task
#    cuts the free list's outputs, merge_hold and the flatten pipeline's
#    room, idle and drop signals, and assumes the allocation properties.
#    Each side depends on the other only through earlier cycles, so the
#    pair proves both. The release task also proves that a released label
#    was merged before the last swap (p_release_old_watch).
#  - The induction watches one label, chosen freely and then held, and
#    proves each property for it, which proves it for every label.
#  - The link task proves the rank property of the link lookups
#    (p_link_rank) in its form for the watched label (p_link_rank_watch),
#    by k-induction at depth 3. It assumes the allocation
#    properties (p_alloc_free, p_alloc_pair), which the free task proves,
#    and the release properties (p_release_live, p_release_pair,
#    p_release_unused, p_release_old), which the release task proves.
#    Neither of those tasks assumes a property of the link task, so the
#    assumptions form no cycle. It cuts swap, row_ready, the hold of the
#    root lookups' link copies, the releases and the free list's outputs
#    to free inputs, which leaves every value the design can give them,
#    and drops the lookup rules and the completion's lookup rule, which
#    only narrow its inputs.
#  - The copy task proves, by k-induction at depth 3, that each root copy,
#    its write queues included, holds at the watched label the last root
#    that the flatten wrote there, and that a granted read of the label on
#    either port returns the word as it stood in the read cycle
#    (p_copy_read_watch). It assumes no other property. It cuts swap,
#    row_ready, the releases and the free list's outputs as the link task
#    does, and the log words that the flatten reads, so the flatten
#    pipeline carries any entries and writes any roots.
#  - The forest task proves, for the watched label, that its merged bit in
#    the current row, and during the flatten in the flattened row, stands
#    for a pending entry of that row's log, that a live label's root is
#    live, is its own root and ranks below the label, and that during the
#    flatten a label of the flattened row and its root as of the swap stay
#    live, with the root of lower rank (p_flat_live_watch). It cuts what the
#    release task cuts and assumes the allocation and release properties and
#    the merge-log invariants (h_log_*) that the release task proves.
#  - The word task proves that an entry of the watched label that the
#    flatten reads from the log names a source merged in the flattened row,
#    a target of the same root as of the swap that is that root or was
#    merged in the row, and the target's rank (p_flat_word_watch). It cuts
#    what the forest task cuts and assumes what that task assumes, the
#    forest invariants, p_flat_live (p_flat_live_watch for every label) and
#    the link task's invariant that a live root was a root at the last swap
#    or was born since (h_link_root).
#  - The flat task proves the flatten output and root array properties
#    (p_flat_rank, p_table_step) by k-induction at depth 3. Its helper
#    invariants cover every slot of the flatten's word queue, read and
#    resolve stages, forwarded roots and output queue, and the root array
#    entry of every label written in the flatten. It cuts the root copies'
#    read data and hold and assumes the allocation properties, p_copy_read
#    (p_copy_read_watch for every label), p_flat_word (p_flat_word_watch for
#    every label) and p_flat_live.
#  - The root task proves the root lookup properties (p_root_step,
#    p_root_unmerged, p_root_rank) in their form for the watched label
#    (p_root_watch) by k-induction at depth 3. Its helper invariants state
#    that a stored label of the row before keeps, until its lookups close,
#    a root as of the swap that is live, its own root and of lower rank,
#    the link that its merge wrote and the root array entry that the
#    flatten wrote, that the lookups' own link copies hold the label's last
#    link, and that the answer cache and the read stage hold sound answers.
#    It cuts the root copies' read data and hold and assumes the allocation
#    and release properties, p_copy_read, p_flat_live, the flatten
#    invariants (h_flat_*), the link invariants h_link_merged and
#    h_link_root, and the forest and merge-log invariants.
#  - The tasks are proved in the order free and release, then link, copy
#    and forest, then word, then flat, then root, and none assumes a
#    property of a later task, so the assumptions form no cycle. With
#    bitwuzla, side by side in make formal-slow, the copy, forest, word,
#    flat and root tasks took 471, 317, 385, 438 and 539 processor-seconds,
#    so they are left out of the default tasks.
#  - The table task cuts the free list's outputs as the release task does
#    and is bounded. With the bmc task it checks every property of the
#    table, the root lookups' included, on the whole table without helper
#    invariants.
#
# The free, release and link tasks, which CI runs, keep the model at word
# level and run bitwuzla, which takes about a third less processor time for
# the three than the gate-level model did. Yices and boolector were slower
# on the word-level model, and abc pdr decided none of the three in 15
# minutes.

[tasks]
bmc: default
cover
free: default wordlevel
release: default wordlevel
table: default
link: default wordlevel
copy
forest
word
flat
root

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 16
free: mode prove
free: depth 3
release: mode prove
release: depth 3
table: mode bmc
table: depth 9
link: mode prove
link: depth 3
copy: mode prove
copy: depth 3
forest: mode prove
forest: depth 3
word: mode prove
word: depth 3
flat: mode prove
flat: depth 3
root: mode prove
root: depth 3

[engines]
bmc: abc bmc3
cover: smtbmc yices
free: smtbmc bitwuzla
release: smtbmc bitwuzla
table: abc bmc3
link: smtbmc bitwuzla
copy: smtbmc bitwuzla
forest: smtbmc bitwuzla
word: smtbmc bitwuzla
flat: smtbmc bitwuzla
root: smtbmc bitwuzla

[script]
read_slang --top usk_eqt_fv -DUSK_MAX_WIDTH=16 -DUSK_MAX_HEIGHT=4 -DUSK_LABELS=16 -DUSK_GRAY_STAGE=0 -DUSK_MORPH=0 -DUSK_GRAY_STATS=0 -DUSK_LABEL_IMAGE=0 usk_pkg.sv usk_eqt_if.sv usk_free_if.sv usk_ram_sp.sv usk_ram_1r1w.sv usk_ram_banked.sv usk_secded_enc.sv usk_secded_dec.sv usk_lfsr.sv usk_label_pkg.sv usk_eqt_free.sv usk_eqt_pick.sv usk_eqt_link.sv usk_eqt_root.sv usk_eqt_replay.sv usk_eqt_flatten.sv usk_equiv_table.sv usk_label_track.sv usk_eqt_copy_track.sv usk_eqt_prop.sv usk_eqt_fv.sv
prep -top usk_eqt_fv

bmc: chformal -assert -remove c:*h_free* c:*h_log* c:*h_link* c:*h_copy* c:*p_release_old c:*_watch c:*h_forest* c:*h_word* c:*h_flat* c:*p_flat_live c:*p_flat_word c:*p_copy_read c:*h_lookup*
cover: chformal -assert -remove c:*h_free* c:*h_log* c:*h_link* c:*h_copy* c:*p_release_old c:*_watch c:*h_forest* c:*h_word* c:*h_flat* c:*p_flat_live c:*p_flat_word c:*p_copy_read c:*h_lookup*

free: cutpoint w:u_table.u_free.merged_valid w:u_table.u_free.merged_label w:eqt.merge_hold w:u_table.swap w:eqt.row_ready
free: chformal -assert2assume c:*p_release_live c:*p_release_pair c:p_release_room
free: chformal -assume -remove c:*a_merge_* c:*a_lookup_* c:*a_free_root c:*a_free_lookup
free: chformal -assert -remove c:*h_log* c:*h_link* c:*h_copy* c:*p_copy_read_watch c:*p_link_rank_watch c:*p_release_old c:*p_release_*_watch c:*p_release_unused c:*p_alloc_free c:*p_alloc_pair c:*p_flat_rank c:*p_link_rank c:*p_root_rank c:*p_root_step c:*p_root_unmerged c:*p_table_step c:*h_forest* c:*h_word* c:*h_flat* c:*p_flat_live c:*p_flat_word c:*p_copy_read c:*p_flat_live_watch c:*p_flat_word_watch c:*h_lookup* c:*p_root_watch
free: chformal -cover -remove

release: cutpoint w:eqt.alloc_count w:eqt.alloc_label w:free.ready w:u_table.u_free.merged_room w:eqt.merge_hold w:u_table.u_flatten.replay_room w:u_table.u_flatten.replay_idle w:u_table.u_flatten.drop_now w:u_table.u_flatten.drop_index_high w:u_table.u_flatten.drop_index_low
release: chformal -assert2assume c:*p_alloc_free c:*p_alloc_pair
release: chformal -assert -remove c:*h_free* c:*h_link* c:*h_copy* c:*p_copy_read_watch c:*p_link_rank_watch c:*p_release_old c:*p_alloc_*_watch c:*p_release_unused c:*p_release_live c:*p_release_pair c:*p_flat_rank c:*p_link_rank c:*p_root_rank c:*p_root_step c:*p_root_unmerged c:*p_table_step c:*h_forest* c:*h_word* c:*h_flat* c:*p_flat_live c:*p_flat_word c:*p_copy_read c:*p_flat_live_watch c:*p_flat_word_watch c:*h_lookup* c:*p_root_watch
release: chformal -cover -remove

table: cutpoint w:eqt.alloc_count w:eqt.alloc_label w:free.ready w:u_table.u_free.merged_room
table: chformal -assert2assume c:*p_alloc_free c:*p_alloc_pair
table: chformal -assert -remove c:*h_free* c:*h_log* c:*h_link* c:*h_copy* c:*p_release_old c:*_watch c:*p_release_unused c:*p_release_pair c:p_release_room c:*h_forest* c:*h_word* c:*h_flat* c:*p_flat_live c:*p_flat_word c:*p_copy_read c:*h_lookup*
table: chformal -cover -remove

link: cutpoint w:u_table.swap w:eqt.row_ready w:u_table.lookup_hold w:u_table.u_free.merged_valid w:u_table.u_free.merged_label w:eqt.alloc_count w:eqt.alloc_label w:free.ready w:u_table.u_free.merged_room
link: chformal -assert2assume c:*p_alloc_free c:*p_alloc_pair c:*p_release_live c:*p_release_pair c:*p_release_unused c:*p_release_old
link: chformal -assume -remove c:*a_lookup_* c:*a_free_lookup
link: chformal -assert -remove c:* c:*h_link* c:*p_link_rank_watch %u %d
link: chformal -cover -remove

copy: cutpoint w:u_table.swap w:eqt.row_ready w:u_table.u_free.merged_valid w:u_table.u_free.merged_label w:eqt.alloc_count w:eqt.alloc_label w:free.ready w:u_table.u_free.merged_room w:u_table.u_flatten.stage1_valid w:u_table.u_flatten.stage1_live w:u_table.u_flatten.stage1_word w:u_table.u_flatten.flat_entry w:u_table.u_flatten.flat_lost
copy: chformal -assume -remove c:*a_lookup_* c:*a_free_lookup
copy: chformal -assert -remove c:* c:*h_copy* c:*p_copy_read_watch %u %d
copy: chformal -cover -remove

forest: cutpoint w:eqt.alloc_count w:eqt.alloc_label w:free.ready w:u_table.u_free.merged_room w:eqt.merge_hold w:u_table.u_flatten.replay_room w:u_table.u_flatten.replay_idle w:u_table.u_flatten.drop_now w:u_table.u_flatten.drop_index_high w:u_table.u_flatten.drop_index_low
forest: chformal -assert2assume c:*p_alloc_free c:*p_alloc_pair c:*p_release_live c:*p_release_pair c:*p_release_unused c:*p_release_old c:p_release_room c:*h_log*
forest: chformal -assert -remove c:* c:*h_forest* c:*p_flat_live_watch %u %d
forest: chformal -cover -remove

word: cutpoint w:eqt.alloc_count w:eqt.alloc_label w:free.ready w:u_table.u_free.merged_room w:eqt.merge_hold w:u_table.u_flatten.replay_room w:u_table.u_flatten.replay_idle w:u_table.u_flatten.drop_now w:u_table.u_flatten.drop_index_high w:u_table.u_flatten.drop_index_low
word: chformal -assert2assume c:*p_alloc_free c:*p_alloc_pair c:*p_release_live c:*p_release_pair c:*p_release_unused c:*p_release_old c:p_release_room c:*h_log* c:*h_forest* c:*h_link_root c:*p_flat_live
word: chformal -assert -remove c:* c:*h_word* c:*p_flat_word_watch %u %d
word: chformal -cover -remove

flat: cutpoint w:eqt.alloc_count w:eqt.alloc_label w:free.ready w:u_table.u_free.merged_room w:u_table.u_root.rdata w:u_table.root_hold
flat: chformal -assert2assume c:*p_alloc_free c:*p_alloc_pair c:*p_flat_word c:*p_flat_live c:*p_copy_read
flat: chformal -assert -remove c:* c:*h_flat* c:*p_flat_rank c:*p_table_step %u %u %d
flat: chformal -cover -remove

root: cutpoint w:eqt.alloc_count w:eqt.alloc_label w:free.ready w:u_table.u_free.merged_room w:u_table.u_root.root_copy_hold w:u_table.u_root.g_copy?0?.u_root.rdata w:u_table.u_root.g_copy?1?.u_root.rdata
root: chformal -assert2assume c:*p_alloc_free c:*p_alloc_pair c:*p_release_live c:*p_release_pair c:*p_release_unused c:*p_release_old c:*p_copy_read c:*p_flat_live c:*h_flat* c:*h_link_merged c:*h_link_root c:*h_forest* c:*h_log*
root: chformal -assert -remove c:* c:*h_lookup* c:*p_root_watch %u %d
root: chformal -cover -remove

memory_map
opt -fast

# Shifts are mapped to gates at word level too, so that setundef turns an
# index out of range into a free input, as on the gate-level model.
wordlevel: techmap t:$shiftx
~wordlevel: techmap
~wordlevel: opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/pkg/usk_pkg.sv
rtl/if/usk_eqt_if.sv
rtl/if/usk_free_if.sv
formal/abstract/usk_ram_sp.sv
formal/abstract/usk_ram_1r1w.sv
rtl/prim/usk_ram_banked.sv
formal/abstract/usk_secded_enc.sv
formal/abstract/usk_secded_dec.sv
rtl/prim/usk_lfsr.sv
rtl/label/usk_label_pkg.sv
rtl/label/usk_eqt_free.sv
rtl/label/usk_eqt_pick.sv
rtl/label/usk_eqt_link.sv
rtl/label/usk_eqt_root.sv
rtl/label/usk_eqt_replay.sv
rtl/label/usk_eqt_flatten.sv
rtl/label/usk_equiv_table.sv
formal/usk_label_track.sv
formal/usk_eqt_copy_track.sv
formal/usk_eqt_prop.sv
formal/usk_eqt_fv.sv
