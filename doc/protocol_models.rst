.. =============================================================================
.. protocol_models.rst : Murphi models of the slice protocol
.. =============================================================================

===============
Protocol Models
===============

1. Models
=========

The ordering and ownership rules of a slice are model-checked with two Murphi
models in dv/model. The message model follows requests, tracker entries and
far-memory transfers as messages and treats each tag lookup as one step. The
pipeline model runs the tag pipeline of one slice cycle by cycle with its
tables, and with only the stalls and bypasses that the design states. Both
are checked with Rumur by ``make model``, which runs outside CI.

Each model holds one switch per rule or bypass that it checks. Every switch is
true in the shipped files. A switch set false removes its rule, and section 6
gives the failure that the checker then reports.

The two models are listed below.

========  ===================  ==================================================
Model     File                 Scope
========  ===================  ==================================================
Message   dv/model/bdz_msg.m   One slice at message level: host requests, router
                               admission and hazard table, lookup outcomes,
                               tracker ownership and wait lists, replay, victim
                               read-out and write-back, fills and prefetch,
                               write-around, far reads and writes, clean and
                               clean-invalidate, uncorrectable tag error.
Pipeline  dv/model/bdz_pipe.m  Tag pipeline of one slice, cycle by cycle:
                               arbitration with the RAM read, compare, outcome
                               and effects stages, update buffer, pseudo-LRU
                               array, tracker allocation and completion,
                               wait-list replay, retry queue, maintenance turn
                               and the buffer's count of maintenance entries.
========  ===================  ==================================================

2. Message Model
================

2.1 Contents
------------

The model holds one slice with one set. Two ports issue requests into
per-port router queues. The router admits a port-queue head when no admitted
write to its sector still holds a hazard entry and no older head waits for
the same sector. Admission and the first lookup are one step. Replays go ahead
of new admissions, and a lookup that needs more tracker entries than are free
waits at its port head, which stands in for the retry queue.

A lookup has the outcomes of the specification: read hit, fill of an absent
sector, masked write, read-merge-write, direct write of an absent sector,
fill and merge of a partial write, allocation with victim capture, bypass read
and write-around. A request that meets an owned superblock joins the owner's
wait list, except a read of an absent sector of a superblock that a fill entry
owns, which joins the fill. Each demand fill may prefetch the other sector.

The channel keeps one queue per column and serves the columns in any order.
Far memory serves outstanding reads and writes in any order. The eviction
engine queues each read-out as a step of its own, so a row write can be
queued ahead of it.

The clean command can arrive at any point. It records the occupied hazard
entries, the outstanding far writes and the victim entries, walks the way
once the recorded hazard entries are released, and completes when its own
write-backs and the writes it waits for are acknowledged. An uncorrectable
tag error can strike a valid way at any point, and the next lookup of the set
handles it.

Every message names the state it expects at its receiver, and a message that
the receiver does not expect is an error. The checks cover fill data for an
entry or sector that is not fetching, read-out or merge data for an entry
that is not reading, a write-back response for a sector that is not being
written back, a hazard release for a write that holds no entry, and read data
for a request that is not waiting for it.

2.2 Sizes
---------

The model is checked at the sizes below.

================  =============================================================
Item              Size
================  =============================================================
Ports             2, requests alternate between them
Sets and ways     1 set of 1 way
Superblocks       2, both mapping to the set
Sectors           2 per superblock
Operations        3 per run, shared by host requests, the clean command and the
                  tag error
Tracker entries   2
Channel queues    4 commands per column
Far transfers     5 reads and 5 writes outstanding
Data              far memory starts at 0, dirty data at 1, and each write
                  carries a value of its own
Start states      empty set, or superblock 0 with each sector absent, clean or
                  dirty
================  =============================================================

2.3 Rules
---------

The switches of the message model are listed below.

=====================  ========================================================
Switch                 Rule
=====================  ========================================================
NEW_ROW_WAITS_READOUT  DR-01. Every write into a newly allocated row waits
                       until the read data of the victim's dirty sectors has
                       returned.
RMW_OWNS_SUPERBLOCK    DR-02. A read-merge-write takes a tracker entry that
                       owns the superblock until its merged write is queued.
HAZARD_AGE_ORDER       DR-04. Among the port-queue heads for one sector, the
                       oldest is admitted first.
CLEAN_WAITS_SNAPSHOT   The walk starts when the hazard entries occupied at the
                       command have been released.
CLEAN_WAITS_FAR_ACK    DR-07. Completion waits for the far writes and victim
                       entries outstanding at the command.
CLEAN_WAITS_EVICTIONS  Completion also waits for every eviction still in
                       progress when the walk ends (case M5).
FAR_WRITE_HOLD         A far write waits while an earlier far read of its
                       sector is queued or outstanding.
PREFETCH_SKIPS_HAZARD  A prefetch candidate that matches the hazard table is
                       dropped.
=====================  ========================================================

3. Pipeline Model
=================

3.1 Contents
------------

The model runs the tag pipeline of one slice with one set of two ways. One
clock rule advances all stages at once. Arrivals, tracker entries becoming
ready and the release of written data happen between clocks at any time.
Arbitration takes tracker completions first, then wait-list replays, then the
retry queue, then the oldest eligible port request. A port request is taken
only while the tracker has a free entry and the retry queue is empty, and an
admitted write holds its superblock against later requests until it is
released.

The stages are those of the architecture (section 2.3): S0 chooses a lookup
and reads the tag RAM and the pseudo-LRU array as they were before the writes
of the same cycle, S1 compares, S2 decides and registers the outcome, and S3
applies it. S1 builds its view from the tag write of S3 in the same cycle, the
update buffer and the RAM word, and for the pseudo-LRU state from the write of
S3, the write of the previous cycle and the RAM word. S2 takes the tag and
pseudo-LRU writes of S3 in the same cycle over the view that S1 registered,
and the tracker with the allocations and releases of S3. Every tag change goes
through the update buffer, which coalesces by way. The oldest entry drains in
a cycle in which S0 takes no lookup, from the second cycle after it was
written, because its address is registered a cycle ahead. A write that merges
into the head in its drain cycle keeps the head for a later drain.
Arbitration stops only while the buffer is full. The design also forces a
drain when an entry has waited 63 cycles, which only adds drain cycles, so the
model leaves it out.

A tracker completion passes through the pipeline like a lookup, sets the
present bit of a fill and marks the entry done. A done entry keeps its
superblock while its waiters replay in order from the head of its list. A
replay acts as if its own owner had released the superblock, re-arms that
owner when it needs one for the same superblock, and is cancelled when it no
longer heads the list as S2 sees it after the pop that S3 makes in the same
cycle. A new lookup whose superblock matches the retry queue, or the lookup
that S3 is parking there, joins the queue. The retry head is re-issued one at
a time and leaves the queue only when it passes.

A clean or clean-invalidate walk can start at any point of a run and looks up
the two ways of the set in order. It takes every slot that no completion,
replay, retry or host lookup takes, and it has a turn on the last cycle of
each period of MAINT_SHARE cycles on a free-running count, unless it has
already had a slot in that period. A turn closes admission. A turn that
meets a closed S0, a completion, a replay or a retry stays pending until the
next cycle in which S0 is open and takes none of them. Up to two turns are
pending at a time, and while two are pending and none is served the count
stops, as in the design. The count may stand at any phase when the walk
starts. While a walk runs, host lookups of other sets may take
every slot that the port requests leave, so maintenance meets unbounded host
traffic. They pass the stages without effect on the set.

A maintenance lookup of a way waits in the list of the entry that owns the
way or its superblock. Otherwise a dirty way takes a clean entry, which owns
the superblock and the way until its write-back is acknowledged, and has its
dirty bit cleared, or the way invalidated for a clean-invalidate. A clean way
is invalidated by a clean-invalidate and left alone by a clean. Maintenance
lookups change no pseudo-LRU state, and a lookup short of an entry is parked
in the retry queue. The update buffer counts the entries that maintenance
writes take. While the count is not zero and the head can drain, a
maintenance slot is left empty for the drain, and the count drops by one
only if the head leaves the buffer in that drain. The count is held at or
below the number of entries in the buffer.

3.2 Sizes
---------

The model is checked at the sizes below.

================  =============================================================
Item              Size
================  =============================================================
Ports             2
Sets and ways     1 set of 2 ways
Superblocks       3, all mapping to the set
Sectors           1 per superblock
Operations        4 per run, shared by host requests and the walk's lookups
Maintenance       at most one walk per run, clean or clean-invalidate, one
                  lookup per way, so a run with a walk has two host requests
Turn period       3 cycles (MAINT_SHARE, eight in the design)
Pending turns     2 (MAINT_PEND, as in the design)
Tracker entries   2
Retry queue       2 lookups
Update buffer     2 entries, no forced drain (eight entries in the design)
================  =============================================================

A period of three cycles is the smallest at which the walk's second lookup,
in a turn that is not delayed, can find the entry of its first lookup ready
to drain, because an entry drains from the second cycle after the effects
stage writes it.

Superblocks and ports are scalarsets, so Rumur's symmetry reduction checks
one state of each group that differs only in their names. Ways and tracker
entries are not, because the victim and free-entry choices take the lowest
number.

3.3 Bypasses and Rules
----------------------

The switches of the pipeline model are listed below.

=====================  ========================================================
Switch                 Bypass or rule
=====================  ========================================================
FWD_UPDATE_BUFFER      Update-buffer entries of the set are forwarded to S1.
FWD_S1_ACTION_TAG      The tag write of S3 is forwarded to S1.
FWD_ACTION_TAG         The tag write of S3 is forwarded to S2.
FWD_S1_ACTION_PLRU     The pseudo-LRU write of S3 is forwarded to S1.
FWD_ACTION_PLRU        The pseudo-LRU write of S3 is forwarded to S2.
DRAIN_KEEPS_MERGED     A write that merges into the head in its drain cycle
                       keeps the head for a later drain.
REPLAY_HEAD_AT_S2      A replay passes only if it heads its list after the S3
                       pop of the same cycle, and is cancelled otherwise.
FWD_TRACKER_ALLOC      Tracker allocations by the action stage are forwarded to
                       the compare stage.
FWD_TRACKER_RELEASE    Tracker releases by the action stage are forwarded to
                       the compare stage.
FWD_PLRU_PREVIOUS      The pseudo-LRU write of the previous cycle is held in a
                       register and forwarded to S1.
RETRY_JOIN             DR-03. A new lookup whose superblock matches a
                       retry-queue entry joins the queue behind it.
FWD_RETRY_PUSH         The lookup that the action stage parks in the retry
                       queue counts as a match.
RETRY_HEAD_STAYS       The retry head stays queued while it is re-issued and
                       leaves only when it passes.
OWNER_HOLDS_REPLAYS    A done entry keeps its superblock until the replay of
                       its last waiter has passed.
MAINT_TURN_PENDING     DR-29. A turn that cannot be served stays pending until
                       the next open cycle without a completion, replay or
                       retry.
MAINT_COUNT_STOPS      DR-27. The turn count stops while two turns are pending
                       and none is served.
OWED_DRAIN_ON_POP      DR-27. A drain in a maintenance slot lowers the count of
                       owed drains only when the head leaves the buffer.
=====================  ========================================================

4. Properties
=============

The properties below are checked in every reachable state, or at the event
that the check names.

==============================  ========  =======================================
Property                        Model     Check
==============================  ========  =======================================
One tag entry per superblock    pipeline  Invariant on the tags as applied in
                                          lookup order. The message model has one
                                          way.
One owner per superblock        both      Invariant on the tracker entries.
One owner per way               both      Invariant on the entries that own a
                                          way.
Owned way holds its superblock  pipeline  Invariant on fill entries that are
                                          not done and the applied tags (D15).
                                          A clean entry's way holds its
                                          superblock clean or is invalid.
Written data kept               pipeline  Invariant. A superblock whose last
                                          write went into the cache is dirty
                                          in the applied tags or in a fill
                                          entry, until a victim or clean entry
                                          takes its write-back.
One write per sector            message   Invariant on the hazard entries.
Read data                       message   A read returns the last write admitted
                                          before it. After a write dropped for a
                                          tag error, the data before that write
                                          is also accepted, and after a tag error
                                          has lost a sector, any data is.
Memory image                    message   In every quiet state a present clean
                                          sector equals far memory, and the near
                                          copy of a present sector, else the far
                                          copy, equals the last write.
Clean guarantee                 message   At completion, far memory holds for
                                          each sector the last write whose B was
                                          sent before the command, or a later
                                          one.
Write-back once                 message   A capture marks each dirty sector owed.
                                          Each write-back must clear an owed
                                          mark, and an entry finishes only with
                                          its marks cleared.
Far read and write apart        message   No far read is issued over an
                                          outstanding far write of its sector,
                                          and no far write completes over an
                                          earlier far read.
Age order                       message   No write is admitted ahead of an older
                                          request to its sector that waits at a
                                          port head.
Superblock order                pipeline  A request takes effect only after every
                                          older admitted request to its
                                          superblock.
Fill over a write               pipeline  No fill is issued while a newer write
                                          to its sector has gone around the cache
                                          unacknowledged.
Compare view                    pipeline  The view of tags and pseudo-LRU equals
                                          the state as if every lookup ahead had
                                          taken effect.
Update buffer                   pipeline  Tag RAM and update buffer together hold
                                          the applied tags, and the buffer never
                                          overflows.
Replay and retry                pipeline  A replay or retry that passes heads its
                                          list or queue, no lookup joins a
                                          released entry, and the retry queue
                                          never overflows.
Deadlock                        message   Stuck-state check. An idle rule is
                                          enabled only when all work is done and
                                          the budget is spent.
Progress                        pipeline  Liveness: from every reachable state, a
                                          state with no request or maintenance
                                          lookup in flight can be reached.
Maintenance share               pipeline  Maintenance, with the drains left to
                                          it, takes a slot from an admissible
                                          port request or other-set lookup only
                                          against a period of the turn count
                                          that has ended since its earlier such
                                          slots, with at most two periods held.
                                          The count stops only in a cycle that
                                          no host lookup takes.
Turns kept                      pipeline  No turn falls due while two are
                                          pending and none is served.
Owed drains                     pipeline  The count of owed drains drops in a
                                          maintenance slot only when the head
                                          leaves the buffer. This check restates
                                          the rule, and it shows with the switch
                                          set false that the case is reached.
Maintenance turn                pipeline  While the walk offers a lookup, it
                                          gets a slot within 2 x MAINT_SHARE - 2
                                          host lookups, counting only cycles in
                                          which S0 is open and takes no
                                          completion, replay or retry.
==============================  ========  =======================================

The message model has no cycle in its state graph, because every transition
moves a request, an entry, a transfer or the clean forward. A state without
progress is therefore a stuck state, which Rumur reports. The pipeline model
clocks for ever, so its progress is checked as liveness.

5. Results
==========

The results below come from ``make model``, which runs
``dv/model/run_models.sh build/model``. Each check is translated by Rumur
for one thread, compiled with ``cc -O2 -mcx16`` and run under a limit of
five minutes of processor time, so that other jobs on the machine stretch a
check without ending it. The checks run in parallel, up to JOBS at a time
(the number of processors by default). make model fails when a check reports
an error, does not finish its search, passes the limit or runs for an hour.

The whole search of the message model needs almost twice the limit, so it is
split into parts. Each part is a copy of the model in which four constants
are set. START_FIRST and START_LAST select a range of the start states, and
FIRST_OP_FIRST and FIRST_OP_LAST a range of classes of the first operation
of a run. Only the first operation is restricted, so every state of the
whole search is reached in the part that holds its start state and the class
of the first operation on a path to it. The parts together hold every start
with every class, so their union is the whole search. Each part must allow a
host request or the clean command, because a run from the empty set cannot
begin with a tag error.

The start states are numbered as below.

=====  ================================================
Start  Set
=====  ================================================
0      empty
1      superblock 0 with both sectors absent
2, 4   superblock 0, one sector clean and one absent
3, 7   superblock 0, one sector dirty and one absent
5      superblock 0 with both sectors clean
6, 8   superblock 0, one sector dirty and one clean
9      superblock 0 with both sectors dirty
=====  ================================================

The classes of the first operation are numbered as below.

=====  ================================================
Class  First operation
=====  ================================================
0      read of superblock 0
1      read of superblock 1
2      write of superblock 0
3      write of superblock 1
4      clean or clean-invalidate command
5      uncorrectable tag error
=====  ================================================

Start 9 alone has 7,071,639 states and took 358 s in one run, so it is
split by class as well. Starts 4, 7 and 8 give the same state as starts 2, 3 and 6,
because mirrored sectors are folded onto one. Starts 7 and 8 are searched
again in parts of their own, which costs about 270 s of processor time but
keeps each part one range. Parts with different starts or classes also reach
many of the same states, so the sum of the parts' states is about twice the
count of the whole search.

The figures of one run of make model are given below, with the sum of the
message model's parts and the whole message model searched once, without the
limit, before the split.

===============  ===============================  ==========  ===========  =========
Check            Covers                           States      Rules fired  Processor
===============  ===============================  ==========  ===========  =========
bdz_msg.0-0.0-5  start 0, every class             1,532,321   5,695,558    63 s
bdz_msg.1-2.0-5  starts 1 and 2, every class      1,497,973   5,625,276    63 s
bdz_msg.3-3.0-5  start 3, every class             2,978,779   11,865,469   133 s
bdz_msg.4-5.0-5  starts 4 and 5, every class      1,136,490   4,144,472    49 s
bdz_msg.6-6.0-5  start 6, every class             2,956,459   11,787,797   131 s
bdz_msg.7-7.0-5  start 7, every class             2,978,779   11,865,469   133 s
bdz_msg.8-8.0-5  start 8, every class             2,956,459   11,787,797   135 s
bdz_msg.9-9.0-1  start 9, reads                   2,835,705   12,958,347   141 s
bdz_msg.9-9.2-2  start 9, writes of superblock 0  1,286,840   5,342,540    59 s
bdz_msg.9-9.3-3  start 9, writes of superblock 1  2,974,586   12,942,532   146 s
bdz_msg.9-9.4-5  start 9, clean and tag error     735,766     2,958,413    32 s
bdz_msg, parts   every start and class            23,870,157  96,973,670   1,085 s
bdz_msg, whole   every start and class            11,594,571  48,948,821   557 s
bdz_pipe         the whole model                  815,424     2,131,630    46 s
===============  ===============================  ==========  ===========  =========

Every check reported no error, and the pipeline model's liveness check
passed. make model was run with JOBS=3 while the machine carried a load
average of 7 to 20 on eight cores, and took 555 s of wall time, translation
and compilation included. An earlier run under heavier load took 694 s, with
each check taking up to 2.5 times its processor time in wall time.
Translation and compilation took 20 s to 70 s per check. With the default
JOBS on an idle machine of eight processors the twelve checks run eight at a
time, which was not tried. The whole message model was checked on one thread
on the same loaded machine.

Without the symmetry of superblocks, the pipeline model with the walk and
four operations had 4,702,983 states and took 454 s in one run on the same
machine, past the limit. That run reported no error either.

With each switch of the pipeline model set false in turn, on the model as it
was before the DR-27 change for all but the two switches that the change
added, the checker reports the failure of section 6 within 30 s:
FWD_UPDATE_BUFFER, FWD_S1_ACTION_TAG and FWD_ACTION_TAG (P8),
FWD_S1_ACTION_PLRU and FWD_ACTION_PLRU (P10), FWD_PLRU_PREVIOUS (P6),
DRAIN_KEEPS_MERGED (P11), FWD_TRACKER_RELEASE (P5), FWD_TRACKER_ALLOC (P7) and
MAINT_TURN_PENDING (P12). RETRY_JOIN (P1), FWD_RETRY_PUSH (P2),
RETRY_HEAD_STAYS (P3) and OWNER_HOLDS_REPLAYS (P4) report an order violation.
OWED_DRAIN_ON_POP set false reports an owed drain paid while the head stays,
within 10 s, which shows that the model reaches a write merging into the head
in a drain that maintenance owes. REPLAY_HEAD_AT_S2 and MAINT_COUNT_STOPS set
false give no error within the model's sizes (section 8).

6. Counterexamples
==================

Each case below was reported by the checker with the named switch set false,
and each passes with the shipped settings. P9 was reported by an earlier form
of the pipeline model, in which replays also joined the retry queue.
Superblocks A, B and C map to one set, and sectors are numbered 0 and 1.
Every case is a directed test for the slice or the top level.

===  =====================  ======================  ================  ====================
ID   Switch set false       Stimulus                Expected          Seen
===  =====================  ======================  ================  ====================
M1   NEW_ROW_WAITS_READOUT  The only way holds A    Far A sector 1    The write into the
                            with sector 0 clean.    holds the first   new row is queued
                            Full write to A sector  write, and B      before the read-out
                            1, then an allocating   sector 1 the      of column 1, so far
                            full write to B sector  second.           A sector 1 receives
                            1.                                        B's data.
M2   RMW_OWNS_SUPERBLOCK    The only way holds A    After the clean,  The walk reads the
                            with sector 0 clean.    far A sector 0    sector out before
                            Partial write to A      holds the write.  the merged write,
                            sector 0, then a clean                    writes back the old
                            command.                                  data and clears
                                                                      dirty. The new data
                                                                      stays marked clean
                                                                      over a stale far
                                                                      copy.
M3   HAZARD_AGE_ORDER       Port 0 writes A sector  When the first    The second write is
                            0, port 1 reads A       write is          admitted first,
                            sector 0, port 0        released, the     which repeated is
                            writes A sector 0       read is admitted  the starvation of
                            again.                  before the        DR-04.
                                                    second write.
M4   CLEAN_WAITS_SNAPSHOT,  Non-allocating full     Completion after  The walk finds
     CLEAN_WAITS_FAR_ACK,   write to B sector 0,    far memory        nothing, and the
     CLEAN_WAITS_EVICTIONS  which goes around and   acknowledges the  clean completes with
                            gets its B. Then a      write.            the write
                            clean command.                            outstanding (DR-07).
M5   CLEAN_WAITS_EVICTIONS  The only way holds A    Completion after  The walk sees only
                            with sector 1 clean.    far memory        B, and the clean
                            Full write to A sector  acknowledges the  completes before the
                            0, a clean command,     write-back of A   write-back is
                            then an allocating      sector 0.         acknowledged.
                            read of B that evicts
                            A before the walk
                            reaches the way.
M6   FAR_WRITE_HOLD         Non-allocating read of  The write-around  The far write
                            B sector 0, then a      waits for the     completes while the
                            non-allocating full     far read.         read is outstanding,
                            write of B sector 0.                      so the read could
                                                                      return a mix.
M7   PREFETCH_SKIPS_HAZARD  The only way holds A.   The prefetch of   The prefetch reads B
                            Non-allocating write    B sector 1 is     sector 1 over the
                            to B sector 1, not yet  dropped.          outstanding write
                            acknowledged, then an                     and installs stale
                            allocating read of B                      data as clean.
                            sector 0.
P1   RETRY_JOIN             Allocating read of B    The write joins   The write goes
                            takes a fill entry.     the retry queue   around, and the
                            Allocating write of C   behind the read.  re-issued read
                            makes way 1 dirty.                        allocates A and
                            Allocating read of A                      fills it while the
                            needs two entries and                     write is
                            is parked for retry.                      unacknowledged
                            Non-allocating write                      (DR-03).
                            of A follows.
P2   FWD_RETRY_PUSH         As P1, with the write   The write sees    The queue is still
                            in the compare stage    the read being    empty in that cycle,
                            in the cycle the        parked and joins  so the write goes
                            action stage parks the  behind it.        around and the read
                            read.                                     later fills over it.
P3   RETRY_HEAD_STAYS       A read allocates A and  The read keeps    The write reaches
                            a write allocates B,    its place ahead   the head, goes
                            so an allocating read   of the write.     around, and the read
                            of C needs two entries                    fills over it.
                            and is parked. A
                            non-allocating write
                            of C joins behind it.
                            The read is re-issued,
                            leaves the queue,
                            fails again and is
                            parked at the tail.
P4   OWNER_HOLDS_REPLAYS    Allocating read of C,   The waiting read  The entry is
                            a second read of C      replays before    released with its
                            that waits on the       the third read    waiter in the replay
                            fill, and a third read  takes effect.     queue, and the third
                            of C that is in the                       read hits first.
                            pipeline when the fill                    With an allocating
                            completes.                                read waiting and a
                                                                      write-around third,
                                                                      this is the
                                                                      corruption of P1.
                                                                      That case needs five
                                                                      requests.
P5   FWD_TRACKER_RELEASE    Read of A in the        The read sees     The read joins the
                            compare stage in the    the release.      wait list of a
                            cycle the completion                      released entry and
                            of A's fill entry                         is lost.
                            releases it.
P6   FWD_PLRU_PREVIOUS      Allocation that writes  S1 sees the new   It sees the old
                            the pseudo-LRU array    pseudo-LRU        state, because the
                            from S3 in the cycle    state.            array returns old
                            the next lookup reads                     data on a read in
                            it in S0, with no                         the cycle of a
                            lookup in S3 at that                      write.
                            lookup's S1.
P7   FWD_TRACKER_ALLOC      Allocating read of A    The second read   It misses the
                            in the action stage     waits on the new  allocation and takes
                            while a read of A is    fill entry of A.  the same tracker
                            in the compare stage.                     entry again.
P8   FWD_UPDATE_BUFFER,     Two lookups of one      The second        S2 works on a stale
     FWD_S1_ACTION_TAG or   set, the second in S1   lookup sees the   tag.
     FWD_ACTION_TAG         or S2 while the tag     change.
                            write of the first is
                            in S3, or in S1 while
                            it is in the update
                            buffer.
P9   none                   A newer request to C    The older         The two park behind
                            is parked for retry     request passes    each other in turn
                            behind an older replay  first.            for ever (liveness
                            of C. The replay,                         failure). Replays
                            compared while the                        therefore never join
                            newer one is queued,                      the retry queue.
                            would join behind it.
P10  FWD_S1_ACTION_PLRU or  Two allocations in one  The second        S2 chooses its victim
     FWD_ACTION_PLRU        set, the second in S1   allocation sees   from a stale
                            or S2 while the first   the new           pseudo-LRU state.
                            writes the pseudo-LRU   pseudo-LRU
                            array from S3.          state.
P11  DRAIN_KEEPS_MERGED     A write hit sets a      The buffer keeps  The buffer drops the
                            dirty bit in way 0,     the merged entry  entry after the
                            and a second write hit  and drains it     drain, and the RAM
                            to the same way merges  again.            holds the older tag,
                            into the head entry in                    so the newer dirty
                            the cycle it drains.                      bit is lost.
P12  MAINT_TURN_PENDING     Allocating read of A.   The turn stays    The turn is lost,
                            The walk issues way 0   pending and way   and the walk gets
                            in an idle slot, which  1 is issued in    no slot for five
                            uses that period's      the next open     host lookups, over
                            turn, and joins the     cycle.            the four of its
                            fill. Other-set                           turns (DR-29).
                            lookups take every
                            open slot, and the
                            fill's completion
                            takes S0 in the cycle
                            the next turn falls
                            due.
===  =====================  ======================  ================  ====================

7. Decisions
============

The architecture left the points below open. Each was settled as shown, and
each that is visible at the ports or registers belongs in the specification.

===  ======================  ====================================================
ID   Open point              Decision
===  ======================  ====================================================
D1   When a victim counts    When the read data of every captured dirty sector
     as read out             has returned. Waiting only until the reads are
                             queued relies on same-column order and was not
                             checked.
D2   Whether a clean victim  It does not in the message model, and its superblock
     takes an entry          leaves the tags at once. An entry for a clean victim
                             only delays requests to the old superblock, so a
                             design that takes one is covered.
D3   Which requests join a   A read of an absent sector that is not being fetched
     fill                    joins the fill entry of its superblock and fetches
                             the sector. Every other request that meets an owned
                             superblock waits in the list.
D4   When present and dirty  A fill sets present, and dirty for a merged write,
     change                  when its row write is queued. A write hit, a direct
                             write and a read-merge-write set dirty at their
                             lookup.
D5   B of a waiting write    Sent after its final lookup, not when it joins a
                             wait list.
D6   Tag error on an owned   Only the tag is invalidated. The owner finishes, its
     way                     later tag updates for the way are dropped, and its
                             writes into the row are lost with the dirty data. A
                             write dropped by the error leaves the sector as it
                             was.
D7   Clean completion        Completion also waits for every eviction in progress
                             when the walk ends (M5). With that rule the snapshot
                             wait is not needed for the guarantee in the model.
                             It is kept because the specification states it.
D8   Age order at admission  The oldest port-queue head for a sector is admitted
                             first, whether or not it has waited.
D9   Tracker completion      A completion passes through the pipeline with replay
                             priority, so the present bit of a fill is written by
                             the action stage like any tag change.
D10  Replay order            A done entry keeps its superblock until its last
                             waiter has passed the action stage. A replay that
                             needs an owner for the same superblock re-arms the
                             entry, and a cancelled replay stays at the head of
                             its list and ends its run. Replays never join the
                             retry queue (P9).
D11  Retry order             The retry head is re-issued one at a time and stays
                             queued until it passes. New lookups match against
                             the queue and the lookup being parked. New requests
                             are admitted only while the retry queue is empty.
D12  Pseudo-LRU forwarding   The last write to the pseudo-LRU array is held in a
                             register and forwarded besides the write in the
                             action stage (P6).
D13  Release forwarding      A tracker release by the action stage is forwarded
                             to the compare stage like an allocation (P5).
D14  Update-buffer stall     The stall is a bubble at arbitration, so the drain
                             takes the free RAM cycle while the lookups ahead
                             move on. Freezing the pipeline instead would leave
                             the compare stage with RAM data read before a drain
                             whose entry has left the buffer. The stall must
                             start while two entries are free, because the two
                             lookups ahead of the bubble can each add one. The
                             one-set model cannot fill its buffer with distinct
                             ways, so this margin is argued, not checked.
D15  Way of a done owner     A maintenance lookup that waited on a fill replays
                             like any waiter. A clean-invalidate can therefore
                             empty the way while the done entry still holds its
                             superblock and way for the waiters behind it. The
                             way stays closed to allocation, and requests to the
                             superblock still join the entry, so a later waiter
                             finds the superblock absent and misses.
D16  Idle maintenance slots  Maintenance takes every slot that nothing else
                             takes. A slot taken in a period without a pending
                             turn stands for that period's turn, as in the
                             design, so after such a slot maintenance can wait
                             up to 2 x MAINT_SHARE - 2 host lookups for its
                             next turn. The architecture (2.3.5) does not state
                             this rule.
===  ======================  ====================================================

8. Limits
=========

The models leave out the behaviour below.

========  =====================================================================
Model     Left out
========  =====================================================================
Message   One set of one way, so there is no pseudo-LRU choice and no second
          tag entry to find. The pipeline model covers both.
Message   Lookups are atomic. Pipeline timing, the retry queue and forwarding
          are left to the pipeline model, and a lookup short of entries waits
          at its port head.
Message   One value per sector. Strobes, word merges, poison, near-data SECDED,
          far errors and correctable tag errors are not modeled, and partial
          writes differ from full ones only in their control path.
Message   Allocation hints and touches are one free choice per request. The
          prefetch throttle is a free choice per fill, and the prefetch looks
          only at the other sector, with no stride.
Message   Per-ID response order and the read return buffer are left to the host
          port tests. Because each read is checked against the last write
          admitted before it, two reads from one port never return new then old
          data.
Message   Way shrink and grow, range commands, the maintenance share, a second
          slice and more than three operations per run.
Pipeline  One sector per superblock and no data. Read-merge-writes and fill
          merges are absent, and fills, write-backs and write releases are free
          events.
Pipeline  One set, so the update buffer holds at most one entry per way and
          cannot overflow. The close rule of the design (fewer than four
          entries free) is never reached and is argued, not checked.
Pipeline  Range and whole-cache walks, way initialization for a grow, a
          second command per run, tag errors and the correction replay of
          DR-09. The walk looks up the two ways of one set. Admission stops
          only for a full tracker, a non-empty retry queue or a maintenance
          turn, without the margins of the design, and closes in the turn's
          own cycle rather than through the design's admission register.
Pipeline  The host's share of slots under write hits (DR-27). Other-set
          lookups write no tags, so the buffer never closes S0 for them, and
          the model checks only that maintenance and its drains stay within
          their turns. The share is measured by dr27_maint_share_drains.
Pipeline  More than four operations, so a walk meets at most two host
          requests. The data loss behind P4 needs five requests and is
          checked only as an order violation. The cancelled replay of DR-21
          needs a dirty victim for a replay while both tracker entries are
          busy, which takes five requests, so REPLAY_HEAD_AT_S2 set false
          reports no error. DR-21 is covered by its directed test only.
Pipeline  The read hit's channel command from S2 and the order of commands
          to the data side. The model has no commands.
Pipeline  A run of completions, replays, retries or closed cycles long enough
          to bring a third turn due while two are pending. The model reaches
          two pending turns, but with four operations no such run, so
          MAINT_COUNT_STOPS set false reports no error, and the stop is
          checked only by the assertions of the design.
========  =====================================================================
