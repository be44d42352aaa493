==================================
Badajoz-MSC Microarchitecture
==================================

1. Structure
============

Badajoz-MSC is built from eleven kinds of unit on one clock and one synchronous
active-low reset. Four host ports split AXI4 bursts into 64-byte sector
requests. A router sends each request to one of two slices, checks it against
the slice's hazard table and admits at most one request per slice per cycle.
Each slice looks the request up in its tag pipeline, tracks misses, fills and
evictions, and drives two channel schedulers and one far-memory manager. The
register block, the maintenance and power unit and the interrupt sit beside the
slices.

.. code-block:: text

    host0..3 (AXI4)                                     APB
        |                                                |
   [bdz_host_port x4]                              [bdz_regs] -- o_irq
        |                                                |
   [bdz_router] --- hazard tables, credits        [bdz_maint_pwr]
        |                  \                             |
   [bdz_slice 0]          [bdz_slice 1]  <---------------+
    ctrl | data            ctrl | data
     |   |    \             |   |    \
   [ch0] [ch1] far0       [ch2] [ch3] far1

A slice is split into a control side (``bdz_slice_ctrl``: tag pipeline, miss
tracker, allocation filter and prefetcher) and a data side
(``bdz_slice_data``: write and fill buffers, channel queues, SECDED, eviction
engine and far-memory manager). Nothing passes between the two slices except
through the router and the maintenance unit, so one slice and one channel can
be laid out on their own.

The table below lists the units, their instances and their files.

========================  =========  ==============================================
Unit                      Instances  Files
========================  =========  ==============================================
Host port                 4          ``bdz_host_port.sv`` and ``bdz_host_*.sv``
Router                    1          ``bdz_router.sv`` and ``bdz_router_*.sv``
Slice                     2          ``bdz_slice.sv``
Slice control             2          ``bdz_slice_ctrl.sv``, ``bdz_tag_pipe.sv`` and
                                     ``bdz_tag_*.sv``, ``bdz_miss_tracker.sv`` and
                                     ``bdz_mt_*.sv``, ``bdz_alloc_filter.sv``,
                                     ``bdz_prefetcher.sv``
Slice data                2          ``bdz_slice_data.sv``, ``bdz_datapath.sv``,
                                     ``bdz_dp_chan.sv``, ``bdz_evict_engine.sv``,
                                     ``bdz_far_mgr.sv`` and ``bdz_far_*.sv``
Channel scheduler         4          ``bdz_chan_sched.sv`` and ``bdz_chan_*.sv``
Maintenance and power     1          ``bdz_maint_pwr.sv``
Registers                 1          ``bdz_regs.sv`` and ``bdz_regs_*.sv``
Common blocks             many       ``bdz_ram_1p.sv``, ``bdz_ram_1r1w.sv``,
                                     ``bdz_secded_enc.sv``, ``bdz_secded_dec.sv``,
                                     ``bdz_fifo.sv``, ``bdz_rr_arb.sv``, ``bdz_ffs.sv``
========================  =========  ==============================================

Every shared size, type and placement function is in ``bdz_pkg.sv``. A build
that holds its tags in DRAM generates the logic of ``bdz_tag_cache.sv`` and
adds ``bdz_tag_line.sv`` under it in the tag pipeline, ``bdz_mt_line.sv`` to the miss
tracker, ``bdz_line_next.sv`` to the slice control side and
``bdz_home_init.sv`` and ``bdz_dp_block.sv`` to the data side (section 4).

The file lists also carry ``bdz_skid.sv``, a two-entry register slice for a
valid-ready channel with its own unit test. No unit instantiates it in this
release.

2. Request path
===============

2.1 Host port
-------------

A host port accepts up to 32 read and 32 write bursts. Each read burst is cut
into one request per touched sector, and each request reserves a slot of the
port's 128-sector return buffer before it leaves, so returning data is never
refused. The return buffer takes up to two beats per cycle from the router.
It is built from two one-read-one-write banks, one per input lane, with one
flop per beat that records which bank holds it. Write beats are collected per
sector with their byte strobes, and a sector request is sent once the burst
has no more beats for that sector. A write sector with no strobe set is
counted done at once and never sent. A burst's B is sent when every one of
its sectors has had its final lookup.

The port's one request lane to the router carries a read or a write sector,
alternating when both wait. The choice and the credit check for the next cycle
are made a cycle ahead from the next state of the split and send registers,
so the request, its slice and its valid reach the router from flops.

2.2 Router
----------

The router keeps a two-entry queue per port and slice. A port sends a
request only while it holds a credit of the target queue, and the router
returns the credit from a flop when the request is admitted. Admission writes
one request per slice and cycle into an output register, which the slice
reads, from the queue heads or from a request that finds its queue empty.
A request is admitted only against a
credit for its channel queue and one for the slice's far request queue, so the
tag pipeline never stalls on an output. Unused credits come back from the
effects stage (S3), one cycle after the outcome. A lookup that joins a wait
list or goes to the retry queue keeps its credits until its final lookup,
because its replay passes the pipeline without asking the router again.

Every admitted write holds an entry of its slice's 64-entry hazard table until
its DRAM write command is issued or far memory acknowledges it. The entry index
also names the write's slot in the slice's write buffer, so the two are
allocated and freed together. A request that matches an occupied entry waits at
the head of its queue, and waiting requests are admitted in age order ahead of
newer requests to the same sector.

The admitted write's entry is written from a register one cycle after
admission. In that cycle the entry is marked pending, is compared with the
arriving requests and is not offered as free. Whether the table has a free
entry for a write is held in a register, set a cycle ahead from the occupancy,
the releases and the write admitted in that cycle, so admission never waits
for the free-entry search. A request that arrives while an
older request to its sector is admitted records that request as an older one
and is not matched against it in the same cycle. One cycle later the record
is dropped, or, if the older request was a write, replaced by a match of the
write's entry. Until then the record alone keeps the request from being
admitted. This keeps the arbitration out of the arriving request's queue
write and out of the table write. The response network moves up to two
beats per cycle into each port, from different slice lanes, with round-robin
arbitration.

2.3 Tag pipeline
----------------

The tag pipeline runs one lookup per cycle in four stages. The tag RAMs are
read in the arbitration stage, the outcome of a lookup is decided and
registered in S2, and every effect of the lookup leaves from those registers
in S3.

=====  ==================  ====================================================
Stage  Name                Work
=====  ==================  ====================================================
S0     arbitration, read   replay, then retry queue, then maintenance, then the
                           router; the way RAMs, the pseudo-LRU array and the
                           allocation filter are read at the chosen set
S1     compare             tag compare on raw bits, SECDED check in parallel,
                           ownership, retry and prefetch queries
S2     outcome             action, resources, victim and prefetch choice, all
                           registered; a read hit's channel command
S3     effects             tag and pseudo-LRU writes, tracker updates, retry
                           push, commands, credits, completions and events
=====  ==================  ====================================================

The table below lists the modules of the pipeline. Each one sits directly in
``bdz_tag_pipe`` unless the last column names its parent.

===================  ==================================================  ===================
Module               Content                                             Parent
===================  ==================================================  ===================
``bdz_tag_pipe``     the stages joined, the pseudo-LRU array, the
                     tag-cache slot registers and the maintenance
                     status
``bdz_tag_ubuf``     way RAMs, update buffer, tag init and tag error
                     injection
``bdz_tag_retry``    retry queue and maintenance park
``bdz_tag_arb``      S0 arbitration and maintenance turns
``bdz_tag_compare``  S1 tag compare and check
``bdz_tag_stage``    S1 and S2 stage registers and S2 forwarding
``bdz_tag_outcome``  S2 outcome and S3 effects, the pseudo-LRU touch
                     and the events
``bdz_tag_action``   action, resources, prefetch choice, tag write,      ``bdz_tag_outcome``
                     line outcome and the compares against S1
``bdz_tag_command``  commands and tracker updates of the action          ``bdz_tag_action``
``bdz_tag_effect``   S3 registers and every effect that leaves them      ``bdz_tag_outcome``
``bdz_tag_cache``    install words, block read-out and line effects of
                     a build with tags in DRAM (section 4)
``bdz_tag_line``     line state array                                    ``bdz_tag_cache``
===================  ==================================================  ===================

2.3.1 Tag read and check
~~~~~~~~~~~~~~~~~~~~~~~~

The way RAMs take the set of the lookup that S0 chooses, in the same cycle. A
cycle in which S0 chooses nothing gives the RAMs to the update buffer, whose
drain address comes from a register. The word is available in S1, where each
enabled way compares its tag and valid bit as read, while the SECDED check runs
beside the compare. The corrected entry is what S1 registers for S2, together
with one error flag per way.

A way that S1 takes from S3 or from the update buffer carries no check flag,
because its RAM word is stale and is overwritten when the entry drains. The
flag of a way that S2 takes from S3 is cleared in the same way.

A raw compare can be wrong only on a way with a check error. S2 compares a way
with a single error again on its corrected entry, so the lookup is performed
in the same pass and is never parked for the error. The corrected entry is
written back when the lookup writes no tag of its own, and otherwise the next
lookup of the set corrects it. A way with a double error turns the lookup into
an invalidation of that way, ahead of every hit or miss action, so a wrong raw
compare never reaches an effect.

2.3.2 Outcome and effects
~~~~~~~~~~~~~~~~~~~~~~~~~

S2 decides the action of the lookup from its view of the set, the owner state
from the miss tracker, the free resources and the prefetch candidate, and
registers the lookup, the action, the hit, victim and maintenance ways, the
entries of those ways, the tracker entries it takes and the prefetch choice. A
lookup that is short of a resource is cancelled in S2 and parked by S3. S3
decodes the registered action into the tag write, the pseudo-LRU write, the
tracker updates, the commands to the data side, the returned credits, the
write completion, the filter update, the prefetcher accounting and the
counter and error events. No effect of a lookup is visible before its S3, with
the one exception below.

A read hit of a superblock that no tracker entry owns, by a lookup that is not
a replay, sends its channel command from S2 when S3 sends none in the same
cycle, and S3 then sends nothing for it. The hit is decided on a short path
beside the outcome, from the hit ways, the requested sector's present bit per
way (registered in S1), the owner flag, the retry match and the double-error
flags, and it always agrees with the outcome. Every other command leaves from
S3, so commands keep lookup order. The prefetcher's accounting inputs
(access, candidate usable, issued) are the outcome of S2, as before.

S2 also compares the superblock and set of its allocation and victim with
those of the lookup in S1, with one compare per way chosen by the way, and
registers the results beside the allocation and victim for the tracker
(section 2.4). In the same way it compares the lookup's own tag and the tag
of every way with the tag of the lookup in S1, so the next S2 recomputes the
hit of the way that S3 writes from registered compares.

2.3.3 Forwarding
~~~~~~~~~~~~~~~~

A lookup must see every effect of the lookups ahead of it. The effects of the
lookup one ahead are in S3 while it is in S2, and those of the lookup two ahead
are in S3 while it is in S1. The following table lists where each stage takes
its state from, newest first.

===============  ===========  =================================================
State            Stage        Sources, newest first
===============  ===========  =================================================
tag entry, way   S1           S3 tag write of this cycle to the set and way,
                              update buffer entry of the set and way, RAM word
tag entry, way   S2           S3 tag write of this cycle to the set and way
                              (the hit of that way is recomputed for the
                              written entry), S1 register
pseudo-LRU word  S1           S3 write of this cycle, last cycle's write
                              (register), RAM word
pseudo-LRU word  S2           S3 write of this cycle, S1 register
line state       S2           S3 write of this cycle, last cycle's write
                              (register), RAM word read in S1
owner and state  S2           tracker answer, which already holds the S3
                              updates of this cycle and of the cycle before
                              (section 2.4)
retry match      S2           S3 push of this cycle, last cycle's push,
                              queue entries at S1
touched          S2           S3 filter update of this cycle, last cycle's
                              update (register), filter answer
credits          S2           eviction and row-write counters less the S3 use
                              of this cycle
tracker entries  S2           free entries and wait nodes less those that the
                              S3 updates of this cycle take (in the tracker)
prefetch slot    S2           free when no prefetch is held after this cycle
===============  ===========  =================================================

2.3.4 Update buffer
~~~~~~~~~~~~~~~~~~~

Every tag change passes through an eight-entry update buffer kept in
allocation order. An S3 write merges into the entry of the same set and way,
or else takes the tail. The head drains into its way RAM in a cycle in which
S0 chooses no lookup. Its set, way and encoded word are loaded into
registers in the cycle before, with a write that merges into that entry in the
same cycle taken in, so an entry written in cycle c can drain from cycle c + 2,
and no outcome logic reaches a RAM address or data pin. A write that merges
into the head in its drain cycle keeps the entry and the head, and the drain
is repeated later with the newer contents.

The buffer closes S0 through a register. S0 is closed in cycle c + 1 when
fewer than four entries are free at the end of cycle c, because the lookups in
S0, S1 and S2 of cycle c and the one that S0 could still take can each add an
entry. No lookup writes more than one entry: S3 writes one way, and a grow
initializes each added way of a set by a lookup of its own. S0 is also closed for one cycle when the next head has waited 63 cycles
since the write that took its entry, so every entry reaches its RAM within
about 72 cycles under full lookup traffic. The closed cycle is itself a drain
cycle.

A write hit that sets a new dirty bit writes the tag. Writes of one superblock
merge into one entry, so a stream of write hits costs one bubble for each new
(set, way) once five are held, and one for each 64 cycles that an entry keeps
merging. Write hits that each set a dirty bit in a different set and way need
a RAM cycle each, so they run at one lookup every two cycles, because the way
RAMs have one port.

2.3.5 Stalls
~~~~~~~~~~~~

The table below lists every condition that closes S0. Router admission comes
from a flop, so each condition also closes it one cycle ahead.

=======================  ======================================================
Condition                Effect
=======================  ======================================================
tag init                 S0 closed until every set is cleared
update buffer            S0 closed for one cycle (section 2.3.4)
filter update queue      S0 closed while the filter's queue is nearly full
replay offered           replay taken, router closed
retry queue not empty    head re-issued one at a time, router closed
maintenance turn         one slot in eight cycles, taken with the retry queue
                         empty or for a waiting maintenance lookup, and left
                         empty for a drain while maintenance owes one
=======================  ======================================================

The maintenance turn falls due every eight cycles on a count of cycles, and
only while maintenance requests a lookup. A turn that meets a closed S0, a
replay or a retry is kept until a cycle in which S0 is open and takes
neither. While maintenance requests a lookup, router admission is closed for
a kept turn, so the router cannot take the slot that the turn waits for. A
late turn does not move the next one, so turns keep one in eight cycles
while fewer than two are kept. Up to two turns are kept, and a cycle that
serves maintenance serves one of them. While two turns are kept and neither
is served, the count stops, so a turn never falls due that could not be
kept. Two kept turns mean that the older one has waited eight counted
cycles, so the count stops only behind a run of replays, retries or closed
cycles. While maintenance requests a lookup, router admission is closed in
every cycle that stops the count, and maintenance cannot be served in it, so
the stop gives no slot to new host requests at the expense of maintenance.
Under host traffic, maintenance takes at most ceil(n / 8) + 2 turns in any n
consecutive cycles.

A maintenance lookup that is short of a tracker entry, a wait node, an
eviction credit or a line entry is not parked in the retry queue. S3 places
it in the maintenance park, a four-entry queue beside the retry queue, and S0
issues it again in a later maintenance turn, ahead of the lookups of the
maintenance unit. Those are taken only while the park is empty, so the park
never holds more than the four maintenance lookups that S0 to S3 can carry.
The park head is issued one at a time and stays parked until it passes.
While it is in flight maintenance has no lookup to offer, so no turn falls
due and kept turns leave admission open. A clean that waits for write-backs
therefore takes only maintenance turns, and router admission stays open
while it waits. Host lookups are not matched against the park, because the
order of a clean and an access to the same superblock is free.

The park head takes its turn even while the retry queue is not empty.
Otherwise host lookups short of the same resource would keep that queue
busy, and the park head would wait for as long as the traffic lasts. A
maintenance lookup that is cancelled for want of a resource also keeps the
next unit returned of every resource that its action takes (tracker entry,
wait node, eviction credit or line entry). The effects stage sets a kept
flag for each of them, and while a flag is set every other lookup needs one
unit more than it takes, so the returned unit is left for maintenance. Each
maintenance lookup that leaves S2 sets the flags again, so they clear at the
park head's next S3. The park head therefore passes in the first turn after
the units it lacked have returned, and host lookups lose at most one unit of
each resource to each maintenance turn.

A maintenance replay that is short of a resource stays at the head of its
list, like a host replay, and keeps units in the same way. The tracker marks
its entry, and the replay engine then offers that head only in maintenance
turns (``o_rp_turn``), as it does for the waiters of a maintenance line
fill. The mark clears when a replay of the entry passes.

The update buffer counts the entries taken by tag writes of maintenance
lookups (clean, invalidate or way initialization). A maintenance write that
merges into an entry already held, whichever lookup took it, adds nothing to
the count. While the count is not
zero and the buffer holds an entry, a maintenance turn is left empty and the
head drains in it. The count drops by one only when that drain removes the
head from the buffer. A write that merges into the head in the same cycle
keeps the entry (section 2.3.4), so the count stays and a later turn is left
empty for the entry again. A drain in any other cycle leaves the count
unchanged, because under write hits those drains are owed to host lookups,
and the host would otherwise get six lookups in sixteen slots instead of the
seven that T_SLOT assumes (specification, section 10.2). The count is held
at or below the number of buffer entries, so entries that drained in idle
cycles are not owed again. Both rules lower the count only in a cycle in
which an entry leaves the buffer. Under host traffic, maintenance and its
drains therefore take only its turns, and a walk whose every lookup takes an
entry of its own issues one lookup in sixteen slots while no write merges
into a draining head.

Maintenance also takes every S0 slot that nothing else takes, and such a slot
stands for the turn of its eight-cycle period, so no turn falls due in that
period. A turn is left empty for an owed drain only when the head can drain,
which it can from the second cycle after it was written.

Router admission is closed a cycle ahead of a turn, from the maintenance
request of that cycle. A kept turn therefore closes admission only while
maintenance requests a lookup. In a cycle without a request (while a range
walk is in the other slice, or after a command has issued its last lookup)
no turn falls due, and kept turns stay kept without closing admission. They are not dropped when a command ends. When maintenance next
requests a lookup, in the same command or a later one, the router can still
take the slot in the first cycle of the request. Admission is closed from
the second cycle until the kept turns are served, and they are served by the
first lookups or owed drains of that request. Turns that fall due while S0
is closed for tag init are kept in the same way and served in the first open
cycles after it.

2.4 Miss tracker
----------------

Each slice has 64 tracker entries. An entry owns one superblock, and for fills,
read-merge-writes and cleans also one set and way. A victim entry owns the old
superblock until far memory has acknowledged its write-backs. Requests that
meet an owned superblock join the entry's list in a shared wait store of 128
requests and replay in arrival order when the entry is done. When the tracker,
the wait store or an output credit is short, a host lookup in flight is
parked in the retry queue, which is served ahead of new requests, and a
maintenance lookup in the maintenance park (section 2.3.5). A lookup to a
superblock already in the retry queue joins the queue behind it.

The ownership query is issued in S1 from the S1 registers (superblock, set,
way, by way, replay flag and entry, and a merge hint). The tracker registers
the one-hot owner match and the one-hot state select, and S2 reads the answer
through AND-OR trees. The answer shows the tracker as it will be after the
updates that S3 presents in the same cycle (allocation and victim, re-arm,
merge, join, pop and fix-up done), so S2 needs no tracker forwarding of its
own. S3 presents the allocation and the victim together with their superblock
and set matches against the lookup in S2, which were computed in the cycle
before and registered, so no superblock or set compare of an S3 field reaches
the answer. The allocated and victim entries arrive as one-hot vectors that
the tracker selects from its own registers (the free pair it offered in the
cycle before, or the entry that a re-arming replay selected), so only the
compare of their ids with the entry that S2 selected, and no decode, reaches
the answer. The S3 updates are applied side by side to the registered
selection, the allocation and the victim, and the matches only choose among
the three results. The lists of the allocation and the victim are read through
the same registers, and the re-arm flag only picks among those results. A
merge always names the owner that the tracker answered in the cycle before, so
the tracker compares and decodes its own registered copy of that id rather
than the S3 field, which fans out across the pipeline. Each list keeps the successor of its head beside the head,
so the head after a pop is known without reading the links at the popped
node. The tracker keeps the following rules for the added stage.

- The pair of free entries offered to S2 is registered and never holds an
  entry that S3 allocates in the same cycle. Its spares are the lowest and the
  highest free data entry that is neither held in the pair or the spares nor
  taken by this cycle's S3 allocation or victim, and a count of two or more
  such candidates, made beside the two searches, admits the highest as a
  second spare. The wait-node check in S2 means
  that a node is still free after the S3 join of the same cycle.
- An entry is not released at the end of a cycle in which S2 selects it or an
  S3 update names it.
- The merge hint is set for a read request that hits a way in which its
  sector is absent, which is the only case in which S2 can merge. An entry
  answered to an S2 lookup with the hint does not become done in that cycle,
  so a merge decided in S2 never meets a done entry in S3. Reads of present
  sectors never hold an entry, so a stream of hits cannot delay a fill.
- A lookup is taken in S0 and retires in S3, three cycles later as before,
  so at most five replays are in flight.
- A replay passes only when its node is the head of its entry's list as S2
  sees it, after the S3 pop of the same cycle. Any other replay is cancelled
  and stays in the list, and S3 pops exactly the head node. Once a replay is
  cancelled, the younger replays of its run in S0 to S2 find the cancelled
  node still at the head and are cancelled too.

The protocol models settled the ordering rules below, and the design
follows them.

- A victim counts as read out when the data of every captured dirty sector
  has returned, not when the reads are queued.
- A fill sets present (and dirty for a merged write) in the effects of the
  lookup that starts it, and a fix-up lookup clears the bits of a sector
  that far memory failed. A write hit, a direct write and a read-merge-write
  set dirty at their lookup.
- A done entry keeps its superblock until its last waiter has passed S3. A
  replay that needs an owner for the same superblock re-arms the entry, a
  cancelled replay stays at the head of its list and ends its run, and
  replays never join the retry queue.
- The retry head is re-issued one at a time and stays queued until it
  passes. New lookups match against the queue and the lookups being
  parked, and new requests are admitted only while the retry queue is empty.
- The last pseudo-LRU write and a tracker release are forwarded to the
  stages behind like tag changes and allocations (section 2.3.3).
- An update-buffer drain uses a cycle in which S0 takes no lookup, so the
  lookups ahead move on.

2.5 Data side
-------------

The data side holds the write buffer (64 sectors) and the fill buffer (64
sectors, one per far read ID). It pops each channel queue into its channel
scheduler with SECDED check bits generated per 64-bit word, and arbitrates the
other writers of a channel: fill writes, merged writes, full-sector writes into
new rows and eviction reads. Near read data is checked and corrected before it
reaches a host port, a merge or the eviction buffer.

Writes into a newly allocated row wait until the tracker reports the row
writable, which happens once the victim's dirty sectors are in the eviction
buffer. Each waiting row write keeps its own registered copy of that flag,
cleared on arrival and refreshed from the tracker every cycle, so its pick
comes one cycle after the tracker's report and no tracker flag reaches the
write buffer's read address in the same cycle. The S3 that sends the row write
also writes the flag of the allocated entry, clear while a victim is still to
be read out, at the end of that cycle, so the first value that the copy takes,
in the cycle after the write arrives, is already that of the new allocation and
never that of the entry's previous owner.

Requests of one channel that name the same bank, row and column reach the
scheduler in the order in which the slice produced them, and the scheduler
keeps that order among the requests in its queue (same-column dependencies).
The data side therefore passes an eviction or clean read, a fill write and a
write into a new row to the scheduler only after every channel-queue command
that the slice sent before it. A write hit in S3 can be followed by an eviction
of its way one cycle later, and without this rule the eviction read could reach
the scheduler ahead of the write and carry the old data to far memory.

Each such command carries a gate: the number of entries ahead of it in its
channel's queue, counted down as the queue's head leaves, and the merge slots
of its channel whose writes have not yet left, including those that the
counted entries take. The other channel of the slice shares no column with it,
so its queue and merge slots are not counted. The gate is
set from the queue when the command is first offered (the first read of a
victim, which the reads of that victim share, or a fill candidate) or, for a
row write, when it arrives, and the command may leave once its gate is empty.
Because every queue command leaves through the same in-order build stage and
output queue, the rule then holds at the scheduler's input, where the
assertion a_same_column_order checks it against the slice's own order.

The eviction engine reads a victim's dirty sectors back to back, so they
share one activate, and drains them to far memory in bursts of up to four
contiguous sectors.

The fill buffer has one read port. Demand responses are served first, and the
fill writes of the two channels take turns, so that a waiting fill write is
passed by at most one fill write of the other channel. Each channel's fill
write candidate waits in a register, and its slot is left out of the next
request vector while the register is full. The slot vector is loaded only
with a new candidate and is qualified by the register's valid flag, so the
channel's take, which comes late from its issue choice, never reaches the 64
slots.

Each of the two read-return lanes is an output register with a spare register
behind it. A lane takes a beat whenever its spare is empty, so the channel's
read data ready and the fill-buffer turn depend only on slice flops and never
on the router's choice in the same cycle. The lane adds no cycle while the
router takes every beat.

Each channel's choice among its command sources starts from flops. Whether
the read table has a free slot comes from a count of its busy and pending
slots, and the search over the 64 slots only supplies the slot number that a
host read carries. The kind of the channel queue's head entry (write, host
read or merge read) is held in flops, which take the entry behind the head
when it leaves, or the arriving entry when the queue is empty, so the
16-entry read of the queue supplies only the command's fields.

Several inputs pass a register before they reach wide state, to keep the
cycle at 450 MHz. None of them is on the read-hit path.

========================  ==========================================================
Input                     Registered step
========================  ==========================================================
admitted write data       written into the write buffer a cycle after admission
fast-path read slot       marked busy a cycle after the read is passed on, and held
                          out of the free search until then
eviction descriptor       enters the eviction queue a cycle after the effects stage
far read issue            slot fields written a cycle after the AR is chosen, with
                          the staged read, not the slot's old fields, in the write
                          ordering check
far read beat             ID held one-hot, demand response queued a cycle after its
                          last beat
eviction burst ready      checked a cycle before the far manager may take the burst
failed fill               tracker report and write-around held in output
                          registers, loaded only when empty
========================  ==========================================================

2.6 Channel scheduler
---------------------

Each channel scheduler keeps its own request queue and write data buffer, so a
write command never waits on the slice. It serves row hits first, reads ahead
of writes until the write watermark, and any request older than the age cap
first. Rows stay open until the idle timeout, unless the tracker holds them for
outstanding fills. Refresh is per bank under traffic and all-bank when the
channel is idle, with up to eight refreshes postponed per bank.

While the tracker holds any bank for an outstanding fill, an idle channel
refreshes per bank instead of all-bank, and the per-bank rotation passes over
every held bank, whether its row is open or closed. A held bank keeps its
refreshes owed until the postponement limit forces one. The hold is raised
when the miss is allocated, ahead of its far read, so the fill's write does
not wait tRFCab or tRFCpb behind a refresh that started before its data
(specification section 5.7). There are two exceptions, and each delays the
write by at most T_REF of specification section 10.2. The first is a forced
refresh of the held bank, which precharges the held row if it is open,
refreshes the bank and opens the row again, so it costs the precharge wait,
tRP, tRFCpb and tRCD. The second is a refresh issued before the hold was
raised, which ends less than tRFCab after the far read's address handshake.

A hold also keeps the channel out of self-refresh, and a hold that rises in
self-refresh makes the channel leave it. Otherwise a slow far read could let
an idle channel close the held row and enter self-refresh, and the fill's
write would wait tXS. Power-down is still entered, with the held row open.

An idle channel repays what its banks owe before it enters power-down while
every row is closed or a held row is open. With every row closed and no bank
held it sends REFAB, then REFPB to banks that owe more than the rest, and with
a bank held it sends REFPB to the others. The choice waits for the timings of
these refreshes, so PDE cannot slip in during the tRP of the last idle close.
With rows open and none of them held, an idle channel sends no refresh that
may still be postponed, and enters power-down after pd_idle cycles with the
rows open. Once in power-down, only a request or a forced refresh brings it
out.

When the hold ends, the bank repays its owed refreshes per bank. An idle
channel issues REFAB only while no bank owes less than zero, so after a REFAB
has taken the other banks to -1 it refreshes the formerly held bank once per
tRFCpb until it owes nothing. Under traffic the bank is refreshed whenever
it has no queued request.

Forced refreshes take the banks in rotation, with a pointer of their own, so
no forced bank waits while another repays several refreshes. This matters
after ref_postpone is lowered, when every bank may owe up to eight more than
the new limit allows. Each bank then takes one REFPB per tRFCpb, and the
channel one per cycle, so a bank lowered from 8 to 0 needs its eleven
refreshes within three intervals, which tREFI of at least 4 x tRFCpb + 256
gives with room for the wake-up and the precharges (specification section
11.5). Requests that arrive before the debts are back within the new limit
keep the old limit in their completion bound.

A request holds its row from the cycle in which the channel accepts it. If
its bank is the lowest one whose row is due to close for idleness, the idle
precharge of that cycle goes to the highest bank due instead, or is not sent
when no other bank is due, so the empty-queue path stays open for the
request's own bank. An unforced refresh also waits in that cycle, for any
request at an empty queue and otherwise for a request to a closed bank, which
counts in the queue's demand for activates only from the next cycle. The
request's bank arrives late from the input port, so these terms only gate the
last step of the pick, and the empty-queue path selects among bank conditions
formed ahead of it. The lowest and highest banks due are kept one-hot, and the
banks that PREA or an idle precharge would close are formed before the queue's
column, activate and conflict picks, which then only gate them on their way to
the bank timers.

An empty queue closes no row for idleness within 8 cycles of a wake hint.
Counted from the AR handshake as in section 2.7, the router's hint reaches
the channel in cycle 1, the hint of the admission in cycle 2 and an unloaded
read hit in cycle 5, in a DRAM-tag build too when the tag-cache line is
present. A row whose idle time runs out in power-down, or between the hint
and the request, is therefore still open for the read. The hint names no
bank, so every row is kept, and a stream of read hits that all take the
empty-queue path at most 8 cycles apart keeps the other idle rows open for as
long as it lasts.

The choice between reads and writes is made a cycle ahead, from the queue as
it will stand if no column command is issued in the current cycle. In the
cycle after a column command the choice is therefore one cycle old. No column
command can be issued in that cycle, because the column gap is at least two
cycles, so only the ACT and the conflict PRE of that cycle can follow the
older choice.

An ACT reaches the queue's row-hit flags one cycle after it is issued, and
the activated bank gets no conflict PRE in that cycle. With a tRCD of one
cycle, the first column command to the new row can therefore come one cycle
later than the timing allows, and with a tRAS of one cycle so can a conflict
PRE of that bank. After an ACT sent from the empty-queue path this holds for a
tRCD of up to two cycles. The default timings are not affected, and the
completion bound counts the late cycles by taking tRCD as at least three
cycles (C_ACT of specification section 10.2). Reading the activate into the
hit flags in the cycle of the pick would put a row compare behind the pick
of every command.

The read return buffers run on the channel clock and are not clock-gated. The
design-rule check of the elaboration holds a clock gate as a black box, so it
cannot tell a latched enable from one that changes with the clock edge, and
every register of the scheduler therefore stays on the one clock that it can
check. The buffers hold no data in power-down and self-refresh.

2.7 Read-hit latency
--------------------

An unloaded read hit to an open row returns its first beat 18 cycles after its
AR handshake at the default timings (tRL of 8), which is the target of 10
cycles plus tRL. The table below gives the cycle in which each step happens,
counted from the AR handshake. A hit to a closed bank sends an activate in
cycle 6 and its read tRCD later, so every later step moves by tRCD (25 cycles
at the default tRCD of 7), and a channel in power-down wakes on the router's
hint while the lookup is in the pipeline, so it costs nothing more. Rows stay
open through power-down, and none is closed for idleness between the hint and
the read (section 2.6).

=====  ======================  ================================================
Cycle  Unit                    Step
=====  ======================  ================================================
0      host port               AR handshake
1      host port, router       sector request admitted into the router's
                               output register (or queued if its queue is busy)
2      tag pipeline            S0 arbitration from the router's output
                               register and tag RAM read
3      tag pipeline            S1 compare
4      tag pipeline            S2 outcome, channel command of the read hit
5      slice data side         command to the channel scheduler (empty-queue
                               path)
6      channel scheduler       read command to the DRAM
14     DRAM                    first data beat (6 + tRL)
15     channel scheduler       read data to the slice
16     slice data side         SECDED-corrected beat on a read-return lane
17     router, host port       beat to the port, past the return buffer RAM
18     host port               first R beat
=====  ======================  ================================================

The channel scheduler registers its command, so a request taken in cycle 5
reaches the DRAM pins in cycle 6. A beat that arrives from the router as the
next beat of its burst, when no beat already in the return buffer is ready,
goes straight to the host port's output queue past the buffer RAM, so the RAM
is not read after its own write. The figures of the table are measured by the
lat_open_row_hit and lat_closed_bank_hit tests (make test).

The RAM read in S0 and the read hit's command from S2 each save one cycle
against a registered RAM address and a command from S3. Together they pay for
the added effects stage and for the router's output register.

3. Interfaces between units
===========================

The structures named below are defined in ``bdz_pkg.sv``.

========================  ==========================  =================================
From                      To                          Content
========================  ==========================  =================================
host port                 router                      ``sreq_t`` with sector data and
                                                      strobes, valid against a queue
                                                      credit
router                    host port                   a queue credit per slice, up to
                                                      two ``rbeat_t`` per cycle,
                                                      ``wdone_t`` per slice
router                    slice                       ``lreq_t`` and write data,
                                                      valid/ready
slice                     router                      credits, two ``rbeat_t`` lanes,
                                                      ``wdone_t``, hazard release mask,
                                                      prefetch probe
slice control             slice data                  ``chq_t``, ``farq_t`` (demand and
                                                      prefetch lanes), ``rowwr_t``,
                                                      ``evict_t``, ``errrsp_t``, row
                                                      ready per tracker entry
slice data                slice control               ``mt_done_t`` (two lanes),
                                                      eviction read-out and write-back
                                                      done, credits
slice data                channel scheduler           ``creq_t`` with data and check
                                                      bits, valid/ready
channel scheduler         slice data                  ``crsp_t`` per beat, valid/ready
channel scheduler         router                      hazard release at write issue
maintenance               slice control               ``maint_req_t``, valid/ready,
                                                      enabled ways
registers                 all units                   ``chan_cfg_t``, ``slice_cfg_t``,
                                                      commands and injection pulses
========================  ==========================  =================================

4. Tags in DRAM
===============

4.1 Builds
----------

A build whose NUM_SETS is larger than TAG_CACHE_SETS holds its tags in the
stacked DRAM, and the tag RAMs of each slice become a direct-mapped cache of
them with TAG_CACHE_SETS lines. Every piece of logic named in this section is
placed under a generate condition on the package function that tells the two
kinds of build apart, so a build with NUM_SETS at most TAG_CACHE_SETS is the
released design. The three shipped builds, the address map with S = 18, the
reserved sets, the home function and the tag block layout are defined in the
specification (sections 1.1 and 4), and the placement functions are in
``bdz_pkg.sv``.

The tag RAMs and the pseudo-LRU array are addressed by the line
(set[LINE_W-1:0]), and each entry stores {line tag, tag} in the field that
holds the tag in the released build. The field is 32 - LINE_W bits wide in
every build, so the RAM words keep their width, and the S1 compare of the
stored field against {set[S-1:LINE_W], tag} is the superblock compare. Inside
the tag pipeline the line takes the place of the set for the RAM address,
the update buffer and forwarding, while the full set travels with the lookup
for ownership, placement and the data side.

4.2 Line state and line outcome
-------------------------------

A module in the tag cache (``bdz_tag_line`` under ``bdz_tag_cache``, beside
the pseudo-LRU array of ``bdz_tag_pipe``) holds the state of each line: valid, dirty, next, and the line tag of the set that the line
holds (S - LINE_W bits) with a parity bit. It is read in S1 at the line of
the lookup in the stage register and written from S3. S2 takes the S3 write
of its own cycle and the write of the cycle before (a register) over the word
read, as S1 does for the pseudo-LRU word (section 2.3.3). The array is read a
stage later than the way RAMs because the set that S0 chooses arrives late in
the cycle, and the address pins of the array's macros would add to its load.
Its write port (``i_wr_valid``,
``i_wr_line``, ``i_wr_state`` of type ``line_state_t``) is the one that the
testbench mirrors. Every S3 tag write other than an install sets dirty. A
pseudo-LRU change alone does not.

S2 compares the line tag of the line state with set[S-1:LINE_W] and decides
the line outcome. The line holds the set of the lookup when it is
valid and the line tags are equal. The copies of the line tag in the entries
are used only when the parity of the line state's copy fails, and then the
copy of an entry that checks clean is taken. A way is invalidated for a
double error only by a lookup of the set that the line holds, so a double
error is never charged to another set, and the entry written back for it
carries the known line tag. In a reserved set (specification, section 4) way
3 is removed from the enabled ways of the lookup and from allocation, as if a
way mask cleared it.

The outcome table of S2 gains three rows, checked ahead of every other row,
the double-error invalidation of the released design included.

==========================  ====================================================
Case                        Action
==========================  ====================================================
line owned, lookup is not   join the owner's list (any set, hit or not)
a replay or fix-up
line not holding the set,   take a free line entry as owner and join its list
no owner                    first, or be parked if none is free
replay of a line entry's    performed as usual when the line now holds its set,
waiter                      otherwise put back with its own node behind the
                            pass, ahead of the lookups that joined during it
==========================  ====================================================

A replay or fix-up of a data entry always finds its line holding its set,
because a line fill waits for every owner of the set that the line holds
(section 4.3). An assertion checks this.

The read hit that sends its channel command from S2 (section 2.3.2) also
needs its line valid, holding its set and without an owner. The line-owner
answer is registered from the S1 query like the superblock owner flag. Whether
the line holds the set is compared in S2, on the line-state word read in S1
with the writes of the two cycles before forwarded, so in a DRAM-tag build the
short path also carries the RAM's output through that forwarding and the
line-tag compare.

4.3 Line owners in the miss tracker
-----------------------------------

The last four tracker entries (ids MT_ENTRIES - 4 to MT_ENTRIES - 1) are kept
for line owners in a DRAM-tag build, and data misses allocate only from the
others. A line entry owns one line and records the set it fills (the target),
the set the line held (the old set, if the line was valid), the dirty bit of
the line, and whether its first waiter is a maintenance lookup. The dirty bit
starts from the line state seen by the allocating lookup and is set by every
S3 tag write of the line while the entry owns it, because the lookups of the
old set's owners still write the line during WAIT_OLD. It answers
the S1 query by line in the same way as the superblock query, with the state
that the S3 updates of the cycle leave. A line entry moves through the states
below.

=========  =====================================================================
State      Work
=========  =====================================================================
WAIT_OLD   waits until no data entry owns a superblock, set or way of the old
           set; the compare of every data entry's set against the old set is
           registered, and an entry allocated in the same cycle is counted
READ       a dirty line requests one S0 read slot of the tag pipeline
FETCH      the data side writes the old block back (dirty line) and reads the
           target block
INSTALL    the block is at the tag pipeline, waiting for its install slot
PASS       the waiters present at the install replay in arrival order
=========  =====================================================================

A clean or invalid line goes from WAIT_OLD straight to FETCH, and the tracker
then sends the fetch to the data side itself. While a line entry waits, the
lookups that belong to owners of the old set (their fix-ups and the replays of
their waiters) are performed on the line, and every other lookup of the line
joins the entry's list. The lists of the old set's owners therefore only
shrink, and a line fill waits only on entries that never wait on a line fill,
so the wait cannot close a cycle.

At the install the tracker records the tail node of the entry's list as the
end of the pass. A waiter of the installed set is performed, and a waiter of
another set is put back in its S3 (pop and join to one entry in one cycle).
It keeps its wait store node, which is unlinked from the head and linked in
again behind the pass end, or behind the waiter of the pass put back last,
and not at the tail. The put-back takes no free node, so S2 does not check
for one and a full wait store cannot stop a pass. New lookups
of the line join at the tail, so the waiters of the pass stay ahead of every
lookup that arrived during it, and each set keeps its arrival order. When
the pass-end node is popped, the entry is released if its list is empty.
Otherwise its next replay finds the line holding another set and re-arms the
entry as the owner of the line for that set, with the installed set as the
old set. Two sets that share a line therefore switch once per pass, and a
lookup waits at most for one fill per set that stands ahead of it in the list
(specification, section 10).

The next-line fetch is issued by ``bdz_line_next``. A line allocation by a host
lookup of superblock SB, and the first host lookup of SB that finds its line
with next set, give the next superblock of a unit-stride stream in the slice
and its set. A stream that uses the fetched lines therefore keeps fetching
one line ahead, and its lookups do not wait for line fills. A probe of that set enters S0 below every other source,
and is dropped if it is not taken within 64 cycles or a probe is already
waiting. Its S2 takes a line entry with no waiter, marked next, when the line
neither holds the set nor has an owner and at least two line entries are free.
An accuracy counter counts a use when a host lookup finds its line holding its
set with next set, which clears next, and a waste when a line with next set is
replaced. The throttle follows the rule of the sector prefetcher
(specification, section 5.11), so a throttled stream still fetches every
16th candidate and can reopen it.

4.4 Tag block transfers
-----------------------

The data side has one 64-byte block buffer per line entry and, beside each
channel queue of the slice, a register that holds one block command. The
register is the place reserved for block commands. Ordinary commands are
limited to the 16 places of the queue by the router's credits, so a block
command never waits for a place that the fill's own waiters hold. The
channel's issue choice takes the register like a queue entry in slice order,
and the register takes the next block command one cycle after it empties. A
block command is a sector WR or RD at the home of a set, with near-data SECDED
as for any sector, and it passes the same-column gate of section 2.5, so a
write-back and a later read of one block reach the scheduler in order. A
fetch of a dirty line arrives from the tag pipeline with the old block, the
old home and the new home, and its RD is queued once the WR data has left the
block buffer. A fetch of a clean line arrives from the tracker with the new
home only. The corrected block, a mask of its uncorrectable words and a flag
for a corrected word return to the tag pipeline on a valid/ready port with the
entry id.

The read slot is a lookup of kind line read, ranked in S0 with the install,
above replays. S0 reads every way RAM and the pseudo-LRU word of the line, S1
and S2 apply the forwarding of every lookup (update buffer, S3 writes), and S3
sends the block to the data side. An entry with a double error, a gated way
and way 3 of a reserved set are written back as invalid entries carrying the
line tag of the line state. Only when the line state's parity fails and no
entry checks clean is the line dropped (no write-back), and the error lane
reports a line lost with the line index. The fetch goes ahead in either case.

The install is a slot of its own in S0, above replays. It writes every way RAM
that is powered at the line in that cycle, so no lookup reads the RAMs in it,
and in its S3 it writes the pseudo-LRU word and the line state (valid, dirty
when a word was corrected, next for a next-line fetch) through the usual
path. Every update-buffer entry of the line, and a drain staged for it, is
dropped in the install cycle, because the line held in it belongs to the old
set and was written back by the read slot. Lookups of the line in S1 to S3 at
that time have been answered as waiters of the line entry, so none of them uses
the RAM words from before the install, and the tracker offers the first replay
of the pass only after the install's S3. An entry whose word was reported
uncorrectable is written with its check bits inverted in two fixed positions,
so it decodes as a double error at its first lookup and is handled as case E2.
Gated ways are neither read by the read slot nor written by the install. The
ways that a grow is adding are written by the install from the grow's start,
so a set filled again after its grow lookup keeps its initialization.

4.5 Initialization, maintenance and way power
---------------------------------------------

After the DRAM initialization each slice writes an invalid block into every
home of its two channels (``bdz_home_init``, one walker per channel). Each
walker goes through its tag rows bank by bank, so the activate of the next row
overlaps the writes of the current one, and issues the 32 WRs of a row
through the channel queue back to back. The slice reports initialization done
once the tag RAM initialization has finished and the slice has counted the
write beats of all its homes on the DRAM buses of both channels. A timing
written as soon as MAINT_STATUS.init clears therefore applies to no home write.

Maintenance walks cover all NUM_SETS sets. A walk lookup that misses its line
fills it like a host lookup. The read slot, the install slot and the replays
of a line entry whose first waiter is a maintenance lookup are served only in
maintenance turns, as owed drains are (section 2.3.5), so maintenance and its
fills keep to one lookup slot in eight. A turn owed to one of them is taken
even while the retry queue is not empty. Otherwise four maintenance fills
could hold every line entry while a host lookup, parked for want of a line
entry, keeps the retry queue busy and no turn is ever taken. A walk lookup
short of a line entry waits in the maintenance park (section 2.3.5). Host read
slots and installs take ordinary S0 slots and are counted in T_SLOT of the
specification.

The home of a set lies in the other channel of the slice, which an idle
slice may have put in power-down. The S3 of a line allocation therefore
raises the power-down exit hint of the home channel, as the router does for
the channel of a request, so the exit overlaps the wait for the old set.

4.6 Interfaces added
--------------------

The interfaces below are added in a DRAM-tag build and tied off in the others.

========================  ==========================  =================================
From                      To                          Content
========================  ==========================  =================================
tag pipeline              tracker                     line of the S1 query; S3 line
                                                      allocation and re-arm (id, line,
                                                      target and old set, dirty,
                                                      maintenance, next); pop and join
                                                      of one entry in one cycle; read
                                                      slot done; install done
tracker                   tag pipeline                line owner answer and state, free
                                                      line entry, read-slot request,
                                                      maintenance flag of installs
tracker                   slice data                  fetch of a clean line (id, home)
tag pipeline              slice data                  fetch of a dirty line (id, old
                                                      block, old and new home)
slice data                tag pipeline                returned block (id, block,
                                                      uncorrectable word mask,
                                                      corrected flag), valid/ready
tag pipeline              line next-fetch unit        line allocations of host lookups,
                                                      next-bit uses and wastes
line next-fetch unit      tag pipeline                probe set, valid/ready
channel scheduler         slice data                  write beat on the DRAM bus, for
                                                      the end of initialization
maintenance unit          tag pipeline                ways written by installs, which
                                                      include those a grow is adding
========================  ==========================  =================================

4.7 Line-fill schedule
----------------------

A read whose set's block is not in the tag cache waits for a line fill and is
then replayed as a hit. The table below gives the cycle in which each step of
an unloaded fill happens, counted from the AR handshake, at the default
timings (tRCD of 7 and tRL of 8). The line is clean or invalid, no tracker
entry owns its old set, and the home bank and the data bank are closed in
idle, powered-up channels. Each cycle is read from the registers that the
step passes in the RTL, as for the read hit of section 2.7, and the first R
beat comes in cycle 61.

=====  ======================  ================================================
Cycle  Unit                    Step
=====  ======================  ================================================
0      host port               AR handshake
1      host port, router       sector request in the router's output register
2      tag pipeline            S0, tag RAM read
3      tag pipeline            S1, line state read and line-owner query
4      tag pipeline            S2, line tag compare, line miss with no owner
                               and a free line entry
5      tag pipeline, tracker   S3, line entry allocated with the read as its
                               first waiter, old-set compare registered
6      tracker                 WAIT_OLD left, fetch of the clean line
                               registered
7      slice data side         fetch at the block buffers
8      slice data side         RD placed in the home channel's block register
9      slice data side         RD taken by the channel's issue choice
10     slice data side         RD to the channel scheduler, past the empty
                               output queue
11     channel scheduler       ACT of the home row
18     channel scheduler       RD (11 + tRCD)
26     DRAM                    block beat 0 (18 + tRL), beat 1 in cycle 27
28     slice data side         corrected beat 0 in the block buffer, beat 1 in
                               cycle 29
30     slice data side         return register loaded
31     tag pipeline            corrected block at the tag pipeline, install S0
                               writes every way RAM
34     tag pipeline, tracker   install S3, line state and pseudo-LRU word
                               written, install reported
35     tracker                 entry in PASS, replay run started
36     tracker                 head waiter read from the wait store
37     tag pipeline            first replay S0
39     tag pipeline            S2, read hit on the installed line
40     tag pipeline            S3, channel command of the read
41     slice data side         command to the data channel's scheduler
42     channel scheduler       ACT of the data row
49     channel scheduler       RD (42 + tRCD)
57     DRAM                    first data beat (49 + tRL)
61     host port               first R beat, four cycles after the beat as
                               for a read hit
=====  ======================  ================================================

The read's command leaves from S3, because a replay never takes the short
path of section 2.3.2. The tracker moves the entry to PASS on the install
report, starts the run from that state and reads the head waiter before it
offers the replay, so the first replay enters S0 three cycles after the
install's S3.

A dirty line adds a read slot and a write-back WR. The tracker offers the read
slot in cycle 7 instead of sending the fetch, and the steps below replace
cycles 7 to 18 of the table when the old and the new home lie in different
channels.

=====  ======================  ================================================
Cycle  Unit                    Step
=====  ======================  ================================================
7      tag pipeline            read slot S0, way RAMs and pseudo-LRU word of
                               the line read
10     tag pipeline            S3, old block with the old and new homes to the
                               block buffers
11     slice data side         WR placed in the old home channel's block
                               register
12     slice data side         WR taken by the issue choice, old block read
13     slice data side         WR with check bits in the output queue, RD
                               placed in the new home channel's block register
14     slice data side         WR to its channel scheduler, RD taken by the
                               issue choice
15     slice data side         RD to its channel scheduler
15     channel scheduler       ACT of the old home row, WR in cycle 22
16     channel scheduler       ACT of the new home row
23     channel scheduler       RD (16 + tRCD)
=====  ======================  ================================================

Every later step then comes five cycles after its place in the clean
schedule, and the first R beat comes in cycle 66. When both homes lie in one
channel, the RD cannot take the scheduler's empty-queue path, because the WR
and its activate are ahead of it, and the cycles of its ACT and RD depend on
the read-first choice, tRRD and the write-to-read turnaround. They were not
derived from the RTL.

Both schedules assume a powered-up home channel. The RTL does not yet raise
the power-down exit hint of section 4.5 from the line allocation, so a home
channel in power-down issues PDX only when the block command reaches it, and
its ACT and every later step come at least tXP (4 cycles) later. The exact
delay was not derived.

K_F of the specification (section 10.6), the fixed cycles of a fill's own
pipeline, is read from the dirty-line schedule, which is the longer one. The
waits for lookup slots and the time from a channel request to its column
command are left out, because T_SLOT and T_CH bound them. The segments are
listed below, with their cycles in the dirty-line schedule.

==================================================  ===========  ======
Segment                                             Cycles       Length
==================================================  ===========  ======
old set without owner to read-slot offer            5 to 7       2
read slot S0 to WR request at the scheduler         7 to 14      7
WR request to RD request                            14 to 15     1
first RD beat to install offer                      31 to 36     5
install S0 to first replay offer                    36 to 42     6
K_F                                                              21
==================================================  ===========  ======

The RD is requested one cycle after the WR and never waits for the WR's
column command, so T_FILL, which adds one T_CH for each of them, is
conservative. A clean line takes five cycles from an old set without owner to
the RD request, against ten for a dirty line and its read slot.

The test dt4g_fetched_block_hit checks the clean schedule against the target
of the specification (section 15), a first R beat within 60 cycles of the AR
handshake. The schedule gives 61 cycles, one more than the target. The test
has not been run.
