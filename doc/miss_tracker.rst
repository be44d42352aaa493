.. =============================================================================
.. miss_tracker.rst : miss tracker unit specification
.. =============================================================================

==========================
Badajoz-MSC Miss Tracker
==========================

1. Design
=========

Each slice has one miss tracker (``bdz_miss_tracker``) inside its control
side. It records which superblocks, and which set and way pairs, are owned by
operations in progress, parks the requests that meet an owned superblock, and
hands them back to the tag pipeline in arrival order once their owner is done.

The tracker holds 64 entries. An entry is allocated by the effects stage (S3)
of the tag pipeline, owns one superblock, and for any kind but a victim also
owns one set and way. It counts the sectors still to be written to DRAM and
waits for eviction write-backs where the kind needs them. The four kinds are
listed below.

=========  ======================================  ===================================
Kind       Created by                              Done when
=========  ======================================  ===================================
MT_FILL    demand fill of a resident superblock    all pending sectors have completed
           (with its prefetch), or allocation of   (fill, merged or full-sector WR
           a new superblock                        accepted by the channel, or error)
MT_RMW     read-merge-write of a present sector    the merged WR is accepted
MT_VICTIM  valid victim of an allocation           far memory has acknowledged all
                                                   write-backs of the old superblock
MT_CLEAN   maintenance clean of a dirty            far memory has acknowledged all
           superblock                              write-backs
=========  ======================================  ===================================

Requests and maintenance lookups that must wait for an owner are stored in a
shared wait store of 128 nodes. Each entry keeps a linked list of its nodes,
so one entry can hold any number of waiters up to the size of the store. When
an entry is done, a replay engine reads its list from the head and sends each
waiter back to the arbitration stage (S0) as a new lookup. A waiter leaves the
list only when its replay passes the effects stage. An entry is released once
it is done, its list is empty and no far-read error remains to be cleaned up.

The tracker also tells the data side when the row of a new superblock may be
written, asks the channels to keep rows open while sectors are pending, and
reports whether maintenance work in this slice is unfinished.

1.1 Sizes
---------

The tracker takes its sizes from ``bdz_pkg`` and ``bdz_tag_pkg``, which give
the values below. Its parameters ENTRIES and NODES default to MT_ENTRIES and
WAIT_ENTRIES and are set smaller only for formal proofs. ENTRIES must be at
least 4, and entry and node numbers keep the widths MT_W and NODE_W.

NUM_SETS and TAG_CACHE_SETS are those of the slice. Where NUM_SETS is larger
than TAG_CACHE_SETS, tags are held in DRAM and the last LINES entries (four
by default) own tag-cache lines (section 3.6). Data
misses then take only the other ENTRIES - LINES entries, so the admission
count of section 7 counts only those. In any other build every entry is a
data entry, the ports of section 2.7 are tied off and the tracker is the
released one. LINES is set smaller only for formal proofs, and the other
entries must still number at least 4.

=============  =====  ==================================================
Constant       Value  Meaning
=============  =====  ==================================================
MT_ENTRIES     64     tracker entries per slice (MT_W = 6 bits of index)
WAIT_ENTRIES   128    wait store nodes per slice (NODE_W = 7)
ADMIT_ENTRIES  10     free entries needed for admission
ADMIT_NODES    6      free nodes needed for admission
SECTORS        32     sectors per superblock
NUM_WAYS       4      ways per set
SB_W           33     superblock number width
SET_W_MAX      18     set field width (the low log2(NUM_SETS) bits are used)
CH_PER_SLICE   2      channels per slice
NUM_BANKS      16     banks per channel
=============  =====  ==================================================

1.2 Clock, reset and timing convention
--------------------------------------

The tracker runs on ``i_clk`` and is reset by the synchronous active-low
``i_rst_n``. Reset clears all entries, frees all nodes, empties the replay
engine and sets both admission counts to their full values, so ``o_admit_ok``
is high in the first cycle after reset. Entry fields other than the status
bits, the list pointers and the wait store contents are not reset and are
never read while their entry or node is free.

In this document, cycle t is the clock period that begins at rising edge t.
An input driven in cycle t is sampled at edge t+1, and its effect on the
entry state is seen from cycle t+1. The answer outputs, ``o_free_ok``,
``o_free_id`` and ``o_node_ok`` also depend on the effects-stage updates of
the same cycle, which come from flops in the tag pipeline. Every other output
depends on the state of cycle t only.

1.3 Structure
-------------

The tracker is built from the modules below. The entry table and the
ownership answer stay in the top module, and the wait lists, which the answer
reads as stored, are a module of their own.

=================  ==========================================================
Module             Contents
=================  ==========================================================
bdz_miss_tracker   entry table, ownership answer, row control, maintenance
                   completion
bdz_mt_wait        wait lists and wait store, free nodes, parked maintenance
                   count
bdz_mt_free        free-entry pair and spares, admission flag
bdz_mt_replay      replay engine and its round-robin pick
bdz_mt_sel         selected entry's state with the updates of the cycle
bdz_mt_line        line entries (DRAM-tag builds only)
bdz_mt_pick        lowest set bit of a vector by a prefix-OR tree
bdz_onehot_mux     AND-OR select of one word by a one-hot vector
=================  ==========================================================

2. Ports
========

The structures named below are defined in ``bdz_pkg.sv`` and
``bdz_tag_pkg.sv``. Widths are at the package sizes.

2.1 Ownership query and answer
------------------------------

The query is driven by the compare stage (S1) and answered one cycle later in
the outcome stage (S2). Its ports are listed below.

===============  ===  =====  ==================================================
Port             Dir  Width  Description
===============  ===  =====  ==================================================
i_q_valid        in   1      a lookup presents a query this cycle
i_q_hint         in   1      the lookup may merge into its owner (section 3.2)
i_q_replay       in   1      select the entry i_q_entry for o_sel, instead of
                             the owner
i_q_entry        in   6      entry selected while i_q_replay is high
i_q_by_way       in   1      1 asks for the owner of (i_q_set, i_q_way), 0 for
                             the owner of i_q_sb
i_q_sb           in   33     superblock of a by-superblock query
i_q_set          in   18     set of the query. Also used for o_owned_ways in
                             both modes, so it must be the set of i_q_sb in a
                             by-superblock query
i_q_way          in   2      way of a by-way query
o_own_hit        out  1      the queried superblock or set and way is owned
o_own_id         out  6      the owning entry, valid when o_own_hit is high
o_owned_ways     out  4      bit w is set when way w of i_q_set is owned
o_sel            out  131    ``mt_state_t`` of the selected entry
===============  ===  =====  ==================================================

2.2 Free resources
------------------

The free-resource outputs are listed below. ``o_free_id`` and ``o_node_ok``
describe the current cycle net of what the effects-stage updates of the same
cycle take, and ``o_admit_ok`` describes the previous cycle.

============  ===  =====  ====================================================
Port          Dir  Width  Description
============  ===  =====  ====================================================
o_free_ok     out  2      bit i is high when o_free_id[i] names a free entry.
                          Bit 1 is high only with bit 0
o_free_id     out  2x6    two distinct free entries that i_alloc and i_victim
                          do not name in this cycle ([0] is used for a new
                          owner, [1] for the victim of the same allocation)
o_free_three  out  1      three of the four entries held in flops are free
                          and not named by i_alloc or i_victim in this cycle
o_node_ok     out  1      a wait store node is free that the join of this
                          cycle does not take
o_node_spare  out  1      two such nodes are free
o_admit_ok    out  1      at least 10 entries and 6 nodes were free in the
                          previous cycle (from a flop)
============  ===  =====  ====================================================

2.3 Updates from the effects stage
----------------------------------

The effects stage drives at most one of each update below per cycle, from the
registers of the outcome stage.

================  ===  =====  ================================================
Port              Dir  Width  Description
================  ===  =====  ================================================
i_alloc_valid     in   1      allocate or re-arm the entry i_alloc.id
i_alloc           in   102    ``mt_alloc_t`` of a FILL, RMW or CLEAN entry
i_victim_valid    in   1      allocate the victim entry i_victim.id
i_victim          in   102    ``mt_alloc_t`` of a VICTIM entry
i_alloc_q_sb      in   1      i_alloc.sb equals i_q_sb of the previous cycle
i_alloc_q_set     in   1      i_alloc.has_way is set and i_alloc.set equals
                              i_q_set of the previous cycle
i_victim_q_sb     in   1      as i_alloc_q_sb, for i_victim
i_victim_q_set    in   1      as i_alloc_q_set, for i_victim
i_merge_valid     in   1      add sectors to the pending set of i_merge_id
i_merge_id        in   6      entry of the merge
i_merge_mask      in   32     sectors added (demand sector and any prefetch)
i_join_valid      in   1      append i_join_word to the list of i_join_id
i_join_id         in   6      entry of the join
i_join_word       in   185    ``wait_word_t`` (host request or maintenance
                              lookup)
i_pop_valid       in   1      remove the head node of the list of i_pop_id
i_pop_id          in   6      entry of the pop
i_pop_node        in   7      node of the popped replay, which is the head of
                              the list
i_pop_maint       in   1      the popped word is a maintenance lookup
i_retire_valid    in   1      a replay taken from o_rp reached the effects
                              stage
i_retire_squash   in   1      that replay was cancelled
i_retire_turn     in   1      that replay was a maintenance lookup short of
                              a resource (set only with i_retire_squash)
i_retire_id       in   6      rp_entry of that replay
i_fix_done_valid  in   1      the fix-up lookup of i_fix_done_id passed
i_fix_done_id     in   6      entry of the fix-up
================  ===  =====  ================================================

2.4 Completions from the data side
----------------------------------

The data side reports sector and eviction progress on the ports below. Both
``mt_done`` lanes may be valid in one cycle.

=====================  ===  =====  ===========================================
Port                   Dir  Width  Description
=====================  ===  =====  ===========================================
i_mt_done_valid        in   2      lane l carries a sector completion
i_mt_done              in   2x12   ``mt_done_t``: mt_entry, sector, err
i_evict_readout_valid  in   1      all dirty sectors of an eviction are in
                                   the eviction buffer
i_evict_readout_entry  in   6      row_entry of that eviction
i_evict_wb_valid       in   1      far memory has acknowledged all
                                   write-backs of an eviction
i_evict_wb_entry       in   6      owner of that eviction
i_pf_drop_valid        in   1      a committed prefetch was not sent
i_pf_drop              in   12     ``mt_done_t`` of that prefetch sector
=====================  ===  =====  ===========================================

A prefetch is committed in the effects stage with its sector pending and
present in the tag. The hazard probe answers in the same stage, and a probe
hit on a write to the sector is reported on ``i_pf_drop`` one cycle later.
The drop carries err = 1 and is handled as a failed completion, so the fix-up
of the entry clears the present bit.

2.5 Replay, rows and maintenance
--------------------------------

The remaining ports are listed below.

============  ===  =====  ====================================================
Port          Dir  Width  Description
============  ===  =====  ====================================================
o_rp_valid    out  1      a replay lookup is offered (from a flop)
o_rp          out  255    ``lookup_t`` of the replay
i_rp_take     in   1      S0 takes the offered replay this cycle
o_row_ready   out  64     bit e is high when entry e may write its row
                          (from a flop)
o_row_hold    out  2x16   [c][b] asks channel c of the slice to keep bank b
                          open (from a flop)
i_maint_mark  in   1      a maintenance lookup is in flight in this slice
o_maint_busy  out  1      maintenance work held by the tracker is unfinished
============  ===  =====  ====================================================

2.6 Structure fields
--------------------

The fields of ``mt_alloc_t`` are read as follows.

=======  =====  ===========================================================
Field    Width  Meaning
=======  =====  ===========================================================
id       6      entry to allocate
rearm    1      re-arm a done entry and keep its wait list (i_alloc only)
kind     2      MT_FILL 0, MT_RMW 1, MT_VICTIM 2, MT_CLEAN 3
sb       33     owned superblock
set      18     owned set
way      2      owned way
has_way  1      the entry owns (set, way)
pending  32     sectors to be completed by i_mt_done
row_ok   1      initial value of o_row_ready for the entry
wb_wait  1      the entry waits for i_evict_wb
ch       1      channel within the slice of the owned row
bank     4      bank of the owned row
=======  =====  ===========================================================

The fields of ``mt_state_t`` on ``o_sel`` are valid, done, kind, sb, set,
way, has_way, pending and err (one bit per sector that completed with an
error) as stored, fixup (a fix-up is still owed), list_empty (the wait list
has no node) and head (the head node, meaningful only when list_empty is 0).

A replay on ``o_rp`` has from_replay = 1, from_retry = 0, node = the node
replayed and rp_entry = the entry it waited on. The other fields depend on the
kind of replay, as shown below. Fields not named are zero.

========  =======================================================================
Kind      Fields
========  =======================================================================
LK_REQ    req = the stored ``lreq_t``, sb = sb_of(req.req.saddr). set, way and
          by_way are zero, so S0 derives the set from sb
LK_MAINT  maint = the stored ``maint_req_t``, sb, set and way from it,
          by_way = not maint.by_sb
LK_FIXUP  sb, set and way of the entry, by_way = 1. The node is not meaningful
========  =======================================================================

2.7 Line owners
---------------

The ports below serve the line entries of a DRAM-tag build. The answer
outputs follow the timing of section 2.1. They are registered from the S1
query, whose line is taken from i_q_set, so every lookup that may allocate
or re-arm a line entry presents its query in S1. Entry ids are tracker ids
(ENTRIES - LINES to ENTRIES - 1), and o_blk_fetch.id is the id less
ENTRIES - LINES.

====================  ===  ==============  =========================================
Port                  Dir  Width           Description
====================  ===  ==============  =========================================
o_line_own_hit        out  1               the line of the queried set has a line
                                           entry
o_line_own_id         out  6               that entry
o_line_own_rearm      out  1               that entry's pass has ended, so its
                                           replay that finds the line holding
                                           another set re-arms it
o_line_free_ok        out  1               a line entry is free that i_line_alloc
                                           does not take in this cycle
o_line_free_id        out  6               that entry
o_line_free_two       out  1               at least two line entries are free
i_line_alloc_valid    in   1               allocate (rearm = 0) or re-arm
                                           (rearm = 1) a line entry
i_line_alloc          in   line_alloc_t    id, rearm, target set, old set and
                                           its valid bit, dirty, maint (first
                                           waiter is a maintenance lookup), next
                                           (probe entry)
i_line_dirty_valid    in   1               an S3 tag write hit a line that
                                           i_line_dirty_id owns
i_line_dirty_id       in   6               entry of that line
o_line_rd_valid       out  1               a dirty line asks for the read slot
                                           (from a flop, held until taken)
o_line_rd_id          out  6               entry of the read slot
o_line_rd_old_set     out  18              set that the line holds
o_line_rd_new_set     out  18              target set
i_line_rd_take        in   1               S0 takes the read slot this cycle
i_line_rd_done_valid  in   1               the read slot's S3 sent the fetch with
                                           the old block to the data side
i_line_rd_done_id     in   6               entry of that read slot
o_blk_fetch_valid     out  1               fetch of a clean or invalid line (from
                                           a flop)
o_blk_fetch           out  blk_fetch_t     line entry, wb = 0, home of the target
                                           set
o_line_target         out  4x18            target set of each line entry
o_line_next_flag      out  4               next flag of each line entry
o_line_maint_flag     out  4               maint flag of each line entry
i_line_inst_valid     in   1               the install of a line entry is in S3
i_line_inst_id        in   6               entry of the install
o_rp_turn             out  1               the replay on o_rp belongs to a line
                                           entry with the maint flag, or is a
                                           maintenance lookup held to turns (5.3),
                                           so S0 takes it only in a maintenance
                                           turn
====================  ===  ==============  =========================================

3. Entries
==========

3.1 Allocation
--------------

An allocation presented in cycle t makes entry ``id`` valid from cycle t+1,
with done, fixup and err cleared and pending, row_ok and wb_wait taken from
the structure. One ``i_alloc`` and one ``i_victim`` may be presented in the
same cycle for two different entries. An allocation with rearm = 1 reloads a
valid, done entry in the same way but leaves its wait list in place. The slice
re-arms an entry when the replay at the head of its list needs an owner for
the same superblock, and pops that replay in the same cycle.

The slice drives the fields below for each kind.

================  =======  ==================  =======  ==============  ==========
Kind              has_way  pending             wb_wait  row_ok          way
================  =======  ==================  =======  ==============  ==========
FILL, resident    1        demand, prefetch    0        1               hit way
FILL, allocation  1        demand, prefetch    0        1 if no valid   victim way
                           (1)                          victim, else 0
RMW               1        demand              0        1               hit way
VICTIM            0        none                1        0               old way
CLEAN             1        none                1        1               walked way
================  =======  ==================  =======  ==============  ==========

(1) A full-sector write into a new superblock has only its own sector
pending, because its data comes from the write buffer and starts no fetch.

3.2 Merge and completion
------------------------

A merge presented in cycle t adds ``i_merge_mask`` to the pending set of the
entry from cycle t+1. The slice merges a read of an absent sector into a FILL
entry that owns the hit way and is not done, and the mask then holds the
demand sector and any prefetch issued with it. The outcome stage decides the
merge one cycle before the effects stage presents it, so the entry must not
become done in between. The slice therefore sets i_q_hint in the query of
every read that hits a way in which its sector is absent, and an entry
answered as owner (o_own_hit) in cycle t+1 to a query with i_q_hint high in
cycle t does not become done at the end of cycle t+1.

A completion on either lane or on ``i_pf_drop`` clears the pending bit of
(mt_entry, sector) and, when err is 1, sets the err bit of that sector. All
three and a merge may update one entry in the same cycle, and a merge wins
over a completion of the same bit.

An entry becomes done at the edge at which its pending set becomes empty, no
write-back is awaited and, for an entry with has_way = 1, ``o_row_ready`` of
the entry is set or is being set by a read-out in the same cycle. A
completion, write-back acknowledgement or read-out in cycle t that leaves
nothing to wait for therefore shows ``done`` in cycle t+1, unless a hint
holds it for a cycle. An entry with nothing pending at allocation is done one
cycle after it becomes valid, unless wb_wait is set or its row is not ready. When an entry becomes done with any
err bit set, it also enters fix-up (3.4).

3.3 Eviction
------------

An eviction read-out reported in cycle t sets ``o_row_ready`` of
``i_evict_readout_entry`` from cycle t+1. The slice names the new owner of the
row, so fills, merged writes and full-sector writes into the new superblock
are released to the channel only once the victim's dirty sectors are in the
eviction buffer. An entry allocated with row_ok = 1 is ready at once.
A CLEAN entry names itself as row entry, which changes nothing.

A FILL entry over a dirty victim normally completes after its read-out,
because every fill waits for ``o_row_ready``. When all its sectors fail in far
memory it can complete first. The entry then stays valid and not done, and
keeps owning its superblock, until the read-out arrives (3.2). The read-out
carries only an entry number, so it would otherwise reach a later allocation
that reused the number and mark that row ready before its own victim was read
out.

A write-back acknowledgement in cycle t clears wb_wait of
``i_evict_wb_entry``, and the entry becomes done in cycle t+1 when nothing is
pending. VICTIM and CLEAN entries are completed this way.

3.4 Fix-up after a far error
----------------------------

A fill whose far read failed installs nothing, but the tag already shows the
sector present (and dirty for a partial write). An entry that becomes done
with err bits set keeps fixup high. The replay engine then sends one
LK_FIXUP lookup for the entry before its waiters. When that lookup passes,
the effects stage clears the present and dirty bits of the err sectors in the
tag, if the tag still holds the entry's superblock, and drives
``i_fix_done``, which clears err and fixup from the next cycle. If the
fix-up lookup is cancelled, fixup stays high and the engine sends it again
on a later run.

3.5 Release
-----------

An entry is released when it is valid, done, its list is empty, fixup is low,
and it is not referenced in the current cycle. It is referenced in a cycle in
which any update of section 2.3 names it, or when a query was presented in
the previous cycle and the entry is either ``o_own_id`` while ``o_own_hit``
is high or, with i_q_replay high in that query, ``i_q_entry``. A release in
cycle t makes the entry free from cycle t+1, so an entry with no waiters and
no fix-up is valid and done for exactly one cycle unless it is referenced.
``o_row_ready`` of a free entry keeps its last value.

3.6 Line entries
----------------

A line entry owns one tag-cache line (set[LINE_W-1:0]) and records the set
that it fills (the target), the set that the line held (the old set, if the
line was valid), the dirty bit of the line and the maint and next flags. No
two line entries own one line. The entry moves through the steps below. The
tracker does not see the block return to the tag pipeline, so an entry stays
in FETCH until the install's S3.

=========  ===================================================================
Step       Work and exit
=========  ===================================================================
WAIT_OLD   waits until no data entry has the old set. Every data entry's set
           is compared with the old set, and the allocations and victims of
           the cycle are counted, and the result is registered. A dirty line
           then goes to READ, a clean or invalid one sends its fetch and goes
           to FETCH (one fetch per cycle, lowest entry first)
READ       asks for the read slot until i_line_rd_take, and goes to FETCH at
           i_line_rd_done
FETCH      waits for i_line_inst
PASS       the waiters listed at the install replay in list order. The pass
           ends when its last node is popped
=========  ===================================================================

The dirty bit is loaded from i_line_alloc.dirty and set by every
i_line_dirty update. An entry in WAIT_OLD with no owner of its old set leaves
it one cycle after the last such owner is released. Its fetch or read-slot
request then appears one cycle later.

At the install the tail of the entry's list, after a join of the same cycle,
becomes the end of the pass. If the list is empty the pass has already
ended. The replay engine treats the entry as done while it is in PASS, and
a run of it stops after the pass's last node, so waiters that joined behind
the pass, again or new, are replayed in a later run. A replay that finds the
line holding another set is put back by a pop and a join of the same cycle.
The waiter keeps its node, which is unlinked from the head and linked in
again behind the end of the pass, or behind the waiter of the pass put back
last, and not at the tail. A put-back therefore takes no free node and can
be made with the wait store full. The waiters of the pass keep their order
and stay ahead of every lookup that joined during the pass.

Once the pass has ended, o_line_own_rearm is high for the entry. Its next
replay that finds the line holding another set re-arms it with
i_line_alloc.rearm set, the installed set as old set and the replay's set as
target, and is cancelled, so it stays at the head. The entry is released at
the end of the first cycle after the pass in which its list is empty and
nothing holds it as in section 3.5 (an S2 answer by line, a replay's select,
or an update naming it). A probe entry has no waiter, so it is released one
cycle after its install. An entry is never released with a waiter in its
list.

The answer by line shows the entries after the allocation of the same cycle.
The S2 lookup that follows an allocating lookup sees the new entry through a
line compare registered one cycle earlier, and every later query sees it as
stored. o_line_own_rearm includes a pass end popped in the same cycle and
excludes a re-arm of the same cycle.

4. Ownership lookups
====================

The answer to a query presented in cycle t is shown in cycle t+1. It shows
the entries as they are after the updates of section 2.3 presented in cycle
t+1, that is, the entries valid in cycle t+1 with the allocations, victims,
merges, joins, pops and fix-up completions of cycle t+1 applied. The
completions, read-outs and write-backs of cycle t+1 are not applied. The
outcome stage therefore sees the effects of the lookup one stage ahead of it
as if they had already taken place.

A by-superblock query compares sb with the valid entries of all kinds. A
by-way query and ``o_owned_ways`` compare set and way with the valid entries
that have has_way = 1, so a VICTIM entry owns no way. ``o_own_id`` and
``o_owned_ways`` are defined only in a cycle that follows a cycle with
i_q_valid high. An owner released at edge t+1 is not reported.

``o_sel`` shows the state of the entry selected in cycle t, with the same
updates of cycle t+1 applied. With i_q_replay high the entry is
``i_q_entry``, which need not come with i_q_valid. With i_q_replay low it is
the owner, and ``o_sel`` is defined only while ``o_own_hit`` is high. The
slice drives i_q_replay and i_q_entry from the lookup in its compare stage,
so a replay sees the state of the entry it waited on and any other lookup
sees the state of its owner.

The tracker takes the answer from two registered one-hot vectors, the owner
match and the state select, formed in cycle t against the entries after the
updates of cycle t. In cycle t+1 it reads the state through AND-OR trees and
applies that cycle's updates to the selected state field by field.

5. Wait lists and replay
========================

5.1 Join
--------

A join presented in cycle t writes ``i_join_word`` into a free node,
appends the node to the tail of the entry's list and takes effect from cycle
t+1. A line waiter put back in the cycle of its pop (rule 8 of section 11)
keeps its node and word, and the node is moved to the place given in section
3.6 instead. The slice joins
a lookup that meets an owned superblock and cannot be served at once (MT-2
in section 13 lists the reads that are served). A lookup
that finds its owner done, while older waiters are still replaying, also
joins, so a new request lands behind the waiters already in the list.
Replays do not join.

5.2 Replay engine
-----------------

An entry is eligible for replay while it is valid, done and either has
waiters or owes a fix-up. The engine serves one entry at a time. It starts a
run when it is idle, no replay it issued is still in the pipeline and the
output register is empty, and it picks among eligible entries in round-robin
order.

In a run, the engine first emits the fix-up lookup if one is owed, then reads
the list from the head, one node per cycle, and follows the next pointers.
Each emitted lookup is placed in the output register and shown on ``o_rp``
in the next cycle. A new lookup is emitted only in a cycle in which the
register is empty or taken by ``i_rp_take``, so replays of one entry can
follow each other in consecutive cycles. The run ends after the node that was
the tail when it was emitted, and it is stopped early when the entry is no
longer done or valid, or when a replay of the entry is retired with squash.
Waiters joined after the run read the tail are replayed in a later run.

A run can start for a fix-up alone while the list is empty. A waiter that
joins in the cycle in which such a run starts becomes the head that the run
reads, and it is replayed right after the fix-up. A waiter that joins in any
later cycle of that run is replayed in a later run.

An entry that becomes done in cycle d, with the engine idle, shows its first
replay on ``o_rp`` in cycle d+2.

5.3 Retire and pop
------------------

Every replay taken from ``o_rp`` must be retired once with ``i_retire_valid``
and its rp_entry. The slice retires it in its effects stage, three cycles
after it is taken. A replay is cancelled (retired with squash) when the entry is not
done, owes a fix-up (for a waiter), has a different head node, or the lookup
lacks a resource. A cancelled waiter stays at the head of its list, and the
later replays of the same run are then cancelled too, because their nodes are
not the head. A waiter whose replay passes is popped in the same cycle, which
frees its node from the next cycle. The fix-up lookup is not popped and
drives ``i_fix_done`` instead.

A maintenance waiter that lacks a resource is retired with ``i_retire_turn``
as well as squash. Its entry is then marked, and when a later run emits the
head of that entry first, ``o_rp_turn`` is high with it, so the tag pipeline
takes it only in a maintenance turn. The mark clears when a replay of the
entry is retired without squash or the entry is no longer done or valid.

6. Row control
==============

``o_row_ready`` holds one flop per entry. It is loaded from row_ok when the
entry is allocated and set by an eviction read-out (3.3).

``o_row_hold[c][b]`` is high in cycle t+1 when, in cycle t, a valid entry with
has_way = 1 and a non-empty pending set has ch = c and bank = b. The hold
covers fills, prefetches, read-merge-writes and full-sector writes into new
rows. It drops in the second cycle after the completion of the last such
sector of the bank.

7. Free counts and admission
============================

``o_free_id[0]`` and ``o_free_id[1]`` name two distinct entries that are free
in the current cycle and that ``i_alloc`` and ``i_victim`` do not take in it.
Two are named whenever at least two such entries exist, and one when one
exists. The outcome stage takes the new owner from index 0 and its victim
from index 1, or the victim from index 0 when the owner is re-armed, and the
effects stage allocates them in the next cycle (rule 1 of section 11). The
tracker keeps four free entries in flops (the pair offered in the previous
cycle and two spares), and the pair of a cycle is the first two of them that
the allocations of that cycle do not name.

``o_node_ok`` is high when a node is free that the join of the same cycle
does not take. A put-back of the same cycle counts as such a join, although
it takes no node, and a pop of the same cycle is not counted. A put-back
itself does not need ``o_node_ok``. A lookup that lacks an
entry or a node is cancelled and retried, so these outputs do not stall the
pipeline.

While the tag pipeline keeps a unit for a waiting maintenance lookup, other
lookups need one entry or node more than they take, and they read
``o_free_ok[1]``, ``o_free_three`` and ``o_node_spare`` instead.
``o_free_three`` counts only the four entries held in flops, so it can be low
while three entries are free. This only makes such a lookup wait longer.

``o_admit_ok`` is computed from counts of the previous cycle and leaves a
flop. It is
high in cycle t when at least 10 entries and at least 6 nodes were free in
cycle t-1. The slice stops taking new requests from the router while it is
low. The margin is meant for the lookups already admitted, each of which
needs at most two entries or one node, and a lookup that still finds too few
is cancelled and retried as above.

8. Maintenance completion
=========================

``o_maint_busy`` is high while any of the following holds.

- A maintenance lookup is parked in a wait list. The count rises on a join
  with is_maint = 1 and falls on a pop with ``i_pop_maint`` high.
- A CLEAN entry is valid and not done.
- A marked VICTIM entry is not yet done.

A VICTIM entry is marked when it is valid and not done in a cycle in which
``i_maint_mark`` is high, and the mark is seen from the next cycle. The slice
holds ``i_maint_mark`` high while a maintenance lookup is being handed over
or is in its pipeline or maintenance park. The mark makes a command wait for
victims whose write-backs may hold data written before the command, because
a walk no longer finds such a superblock in the tags. The mark is cleared
when the victim is done.

9. Timing summary
=================

The table below gives the cycle in which each effect is first seen, for an
input presented in cycle t.

================================  ======================================  =====
Input in cycle t                  Effect                                  Cycle
================================  ======================================  =====
i_q_valid                         o_own_hit, o_own_id, o_owned_ways,      t+1
                                  o_sel
i_q_hint, owner answered          owner not done at the end of the cycle  t+1
i_alloc or i_victim               entry left out of o_free_id             t
i_alloc or i_victim               entry valid                             t+1
i_alloc or i_victim               o_row_hold for its bank                 t+2
last i_mt_done, i_evict_wb or     entry done                              t+1
awaited i_evict_readout
last i_mt_done or i_evict_wb,     entry free                              t+2
no waiters, no error
last i_mt_done or i_evict_wb,     first o_rp_valid (engine idle)          t+3
with waiters or an error
i_merge                           pending set extended                    t+1
i_evict_readout                   o_row_ready[row_entry]                  t+1
i_join                            node taken, list extended               t+1
i_pop                             node free, next node at head            t+1
i_fix_done                        err and fixup cleared                   t+1
i_maint_mark                      victims marked, seen in o_maint_busy    t+1
free entry and node counts        o_admit_ok                              t+1
================================  ======================================  =====

10. Guarantees
==============

Given inputs that keep the rules of section 11, the tracker guarantees the
following.

- No tag-cache line has two line entries, and no data miss takes a line
  entry (asserted).
- A line entry leaves WAIT_OLD, and is installed, only while no data entry
  has its old set (asserted, and proved at small sizes, as section 7 of the
  top-level verification document lists).
- A line entry's waiters are replayed only after its install, and a
  released line entry has an empty list (asserted).
- During a pass, every waiter put back lies ahead of every lookup that
  joined the list after the install. The assertion checks that a put-back
  leaves the tail in place while such a lookup is listed.
- A waiter is performed on its line only while no older waiter of its set is
  listed in the same line entry.

These two hold for any number of sets that share a line. They are checked by
bounded proofs of depth 20 and 18 with three sets on one line, as section 7
of the top-level verification document lists. The second is checked only
there, because it needs the set of every listed node. Note that a lookup
that joins during a pass can head the list while a waiter of that pass is
still listed, once three sets share the line.

- An ownership answer is exact as defined in section 4.
- An entry named by ``o_own_id`` or selected for ``o_sel`` in the cycle after
  a query is not released at the end of that cycle, and an entry that an
  update names is not released at the end of the cycle of the update, so a
  join decided on the answer and presented one cycle later is safe.
- No valid superblock has two entries (asserted in the tracker). The slice
  keeps this by allocating only a superblock that the answer reports free,
  or re-arming its owner.
- No set and way pair is owned by two entries with has_way = 1. The slice
  keeps this by choosing a new way only outside ``o_owned_ways``. The
  tracker does not assert it, and a testbench should check it.
- Each wait store node is either free or in exactly one list, and the sum of
  list lengths and free nodes is always 128 (asserted).
- The replay engine reads only nodes that are in a list (asserted).
- A list is replayed in the order of its joins. A node is never in flight
  twice, and a new run starts only after every replay of the previous run has
  retired.
- A replay is emitted only while its entry is valid and done, and a waiter is
  emitted after the fix-up lookup of the same run.
- An entry is released only when it is done, its list is empty and it owes no
  fix-up. A waiter leaves its list only by a pop.
- An entry with has_way = 1 is never done while ``o_row_ready`` of the entry
  is low, so every read-out names a valid entry (asserted).
- An entry that stays eligible is started within 64 runs.

11. Rules for the user
======================

The tag pipeline and the data side must keep the rules below. Rules 1 to 7,
15 and 17 to 20 are asserted in the tracker.

1. ``i_alloc`` with rearm = 0 names the entry that ``o_free_id[0]`` named in
   the previous cycle. ``i_victim`` comes only with ``i_alloc`` and names the
   entry of ``o_free_id[1]``, or of ``o_free_id[0]`` when ``i_alloc`` has
   rearm = 1. The tracker writes the entries through registered one-hot
   vectors of these offers, not through a decode of the ids.
2. ``i_alloc`` with rearm = 1 names a valid, done entry, which is
   ``i_q_entry`` of a query with i_q_replay high two cycles before.
3. ``i_join`` is driven only when ``o_node_ok`` was high in the previous
   cycle, and names a valid entry (section 10). A put-back of a line entry's
   waiter (rule 8) is exempt, because it takes no node. The tracker asserts
   that a node is free for every other join.
4. ``i_pop`` names an entry with a non-empty list.
5. ``i_merge`` names a valid entry that is not done.
6. Each ``i_mt_done`` lane and ``i_pf_drop`` names a valid entry and one of
   its pending sectors. No two of them name the same entry and sector.
7. ``i_evict_wb`` names a valid entry with wb_wait set.
8. ``i_join`` and ``i_pop`` name the same entry in one cycle only for a line
   entry's waiter that is put back (section 3.6). Otherwise a join comes
   from a new lookup and a pop from a replay, so the slice does not drive
   both for one entry.
9. ``i_pop`` is driven only with the retire of a waiter's replay that was the
   head of its list and passed, and ``i_pop_maint`` equals is_maint of that
   word.
10. ``i_rp_take`` is driven only while ``o_rp_valid`` is high. Each taken
    replay is retired once, no more than five are in flight, and no
    retire is driven without a take.
11. The user cancels a waiter's replay when its entry is not done, owes a
    fix-up or has another head node, and a fix-up lookup when the entry is
    not done or owes none.
12. ``i_fix_done`` follows only a fix-up lookup that passed.
13. No completion, merge or read-out names an entry in the cycle in which it
    is allocated, and a merge adds no sector that is already pending.
14. ``i_evict_readout`` names an entry whose allocation has taken effect.
15. ``i_pop_node`` is the head node of the list of ``i_pop_id``.
16. A merge presented in cycle t+2 names an entry that was answered as owner
    in cycle t+1 to a query with i_q_hint high in cycle t.
17. The four match inputs of section 2.3 agree with their definitions in
    every cycle in which i_alloc_valid or i_victim_valid is high. The
    tracker uses them in place of its own compares, so a wrong match gives a
    wrong answer.
18. ``i_line_alloc`` with rearm = 0 names the entry that o_line_free_id named
    in the previous cycle, for a target set of the line queried in S1 two
    cycles before. With rearm = 1 it names the entry selected by the replay
    in S2 in the previous cycle, whose pass has ended, for a set of the same
    line.
19. ``i_line_rd_take`` comes only while o_line_rd_valid is high,
    ``i_line_rd_done`` names an entry whose read slot was taken, and
    ``i_line_inst`` names an entry in FETCH.
20. ``i_line_dirty`` names a valid line entry, and a waiter of a line entry
    is popped only in PASS.
21. No data entry is allocated for a set whose line has a line entry past
    WAIT_OLD. The tag pipeline keeps this because every lookup of such a
    line joins the line entry.

12. Left unspecified
====================

The following are free, and a testbench must not depend on them.

- Which free entries ``o_free_id`` names and which free node a join takes.
  The two offered entries are distinct and free.
- The order in which different eligible entries are replayed, beyond the
  bound of section 10, and the gap between two runs.
- ``o_own_id`` when ``o_own_hit`` is low, the answer outputs in a cycle that
  does not follow a query, ``o_sel`` fields other than valid for a free entry,
  ``o_sel.head`` when the list is empty, ``o_row_ready`` of a free entry, and
  all ``o_rp`` fields while ``o_rp_valid`` is low.
- The contents of ``o_rp.req`` and ``o_rp.maint`` of a fix-up lookup.

13. Open points
===============

The points below are where the RTL seems to differ from the microarchitecture
document (sections 2.3 and 2.4) or the specification (Badajoz-MSC Interface
Specification). They are listed for decision and are not described above as
intended behaviour.

====  ==========================================================================
ID    Point
====  ==========================================================================
MT-2  Section 5.1 of the specification and section 2.4 of the
      microarchitecture say that requests meeting an owned superblock wait
      and replay. The outcome stage serves a read of a present sector that is
      neither pending nor failed at once, and merges a read of an absent
      sector into a FILL owner of the hit way. Only writes, reads of pending
      or failed sectors, and requests to done owners join. The specification
      should state these exceptions, or the RTL should join them.
MT-4  Section 11 of the specification keeps open the row of a superblock
      that has fills outstanding. o_row_hold is per bank, so the channel keeps
      whichever row of the bank is open, and it is also raised by pending
      read-merge-writes and full-sector writes into new rows.
====  ==========================================================================
