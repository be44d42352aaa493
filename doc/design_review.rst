.. =============================================================================
.. design_review.rst : review findings on the architecture and their fixes
.. =============================================================================

=============
Design Review
=============

1. Findings
===========

The architecture was reviewed before design work began, and each later change
to it was reviewed again, by working concrete cases through it and recomputing
its budgets. Each finding below is a case that failed under the architecture
as drawn at the time. Except where the row says otherwise, the fix is now part
of the architecture and of the specification (interface.rst), and the finding
is covered by a directed test or a measurement run, named in the last column
with its result. A case that the test shows does not occur in the design is
kept with that result.

The findings, their severity, their fixes and their coverage are listed
below.

=====  ==================================  ==========  ==================================  ====================================
ID     Failing case                        Severity    Fix                                 Test or run (result with make test,
                                                                                           seed 1)
=====  ==================================  ==========  ==================================  ====================================
DR-01  A full-sector write of an absent    data        Every write into a new row,         dr01_victim_new_row_write: pass
       sector in a newly allocated way is  corruption  whether fill, full-sector write or
       queued to column k before the                   merged write, waits until the
       victim's dirty sector k has been                victim's dirty sectors have been
       read out. Same-column order gives               read out. The new superblock stays
       the new data to the write-back,                 owned until then.
       and the victim's data is lost.
DR-02  A partial-word write hit has        data        A read-merge-write takes a miss     dr02_rmw_victim_race,
       queued its read. A miss in the      corruption  tracker entry that owns the         dr02_rmw_clean_race: pass. Message
       same set picks that way as victim               superblock until the merged write   model (make model) reports the case
       and reads the sector out before                 is queued.                          with RMW_OWNS_SUPERBLOCK false
       the merged write, so a write that
       already has its B is lost. A clean
       of the superblock fails the same
       way.
DR-03  An allocating read waits in the     data        A lookup whose superblock matches   dr03_retry_queue_order: pass.
       retry queue with the tracker full.  corruption  a retry queue entry joins the       Pipeline model (make model) reports
       A later non-allocating full write               queue behind it, so order per       the case with RETRY_JOIN false
       to the same sector goes around,                 superblock is kept.
       then the read allocates and
       installs far data older than the
       write as clean.
DR-04  Port 0 rewrites sector k in a       hang        Requests waiting on a hazard entry  dr04_hazard_reader_starvation: pass
       loop. At each hazard release the                are admitted in age order ahead of
       round-robin admits the next write               newer requests to the same sector.
       of port 0 ahead of the read of
       port 1, and the read waits without
       bound.
DR-05  Non-allocating write streams, or a  target      Contiguous write-around sectors of  dr05_write_around_rate: pass, 87.1%
       partition with an empty way mask,   missed      one superblock merge into bursts    far write utilization at a 120-cycle
       go around one sector per far                    of up to four sectors, as write-    round trip
       write. With 32 two-beat writes                  backs do.
       over a 122-cycle round trip the
       far write channel reaches 52% of
       its rate.
DR-06  A partial write into a word whose   data        The merged write writes only the    dr06_poison_partial_write: pass
       near data is uncorrectable merges   corruption  touched words, and a partly
       over it and writes fresh check                  covered word that read back
       bits. The poison is lost and a                  uncorrectable is written poisoned.
       later read returns bad data with
       OKAY.
DR-07  A write-around has its B and waits  data        Clean completion also waits for     dr07_clean_waits_write_around: pass
       in the far request queue. A range   corruption  the far acknowledge of every
       clean over its address finds                    write-around outstanding at the
       nothing resident and completes,                 command.
       and a reset then loses the write.
DR-08  A reset of the block alone drops    data corru  i_rst_n is the reset of all six     reset_mid_traffic,
       WVALID mid-burst and reuses far     ption,      AXI interfaces and of the APB, the  host_reset_mid_traffic,
       IDs with responses still in         protocol    counterparts reset with the block,  chan_reset_traffic: pass
       flight. Stale R data is installed               and the channels reset the DRAM
       and W beats attach to the wrong                 stack.
       AW.
DR-09  A corrected tag entry waits in the  hang        The check runs on the entry as      err_tag_ce: pass at light traffic.
       update buffer, which drains only                forwarded, and an update buffer     The case under full streaming read
       on a free RAM port. Under full                  entry that has waited 63 cycles     traffic is not tested
       read traffic it never drains, and               forces a one-cycle drain.
       a check on RAM data would replay
       the request forever.
DR-10  Four ports streaming at 1 MiB       target      Channel from set[0] XOR the odd     stream_pow2_spacing: pass, 99.9% of
       spacing land on two channels and,   missed      set bits, and bank with the row     peak, every channel loaded
       from an empty cache, on one bank                bits folded in (section 4.3 of the
       per channel, about 75% of peak at               specification).
       best.
DR-11  The pipeline stages add to 12       target      Router arbitration is the first     lat_open_row_hit (18 cycles),
       cycles plus the read latency        missed      pipeline stage, the action stage    lat_closed_bank_hit (25 cycles, also
       instead of 10, and a read to a                  enqueues the channel command, and   from power-down): pass
       channel in power-down pays tXP on               admission starts the power-down
       top of tRCD.                                    exit.
DR-12  A unit-stride stream with one read  target      Power-down leaves rows open, and a  miss_stream_activates: pass, one
       outstanding lands two sectors       missed      row whose superblock has fills      activate per 18.5 sector transfers
       every 140 cycles or so. If power-               outstanding stays open past the     with one read outstanding
       down precharged, or the row                     idle timeout.
       timeout were shorter, each pair
       would pay an activate, four times
       the target.
DR-13  A one-port pseudo-LRU array needs   minor (hit  The pseudo-LRU state moves to a     dr13_plru_order: pass (24 trials of
       a read per lookup and a read-       rate)       one-read-one-write array written    back-to-back hits, each victim the
       modify-write per hit, so most                   from the action stage.              way of the tree of section 5.3)
       updates for scattered hits would
       be dropped.
DR-14  If prefetch waste were counted at   target      A prefetch counts as wasted when    pointer_chase_far_bytes: pass, 1.062
       eviction, a random pointer chase    missed      it leaves the 64-entry recent-      times the demand-miss bytes
       would never throttle the                        prefetch table unused.
       prefetcher and would read twice
       the demand bytes.
DR-15  A whole-cache clean finishes while  data        At the command the occupied         dr15_clean_snapshot_wait_list: pass
       a write that already has its B      corruption  hazard-table entries of both
       still waits in a victim's wait                  slices are recorded, and the walk
       list behind the walk, so the write              starts only when all of them have
       is not in far memory at                         been released.
       completion.
DR-16  A fixed check pattern for poison    data        A word is poisoned by writing its   dr16_poison_pattern: pass
       decodes as correctable or clean     corruption  correct check bits XOR 0b11, which
       for some data words, so a poisoned              decodes as uncorrectable for any
       word can read back as good.                     data.
DR-17  Two same-ID reads bypass the        data        The far manager holds a write to a  dr17_bypass_read_order: pass
       cache, and a write-around of the    corruption  sector while an earlier far read
       same sector reaches far memory                  of that sector is queued or
       between them. The first read                    outstanding.
       returns the new data and the
       second the old.
DR-18  A maintenance walk takes every      hang        While a host request or replay      dr18_maint_share: pass
       lookup slot, and host requests                  waits, maintenance takes at most
       wait until it ends.                             one lookup slot in eight per
                                                       slice, and the completion bound
                                                       includes this share.
DR-19  A write whose lookup finds an       hang        The write is dropped, its B is      dr19_tag_ue_write_release: pass
       uncorrectable tag error has no                  SLVERR, and its hazard entry and
       defined outcome, and its hazard                 write buffer slot are released
       entry and write buffer slot are                 when the outcome is recorded.
       never released.
DR-20  A write hit sets dirty[5] of X in   data        Requests that name one bank, row    dr20_evict_read_after_write,
       S3, and the next lookup evicts      corruption  and column reach the scheduler in   dr20_clean_after_write_hit,
       that way one cycle later. The                   the order the slice produced them.  dr20_read_hit_new_row_write: pass,
       eviction read of sector 5 reaches               An eviction or clean read, a fill   with a_same_column_order on in every
       the scheduler ahead of the write,               write and a new-row write carry a   top-level test
       which still waits in the channel                gate of the channel-queue entries
       queue, and carries the old data to              and merge writes ahead of them,
       far memory. A read hit sent from                and leave only once it is empty.
       S2 can likewise be passed by a                  The scheduler keeps same-column
       write into the new row.                         order. Assertion
                                                       a_same_column_order checks the
                                                       order at the scheduler's input.
DR-21  A replay is cancelled in S2 while   hang        A replay passes only when its node  dr21_replay_cancel_order: pass (a
       the younger replays of its run are              is the head of its list as S2 sees  sweep, which does not show that the
       in S0 and S1. If a younger one                  it, after the S3 pop of that        cancel happened)
       passed and popped, the head would               cycle, and S3 pops only the head.
       move past the cancelled node,                   The younger replays find the
       whose request would never replay.               cancelled node at the head and are
                                                       cancelled too.
DR-22  An entry waits in the update        data        A way forwarded from S3 or the      dr22_tag_ue_stale_word: pass. The
       buffer while S0 is busy, and its    corruption  update buffer carries no check      ports cannot tell the loss from a
       stale RAM word takes a double                   flag, in S1 and in S2 (assertion    legal error, so the assertion
       error. A lookup that forwards the               a_fwd_no_error).                    a_fwd_no_error is the check
       good entry but takes the RAM
       word's check flag invalidates the
       way, and the dirty sectors are
       lost.
DR-23  A stuck tag bit makes every read    hang        S2 compares a way with a single     dr23_tag_ce_stuck_bit: pass (50
       of a way a correctable error. A                 error again on its corrected entry  reads of the way, each OKAY and
       lookup that is parked for each                  and performs the lookup in the      counted once; the end-of-test tag
       correction is re-issued, finds the              same pass. The corrected entry is   compare decodes with SECDED)
       error again and never passes, and               written back when the lookup
       the router stays closed while the               writes no tag of its own.
       retry queue is not empty.
DR-24  The latency table reached 18        target      None needed in the design. The      lat_open_row_hit (18 cycles),
       cycles only if the return buffer                host port sends a beat that         lat_closed_bank_hit (25 cycles)
       RAM were read in the cycle after                arrives as the next beat of its
       its write, which a RAM does not                 burst past the buffer RAM, and the
       allow, so the first beat would                  scheduler registers its command.
       come in cycle 19.                               The table now states both.
DR-25  A way grow was read as one lookup   data        None needed in the design, whose    dr25_grow_ubuf: pass (grow from two
       per set that writes every added     corruption  grow takes one lookup per set and   ways to four, every added set read
       way. Each would take two or three               added way, and S3 writes one way.   back)
       update-buffer entries, while S0                 The specification (section 8.5)
       closes at fewer than four free                  now gives that lookup count, and
       entries on the count of one entry               the architecture (2.3.4) states
       per lookup, so the buffer could                 that a lookup writes at most one
       overflow and lose a tag write.                  entry.
DR-26  A request that records an older     data        A request that holds a record is    dr26_router_record_order: pass (200
       write admitted in the same cycle    corruption  not admitted until the record is    trials, read AR from -5 to +3 cycles
       has no match in the next cycle,                 dropped (read) or turned into a     of the last W beat)
       and could be admitted then and                  match of the write's entry
       pass the write to its sector.                   (write). The design already did
                                                       this, and the architecture (2.2)
                                                       now says so.
DR-27  Under write hits that each need a   target      Count the entries that maintenance  dr27_maint_share_drains: pass
       drain, any drain clears the debt                writes took, decrement only on a    (265 and 266 host lookups in 606
       of a maintenance tag write, so                  drain in a maintenance turn that    cycles during a grow, against 7/16
       maintenance never leaves its turn               removes the head, and close         less four for the buffer at the
       empty, its entries are drained in               admission for that slot. Up to two  window edges, 261.1, and 227 and
       host slots, and the host gets 6                 turns are held pending, and the     228 on the design before the fix).
       lookup slots in 16 instead of 7.                turn count stops while two are      dr27_clean_share_new_entries: pass
       A merge into the head in its                    pending and neither is served.      (host slots 566 and 567 of 646
       drain cycle still lowered the                   Built (architecture 2.3.5).         against at least 563, on the
       count, so one owed drain went                                                       design before and after the
       unpaid, and a turn pending for                                                      exact count).
       eight cycles or more was lost.                                                      dr27_clean_share_head_merge: pass
                                                                                           (952 of 1081 against 943, 5 heads
                                                                                           kept in a turn per slice, and 921
                                                                                           and 920 of 1056 against 922 before
                                                                                           the exact count).
                                                                                           dr27_turn_pending_replays: pass
                                                                                           (walk of 40 lookups in 561 cycles
                                                                                           against 814, 576 against 798
                                                                                           before)
DR-28  The order gate of a fill write      target      The gate counts only the queue and  dr28_fill_gate_per_channel: pass
       could be read as counting the                   merge slots of its own channel.     (20 samples, worst 14 of 64 cycles,
       merge slots of both channels of                 The design keeps them per channel,  with a median of 16 merges open on
       the slice, so a fill would wait on              and the architecture (2.5) now      the other channel, all 20 with 8 or
       the other channel's merged writes               says so.                            more)
       and miss the 64-cycle bound of
       section 5.7.
DR-29  Write hits that each set a new      target      Maintenance turns fall due on a     dr29_maint_turn_closed: pass
       dirty bit in another set make the               free-running count of eight         (a grow of 96 lookups per slice in
       update buffer close S0 in runs                  cycles. A turn that meets a closed  1536 to 1542 cycles against 1600,
       that can fall on every maintenance              S0, a replay or a retry stays       and 1731 to 1734 on the design
       turn. A turn lost in a closed                   pending until the next cycle in     before the fix)
       cycle stops a walk whose lookups                which S0 is open and takes
       write tags. The design kept the                 neither, with admission closed for
       turn pending, but counted the next              that cycle, and turns do not pile
       one from the late slot, so the                  up. Built (architecture 2.3.5).
       walk got one lookup in 18 cycles
       instead of 16.
DR-30  A forced refresh of a held bank     target      The specification (5.7) states the  chan_fill_hold_refresh: pass (worst
       whose row is open, falling due                  exception exactly, as up to T_REF   8 of 64 cycles; 19 of 31 samples
       just before the fill's data, adds               of section 10.2, which counts the   over 64 on the scheduler before the
       a precharge, tRFCpb and a new                   precharge wait, tRP, tRFCpb and     change). dr30_fill_forced_refresh:
       activate to the fill's write, more              the new activate. A held bank is    pass (22 samples with the forced
       than the tRFCpb that the plan                   refreshed only when forced          refresh under way at the data, 8 of
       gave.                                           (assertion                          them closing the held row, worst 83
                                                       a_held_refreshed_when_forced).      of 224 cycles)
DR-31  An idle channel with a held bank    target      A hold blocks self-refresh entry    chan_fill_hold_self_refresh and
       could enter self-refresh, closing               and brings the channel out of       fill_hold_self_refresh: pass (the
       the held row, so the fill's write               self-refresh. Power-down is still   scheduler before the change entered
       waited tXS and an activate. The                 entered (architecture 2.6,          self-refresh while a bank was held,
       design did enter it.                            specification 11.6).                and the fill's WR came 177 and 184
                                                                                           cycles late)
DR-32  Kept maintenance turns were said    hang        Kept turns close admission only     dr32_walk_end_replays,
       to close router admission with no               while maintenance requests a        dr32_first_access_after_init: pass
       condition, and turns are kept                   lookup, which the design already    (accesses in the first cycle after a
       while maintenance requests no                   did (a_maint_turn_nxt).             clean ends under replay runs, and
       lookup. Two turns kept at the end               Architecture 2.3.5 now says so.     after tag initialization, accepted
       of a walk or during tag                                                             within 2 cycles)
       initialization would then close
       the router for good.
DR-33  T_SLOT (448) assumed one host slot  bound       T_SLOT is derived again from the    slot_wait_store_full and
       in each pair of cycles ahead.                   design's retry, replay, drain and   slot_line_wait_store_full: pass,
       Retries issue four cycles apart,                turn rates and is now 763           B within 21 and 135 cycles of the
       replay runs hold S0, and two kept               (specification 10.2). The           release behind the 16 waiting
       turns add slots, so a head behind               testbench's bounds use the new      lookups that the queue places admit
       W_S + R_Q + 3 write-hit lookups                 formula.                            (specification 10.1). Host traffic
       waits 450 cycles or more.                                                           never fills the wait store or the
                                                                                           retry queue, so their terms are not
                                                                                           reached (README, known issues). The
                                                                                           watchdog of every top-level test
                                                                                           uses the new T_SLOT
DR-34  The specification said that every   minor       Specification 8.4 now states the    dr34_clean_merge_host_entries:
       tag entry a maintenance lookup                  design's rule: only entries that a  passes. The merge case is reached
       changes is paid for by an empty                 maintenance lookup opens are owed,  once in slice 0 and four times in
       turn. The design counts only                    and merges make the walk faster,    slice 1
       update-buffer entries that                      up to one lookup in eight.
       maintenance opens, so a clean that
       merges into a host entry gets two
       lookups in 16 slots.
DR-35  A parked maintenance lookup took    hang        The park head takes its turn even   dr35_clean_evict_credits and
       turns only while the retry queue                while the retry queue is not        dr35_shrink_evict_credits: pass,
       was empty. Under allocations                    empty, and a maintenance lookup     the clean ends after 878 cycles and
       short of eviction credits, the                  short of a resource keeps the next  the shrink after 8,053 under the
       retry head took every returned                  unit returned of each resource      traffic (both hung before)
       credit and the queue refilled                   that it needs, hidden from other
       before the next one, so a clean or              lookups until its next S3. A
       shrink never ended while the                    maintenance replay short of a
       traffic lasted. A maintenance                   resource stays first in its list
       replay short of a resource was                  and is offered only in turns
       re-issued outside the turns.                    (architecture 2.3.5,
                                                       specification 8.4).
DR-36  An idle channel that has just       target      Specification 11.5 states when a    lat_hit_refresh_owed and its _dts
       issued a postponable REFAB cannot               postponable refresh may start (not  run: pass, 25 and 18 cycles after a
       give way to a read announced a                  while it would delay a queued       tick, 61 with a fetched block;
       cycle later, which then waits                   request, nor within 64 cycles of a  chan_wake_refresh: pass
       t_rfcab, against the latency                    hint while none is queued), and
       targets and the rule that such a                section 15 counts a refresh issued
       refresh never delays a request.                 before the AR handshake as load.
DR-37  A host miss at the head of the      bound       None needed: the case does not      dr37_clean_host_retry (make test-
       retry queue could lose every                    occur. Host misses keep taking      dt): pass on seeds 1 and 2, a clean
       returned tracker entry and                      returned units between the clean's  of 3,072 dirty superblocks in
       eviction credit to a long clean                 parks.                              303,915 cycles with 6,112 host
       that keeps the next unit, and                                                       evictions, longest host wait 1,494
       admission stays closed while the                                                    cycles against 114,209
       retry queue holds it (worked from
       8.4 and 10.1).
DR-38  Architecture 2.4 named the spares   minor       Wording: the spares leave out the   a_held_free (every held entry is a
       as the lowest and highest free                  entries held and those that S3      free data entry) in every
       entry outside the pair, which                   takes in the cycle, and only data   simulation; mt_rand: pass
       would offer an entry that S3                    entries are free, as the tracker
       allocates in the same cycle, or a               does.
       line entry.
DR-39  C25 said a channel whose places     minor       Wording in C25, 10.1 and 10.5.      wording only; slot_wait_store_full:
       run out closes admission for that                                                   pass, the probe write waits behind
       channel only, while 10.1 holds a                                                    the held places
       port's later requests behind its
       head. The bound's Q_CH and Q_F
       read as the 16 places, and T_HIT's
       credit sentence held only under
       its own conditions.
DR-40  After ref_postpone is lowered from  bound       None needed in the design: forced   chan_postpone_lowered: pass on
       8 to 0 at t_refi 544, repayment by              repayment is by REFPB in rotation,  seeds 1 to 24, 24 cases each with
       REFAB at one per t_rfcab, or a                  which ranks above REFAB, and a      power-down, held rows and row-hit
       held row opened again after each                forced bank takes no ACT, so its    streams, timings on both sides of
       forced refresh, leaves a debt of 2              row stays closed. The margin of     the t_refi condition; every window
       after the third tick, against the               256 covers a REFAB running at the   that the condition bounds ended by
       three ticks of 11.5.                            lowering. 11.5 now says REFPB.      the third tick
DR-41  Two writes of ref_postpone in one   minor       Wording: 11.5 defines P_old as the  chan_postpone_lowered (8 to 4 to 0
       window (8 to 4 to 0) make the old               largest P since the last tick that  among its cases): pass
       P + 1 of 11.5 and the P of 10.2                 left every debt within P + 1, 10.2
       ambiguous, and the lower reading                uses it, and a later lowering
       is false.                                       restarts the three ticks.
DR-42  11.8 counted a request from its     minor       Wording: o_dram_cmd shows the       the row-close check of every
       arrival cycle, while a PRE on                   choice of the cycle before, so no   channel bench run and
       o_dram_cmd in that cycle was                    idle PRE of the request's row       chan_row_idle_arrival: pass on
       chosen a cycle earlier, so an idle              follows its arrival cycle, and the  seeds 1 to 24
       close that the design must make                 8 cycles of the hint are counted
       read as a violation.                            on o_dram_cmd after it.
DR-43  A read admitted for a channel in    bound       Wording: 11.6 also names a request  chan_pd_request_no_hint: pass,
       power-down misses. The channel                  reaching the channel as a reason    requests with no wake hint at every
       leaves power-down on the admission              for PDX and SRX, as the design      cycle around PDE and SRE, longest
       and enters it again before the                  does.                               wait for the column command 180
       fill's write arrives, and 11.6                                                      cycles
       named only an admission and a
       forced refresh as reasons for PDX,
       so the write would wait for the
       forced tick, about 13,800 cycles
       against a T_CH of 4,377. SRX had
       the same gap.
DR-44  T_CH counts t_cke + t_xs for the    bound       None in this change. The bound is   none
       exit of a power state, but leaving              short only where t_xp exceeds
       power-down takes t_xp, which the                t_xs, which no DRAM does. Listed
       registers allow above t_xs (t_xp                in the README known issues.
       31 with t_xs 1).
DR-45  An idle channel with every row      minor       None in this change. The repayment  pd_refresh_open_row, forced cases:
       closed repays each owed refresh by              is that of the released design,     PDE about 1,365 cycles after the
       REFAB before PDE. With 8 owed that              and the channel sends a refresh in  forced wake, every debt repaid
       keeps it powered up for about                   each of those waits. Listed in the
       1,300 cycles, and with sr_enable                README known issues.
       set SRX would clear those debts
       anyway. Over a long idle time the
       channel is powered up about 8.7%
       of the time by the review's count,
       against 5.2% if it waited for
       forced refreshes.
DR-46  A held row and an unheld row are    minor       Wording: an idle channel refreshes  chan_pd_held_and_open: pass, the
       open, and a closed bank owes a                  per bank while every bank is        closed banks are refreshed and PDE
       refresh. 11.5 both allowed the                  precharged or a held bank has its   follows with both rows open, and
       idle REFPB (a held row is open)                 row open, and otherwise sends no    without the hold no refresh comes
       and forbade it (an unheld row is                refresh until its open rows close.
       open), so PDE could come at
       pd_idle or t_rfcpb after the
       REFPB.
DR-47  11.6 said only a forced refresh     minor       Wording in 11.6 and 2.6: an idle    chan_pd_refresh_owed (all-closed and
       keeps an idle channel powered up,               channel stays powered up past       held-row cases) and
       against the REFABs that it sends                pd_idle only to send the refreshes  pd_refresh_open_row (closed-row
       first, and architecture 2.6 said                that 11.5 allows it, and with a     cases): pass
       an idle channel with a bank held                bank held it repays by REFPB.
       repays by REFAB, which 11.5
       forbids while a bank is held.
DR-48  The idle close of the last open     minor       Wording: 11.6 puts the close of a   chan_pd_idle_close_refresh: pass,
       row and PDE fall due in the same                row whose idle time runs out by     with the idle close due at every
       cycle. The order was not stated,                the cycle of PDE ahead of PDE, as   cycle from 14 before to 4 after the
       and PDE first leaves the debts                  the design does.                    cycle of PDE
       owed with the row open, while the
       close first leads to the
       repayment, so a change of one
       cycle in row_idle moves PDE by
       about 1,300 cycles.
=====  ==================================  ==========  ==================================  ====================================

1.1 Tags in DRAM
----------------

The plan of tags in DRAM behind a tag cache was reviewed before its documents
were written (DT-1 to DT-6), and the architecture and specification written
from it were reviewed again by working concrete cases through them (DT-7 to
DT-11). The change to the order of a line entry's list was reviewed in the
same way (DT-12 to DT-14), and so were the admission places, the tracker's
re-timed steps and the tag pipeline's split (DT-15 and DT-16, with DR-37 to
DR-39 in the table above), and the channel's row-close and refresh rules with
the line-state read in S1 (DT-17, with DR-40 to DR-42 above). The findings,
their fixes and their coverage are listed below, with the result of each test
at seed 1 in the small tag-cache build (make test or make test-dt) or the
4 GiB build (make test-dt). A failing test is a known issue of the README.

=====  ==================================  ==========  ==================================  ====================================
ID     Failing case                        Severity    Fix                                 Test or run
=====  ==================================  ==========  ==================================  ====================================
DT-1   A dirty line whose old set has a    hang        Each line entry has its own         dt1_wb_buffer_full: pass
       victim awaiting its far                         64-byte block buffer, and each
       acknowledgement holds back a fill.              channel queue keeps one place for
       Full-sector writes to the line's                block commands.
       other sets take every write-buffer
       slot while they wait, so the
       fill's write-back finds no slot.
DT-2   A double error on the only copy of  data        The line tag is kept in every       dt2_entry_error_dirty_line: pass
       a dirty line's tag drops the line,  corruption  entry's code word and, after
       and the stale home block maps an                DT-9, in the line state with
       old superblock to a way that now                parity. A dirty line is dropped
       holds another one.                              only when its line tag is unknown.
DT-3   A stream's first sector misses its  target      A line fill also fetches the next   dt3_next_line_stream: fails on the
       line, and about ten more sectors                line of a unit-stride stream,       block-write count (home writes after
       wait and replay, so a slice tops                throttled by an accuracy counter.   the initialization), 96 next-line
       out near 73% of peak.                                                               fills per slice;
                                                                                           dt3_next_line_throttle: not run to
                                                                                           its end
DT-4   Two sets that share a line switch   hang        Every waiter of the installed set   dt4_two_sets_one_line: pass, 273
       it once per waiter, and each new    (bound)     listed at its install replays       switches, and no read waited for
       fill waits for an owner that the                before another set may start a      more than three fills of its line
       previous one created.                           fill, and the line-fill wait is
                                                       part of the completion bound.
DT-5   A whole-cache clean misses the      target      The install and replays of a        dt5_clean_under_reads: passes, 1,812
       line at each walk lookup, and the               walk's fill take maintenance        and 1,975 host lookups against a
       install and replay take slots                   turns, and host installs are        floor of 1,749
       outside the maintenance turns.                  counted in T_SLOT.
DT-6   Writing every home takes about      minor       Specification 9.2 states the        dt6_init_time: fails, 124 homes
       262,000 cycles in the 4 GiB build,              initialization time of a DRAM-tag   unwritten when init clears (4,155
       past NUM_SETS + 16.                             build.                              cycles against 5,039); the 4 GiB
                                                                                           build initializes in 262,647 against
                                                                                           315,781
DT-7   A whole-cache clean after reset     hang        A turn owed to a read slot,         dt7_clean_after_reset: pass, four
       lets four walk lookups take every               install or replay of a              block reads per slice before the
       line entry. The fifth is parked in              maintenance fill is taken even      first install, and the clean ends
       the retry queue, no turn is taken               while the retry queue is not empty  in 69,498 cycles with 4,096 line
       while it is not empty, and the                  (architecture 4.5).                 fills per slice
       installs wait for turns.
DT-8   The read hit that sends its         data        The short path also needs the line  dt8_owned_line_read_hit: pass, 16
       command from S2 ignores the line    corruption  valid, holding its set and without  of 16 reads sent while the line
       owner, so a read of an owned line               an owner (architecture 4.2).        had an owner, none read from DRAM
       is sent from S2 and again from its                                                  before the pass of its set, each
       replay in the pass, into a return                                                   sector read once
       slot that may have been reused.
DT-9   A double error in a way of line L,  data        The line state keeps the line tag   dt9_double_error_other_set: pass,
       met first by a lookup of another    corruption  with parity and decides the line    one tag error logged for the held
       set, is charged to that set and                 outcome ahead of the double-error   set at address 0, the entry
       leaves L looking as if it held                  row. Only a lookup of the held set  written home invalid with its line
       that set, so both sets' tags are                invalidates a way, and a written    tag, and both sets' data read back
       lost without a report.                          back bad entry carries the known    (dirty line, E11);
                                                       line tag (E11, E12).                dt9_double_error_clean_line: pass,
                                                                                           the clean line fetched ahead with
                                                                                           the bad entry (E9) dropped with no
                                                                                           write-back or report, then one tag
                                                                                           error logged for the next lookup of
                                                                                           the held set, and both sets' data
                                                                                           read back
DT-10  Every request that joins a line     target      A host lookup's first use of a      dt4g_stream_whole_stack: not run to
       during its fill replays, so a                   next line also starts the next      its end
       stream with one line miss per                   fetch, so a stream keeps one line
       superblock reaches about 74% to                 ahead and its lookups do not wait.
       82% of peak.                                    Holding such requests at the
                                                       router was not taken, because the
                                                       fetch ahead removes the waits.
DT-11  The read slot has no place in       bound       The read slot ranks with the        dt4g_fetched_block_hit: not run to
       T_SLOT or in S0, K_F is not                     install above replays and takes     its end
       stated, and a home channel in                   maintenance turns for maintenance
       power-down adds tXP to the                      fills. The S3 of a line allocation
       fetched-block hit (61 cycles                    wakes the home channel. K_F is 21
       against 60).                                    cycles, read from the fill
                                                       schedule (architecture 4.7). I_H
                                                       counts the read slot and the
                                                       install of every host fill,
                                                       next-line fills started by first
                                                       uses included (specification
                                                       10.6).
DT-12  A waiter put back by a pass took a  hang        The waiter keeps its own node,      proof lines_cover: a put-back with
       new wait node. With the store                   which is moved behind the pass      no free node is reached;
       full, it was cancelled in the                   end or the waiter put back last.    lines_bmc, lines_order: pass.
       cycle of the pop ahead of it, and               A put-back takes no free node, so   slot_line_wait_store_full: pass,
       a retried lookup took the freed                 S2 does not check for one.          with passes over the 16 waiting
       node, so the line's head was                                                        lookups that the queue places admit.
       cancelled for good.                                                                 Host traffic never fills the wait
                                                                                           store (specification 10.1), so no
                                                                                           top-level test reaches the case
                                                                                           (README, known issues)
DT-13  A lookup of the installed set that  minor       C26 promises the installed set      wording only; dt_line_arrival_order:
       joins during a pass lies behind                 only the waiters listed at the      pass
       the waiters put back, so the other              install. A lookup that joins
       set fills first, against C26.                   during the pass waits for a later
                                                       pass of its own set (10.6).
DT-14  With three sets on a line, a        minor       The tracker states and checks two   proof lines_order and lines_sets
       lookup that joined during a pass                properties: a put-back lies ahead   (three sets on line 0): pass
       heads the list while a waiter of                of every lookup that joined after
       that pass is still listed, so the               the install, and a waiter is
       tracker's stated guarantee was                  performed only while no older
       false.                                          waiter of its set is listed.
DT-15  A maintenance line fill waits for   hang        None needed: the case does not      dt15_clean_line_turn: pass on seeds
       maintenance turns, and none fall                occur. The install of the clean's   1 and 2, the clean ends in 370 to
       due after the command's last                    line fill gets its turn.            389 cycles under four ports of read
       lookup, so under a stream of host                                                   hits at 1.002 lookups per cycle
       hits the install would never come
       and the clean never end.
DT-16  After the tag pipeline was split,   minor       Wording: bdz_tag_line is under      wording only; the line-state probe
       architecture 1 and 4.2 still                    bdz_tag_cache.                      of every DRAM-tag run binds by
       placed bdz_tag_line beside the                                                      module and passes
       pseudo-LRU array of the tag
       pipeline.
DT-17  With the line-state array read in   minor       Wording in architecture 4.2. The    make pnr-slicedt: every path meets
       S1, architecture 4.2 still said                 short path's compare is timed in    at both corners (WC setup +37.2 ps)
       the S2 read hit's short path gains              the layout of the slice with tags
       no compare, and the line-tag                    in DRAM.
       compare on the forwarded word now
       sits on that path.
=====  ==================================  ==========  ==================================  ====================================

2. Budgets rechecked
====================

The review also recomputed the budgets below and found that they hold.

- The tag SRAM is 1.42 MiB at full size, in 192 macros of 2048 x 39 bits.
- At a 120-cycle far round trip, far reads need 61 of the 64 IDs and 63 of
  the 64 fill buffer slots of a slice.
- Per-bank refresh is hidden under streaming, whereas all-bank refresh would
  cost 9.9% of the bandwidth.
- A read to write turnaround costs 13 cycles, so 85% of peak under mixed
  traffic needs batches of about 19 sectors per direction.
- No pipeline stage needs more logic than about two 32-bit additions.
