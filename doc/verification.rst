.. =============================================================================
.. verification.rst : top-level testbench and test plan
.. =============================================================================

==================================
Badajoz-MSC Top-Level Verification
==================================

1. Testbench
============

The top-level testbench is a cycle-based C++ harness around bdz_top, compiled
with the simulator's Verilator-compatible front end or with Verilator itself.
Every port of the block is driven by a C++ model, and every check compares
what the block does with the specification (doc/interface.rst) or with a
transaction-level reference model written from it. No expected value is
taken from the design.

The harness samples all outputs after the inputs of a cycle have settled,
lets every model see the handshakes of that edge, and then clocks the design.
The models then compute the inputs of the next cycle, so no model input
depends combinationally on a design output. Packed port arrays are unpacked
per host port, far port and channel.

1.1 Models
----------

The models around the block are listed below.

==================  =====  ===============================================================
Model               Count  Behaviour
==================  =====  ===============================================================
Host manager        4      AXI4 manager with INCR, WRAP and FIXED bursts, narrow and
                           unaligned transfers, sparse strobes, IDs up to 8 bits, up to
                           32 reads and 32 writes outstanding, W data that may lead its
                           AW, random gaps on AW, W and AR, random RREADY and BREADY,
                           allocation hints, partition IDs and exclusive accesses
Far memory          2      AXI4 subordinate over one shared sparse byte image of DDR5.
                           Latency is drawn per request (60 to 180 cycles in the loaded
                           tests) or set per sector, a B can be given a fixed delay
                           after its last W beat, every READY and the R and B VALIDs
                           can be held back, reads complete out of order and their beats
                           interleave. Read SLVERR, read poison and write SLVERR can be
                           injected at random or for one named sector, and poison
                           written with WUSER is stored per beat and returned on RUSER
Stacked DRAM        4      DramChannel of dv/models/dram_model.h, which holds the data
                           and fails on every timing, refresh, power or reset rule
APB requester       1      one transfer at a time, for settings, maintenance, counters
                           and status
Reference model     1      dv/models/ref_model.h, the memory image per byte as a chain of
                           write versions per sector, and the residency, present and
                           dirty sectors of every superblock
==================  =====  ===============================================================

Sectors never written read from the far image as a hash of their address, so
a read of the wrong address is seen as wrong data.

The stacked-DRAM model expects the beats of a RD at t_rl and t_rl + 1 after
the edge that samples it, and those of a WR at t_wl and t_wl + 1, with the
timings in force at that edge. A timing that a test changes in the model
applies from the next edge, as a register change applies to the next command
(Interface Specification, section 13.5). Every later spacing is checked with
the new value, and beats already due keep their edges. The channel moves one
256-bit beat per cycle in either direction, so the model fails when a RD or
WR is due to move a beat on an edge that another RD or WR already holds. The
rules are listed below.

==============  ===================================================
Rule            Beat edge claimed twice by
==============  ===================================================
data_bus_wr_wr  two WRs
data_bus_rd_rd  two RDs
data_bus_rd_wr  a RD and a WR, in either order
==============  ===================================================

With every timing at or above its minimum (Interface Specification, section
11.3) the command spacings keep bursts apart. A WR issued t_rtw after a RD,
with t_rtw at its minimum of t_rl + 2 - t_wl, moves its first beat on the edge
after the last read beat. A lower T_WL or T_RL between two column commands can
still bring their beats onto one edge. The specification requires no gap
between read and write beats beyond t_rtw and t_wtr, and the model checks
none.

The model reports timing_config for each timing that it is given below its
minimum: t_ccd or t_wl below 2, t_rtw below t_rl + 2 - t_wl, or any other
timing at 0. The check runs when the model is built and at every timing
change that a test makes. The testbench does not pass register writes to the
models, so the check covers the register values only where a test sets the
models itself. A t_rl or t_refi of 0 is refused with an exception, because
the model cannot run with it.

1.2 Reference model
-------------------

Each 64-byte sector keeps a chain of versions. Version 0 is the far image when
the sector is first touched, and every sector request of a host write adds one
version at its AW handshake. A version records the cycle of its AW handshake
and, once the burst's B arrives, of its B handshake.

The host managers never let two ports have open writes to one sector, and
writes of one port to a sector take effect in AW order (rule 4 of section
6.1), so each chain is a total order. Concurrent writes from one port with
different IDs are generated. Writes from different ports to one sector are
serialized by the testbench, so rule 5 is not exercised.

A read sector request may return any version from the newest one whose B came
before the read's AR handshake to the newest one whose AW came before the
read's last beat. All bytes of the request must match one version, which
checks rules 2 and 3. Every R beat is compared on all 32 bytes, because the
block returns the whole aligned word (section 3.3).

Every far write of a sector must carry a version newer than the one last
written to far memory for that sector. This checks that dirty data reaches
far memory, that a clean sector is never written, that a dirty sector is
written once per eviction, and that far writes of one sector never go
backwards. Versions are dropped once no open or future read can select them
and far memory holds a later one.

A reset discards the chains, because any reset discards the cache contents
(section 9). The far image is then the new version 0.

Errors change the chain in two ways. A word that a test has corrupted with a
double-bit near injection is marked unknown in the newest version, and it
stays unknown in later versions until a write covers all eight of its bytes
(section 7.2, E5). A read that returns OKAY may not match a version with an
unknown byte in its sector, and a far write of such a version must carry
WUSER on exactly the beats that hold an unknown byte. When an uncorrectable
tag error drops dirty data (E2), the test appends a version equal to the one
last written to far memory, and a far write of the dropped data then fails
the far-write check.

1.3 Superblock state
--------------------

The model also keeps, per superblock, whether it is resident, where (slice,
set and way), and its present and dirty sectors. These follow the tag writes
of the effects stage (S3), which the tag probe reports in lookup order (1.4),
and the host and far ports check every one of them against the
specification. The table below lists the events and their effect.

======================  =================================================================
Event                   Effect on the model and check
======================  =================================================================
Tag write, new tag      the superblock is resident (L7). The one it replaces departs, and
                        every sector that its last tag write showed dirty owes one
                        write-back
Tag write, valid low    the superblock departs with its dirty sectors owed. Nothing is
                        owed when the write is the first one, from the third cycle after
                        the drain that stored an injected double flip, by a lookup that
                        read that word (E2)
Tag write, same tag     a new dirty bit needs an open host write of the sector. A new
                        present bit is a claim that a far read must meet, unless a write
                        of all 64 bytes of the sector sets it dirty. A present bit may be
                        dropped only before its sector is installed. A dirty bit is
                        cleared only by a maintenance lookup, which owes one write-back,
                        or together with its present bit (E7). A maintenance lookup sets
                        no bit
Host write B, OKAY      when the superblock was resident before the AW handshake and no
                        far read of the sector failed since, the sector must be present,
                        and dirty unless a clean cleared it after the AW. Then the
                        clean's write-back must carry the write's version or a later one,
                        or equal data. The sector is installed unless its fetch is still
                        to come
Far read, AR            it meets a claim. Otherwise an open request to the sector must
                        have had its address handshake before the sector became present,
                        or before the allocation for an absent sector, so a hit never
                        reads far memory
Far read, last beat     a good read that met a claim installs its sector. A failed one
                        leaves it to be dropped by the owner (E7)
Far write               it pays one owed write-back. Otherwise it is a write-around, which
                        for a resident superblock must carry a version whose AW came
                        before the allocation, or follow a failed fetch (E7)
======================  =================================================================

A claim must be met within 8,192 cycles or be withdrawn by a tag write. When
the ports are idle, every present sector is installed, no claim is left and
no write-back is owed.

1.4 Tag probe
-------------

dv/tb/tag_probe.sv binds two monitors. One is bound to the tag update buffer
of each slice and reports every write that the effects stage makes into it
(section 2.3.4 of the architecture), with its set, way and entry and whether
it comes from a maintenance lookup or initializes a way of a grow. The other
is bound to every instance of the one-port RAM wrapper, and those of the
100-bit wrappers in each slice and way report every write, which is a drain
of the update buffer or the initialization after reset. No RTL file is
changed. The C++ side takes the writes by slice, set and way and does not
depend on where the monitors are bound.

dv/tb/park_probe.sv binds a third monitor to the tag pipeline of each slice.
It counts the maintenance lookups placed in the maintenance park, the park
head's cancels and passes, and the eviction credits returned to the slice.

A drain is taken ahead of the effects-stage writes of its cycle, because it
loads its entry in the cycle before. It must carry the newest entry that the
effects stage wrote to its set and way, or an invalid entry with no sector
bits where there was none since reset, and it must come within 72 cycles of
the oldest write that it carries. When the ports are idle every RAM entry
must equal the newest effects-stage entry.

Every RAM entry is decoded with the SECDED code of the tag entry given in
section 7.1 of the specification. The entry written by the write that took
an injection is the one that does not decode clean. It must differ from a
good entry in tag bit 0 alone, or in tag bits 0 and 1 for a double flip
(section 13.8), an injection of that width must be armed in its slice, and
the entry is restored before it is checked. The ERR_INJ_TAG setting is
followed as section 13.8 gives it: every write replaces it in both slices, no
entry written in the cycle after PREADY may be corrupted, and from the cycle
after that an armed injection must be taken by the next tag write of its
slice. The initialization after reset (a drain with no effects-stage write
since reset) and the writes of a grow (flagged by the effects stage) take no
injection and must not be corrupted.

In a DRAM-tag build a line fill writes every way of the set it installs. A way
with a bit in an uncorrectable word of the home block, which only a near
injection can leave there, must be installed as an entry that does not
decode (specification, E9), and such an entry needs no tag injection. Its set
is named by its own line tag or by a way of the same install that decodes.
The superblock stays in the model until a lookup of the set first writes the
way, and that write must invalidate it with no write-back owed (E2). A clean
line that is replaced takes the entry away unread, so the home keeps the bad
word and the next install repeats the case.

1.5 Exemptions
--------------

The cases below cannot be decided from the ports and the tag writes. The
testbench lets each one pass, counts it, and prints the count per kind at the
end of every top-level test. A directed eviction, clean or way power test
(a name that contains evict, victim, clean, shrink, shutdown, maint or walk,
and dr01 and dr07) fails if any count is above zero.

===============  =============================================  ===============================
Kind             Case let pass                                  Reason
===============  =============================================  ===============================
late_request     a far read of a present sector whose only      the tag writes do not name the
                 request looked up before the sector became     request that a far read serves
                 present completed within 4,096 cycles before
ways_changed     the way rules of an allocation within 64       the specification gives no cycle
                 cycles after a way mask or way power change    from which new way settings
                                                                apply to allocations
poison_unplaced  a poisoned DRAM word in a way that holds no    no version of a superblock can
                 valid entry, judged by the DRAM model alone    be named for it
ue_owner         an allocation above a lower way that an        the fill or merge that owned
                 uncorrectable tag error invalidated, once      the way finishes in DRAM, and
                 the superblock that left it has no far read    no port shows when (E2)
                 open
===============  =============================================  ===============================

An allocation above a lower way that a clean-invalidate emptied is decided
by the rule of section 5.3. The testbench takes the B handshake of the last
write-back as the cycle after the far model raised BVALID, because BREADY is
high, and the arbitration stage of the allocating lookup as four cycles
before its effects-stage write is seen. It adds one cycle to the delay for
each other superblock of the slice that left its way with its last
write-back acknowledged, or with none owed, in that window, and treats the
way as still owned while a host burst to the superblock that left it, with
its address handshake before the end of that delay, is open. A way emptied
by a clean-invalidate that owed no write-back is allowed from its
invalidating tag write, and is treated as still owned while a host burst to
the superblock that left it, with its address handshake before that write,
is open, because such a burst may have waited with the clean-invalidate for
an owner of the superblock.

1.6 Channel probe and read hits
-------------------------------

dv/tb/chan_probe.sv binds a monitor to each channel scheduler. It reports the
requests taken at the scheduler's request interface, the read beats it offers
to the slice and the commands it issues, and the testbench matches each RD
and WR to its request by the rules of section 10.5 of the specification. No
RTL file is changed. A command that matches no queued request fails, and so
does a request that waits past its limit, whether it is served later or
not. A request's wait in the slice's output queue ahead of the scheduler is
not measured, because the probe sees only the scheduler's ports. The
synthesized netlist has no scheduler to bind to, so make gls-smoke prints
that the T_CH check is skipped (not run with this check).

T_CH is computed from the registers that the test has written, with P as
section 10.2 of the specification gives it. A REF_CTRL write that lowers P
opens a window in which T_CH takes the highest P since just before the
lowering. The window ends at the first DRAM tick after which every debt of
every channel is within the new P + 1, and the log notes that tick. A tick
is seen as the debt sum of a channel rising by 16, with a refresh of the same
edge counted back, so a tick that a channel spends in self-refresh does not
end the window. Each request is held to the larger of the T_CH at its
arrival and the T_CH in force, so a request that arrives inside the window
keeps the old P.

The read-hit bound of section 10.5 is checked on reads that the testbench
can classify with certainty. At the AR handshake every sector must be
present and installed in the reference model since an earlier cycle, with no
far read of it open, in a superblock resident since an earlier cycle. The
read is judged 256 cycles after its last beat, so that a departure through the tag update buffer is seen first. Its superblocks must
then still be resident from the same allocation, it must have returned OKAY,
and no host write may have been open on its slices or its port while it was.
Its slices must have seen no far AR, AW or W VALID, no far transfer open and
no maintenance or way power command running from T_CH + 64 cycles before
the AR handshake until it is judged. That lead stands for the rule that no
request of the slice waits for a far transfer, which the ports do not show,
because far work left queued behind a victim read-out or a fill write is
released within T_CH. A command counts as running from its write until a
read of MAINT_STATUS or WAY_PWR_STATUS shows it idle. Every earlier read of
the port that completed before the read must have been checked too. Each log
gives the number of present reads left out for each of these reasons.

A read hit in a slice with far traffic is not held to the bound. It can wait
for far request queue places, tracker entries and wait-store entries that
misses of other superblocks hold until their far transfers end (C24 and C25
of the specification), and behind earlier reads of its port that miss,
because the port may return bursts of different IDs in AR order. The random
tests keep far traffic running, so their read hits are held only to the
joint bound of section 10.4.

1.7 Power watch
---------------

dv/tb/power_watch.h follows the four channels at their DRAM pins and holds
each idle channel to the power-down rule of section 11.6 of the
specification. It reads the refresh debts in the DRAM models and sees the
requests entering each channel queue through the channel probe (1.6), the
host address handshakes and the far reads. pd_idle_refresh_rand runs it from
its first phase to its last.

A channel is idle while its queue is empty, no host burst with a sector on
the channel waits for admission, and the data beats of its last RD and WR
are over, t_rl + 2 and t_wl + 2 cycles after the command. A burst waits from
its address handshake until the channel has taken a request or a far read has
been issued for each of its sectors on the channel, or until it completes.
The idle count starts when the last of these ends, and again at each PDX or
SRX and at each write of PD_CTRL, SR_CTRL or REF_CTRL. The channels are seen
to count their idle cycles from the admission of the last request for them,
which the ports do not show, so the watch counts from the end of the wait.

A NOP cycle t of a powered-up channel is judged when the channel is idle,
the initialization has ended, pd_enable is set, no bank owes more than P
refreshes and self-refresh is not due. Self-refresh counts as due from
sr_idle - 8 idle cycles after the queue and the data beats last ended, with
sr_enable set. The cycle fails when t > max(I + pd_idle, S) + 8, where I is
the first cycle of the idle count and S the latest end of the spacings of the
commands already issued. S lets through the refreshes that section 11.5
allows an idle channel before PDE, with the waits of section 11.4. The slack
of 8 cycles covers the lag of the pins and of the idle count behind the
queue and the admission. The spacings are listed below.

=======  ===================
Command  Spacing
=======  ===================
ACT      max(t_ras, t_rcd)
RD       t_rl + 2
WR       t_wl + 2
PRE      t_rp
PREA     t_rp
REFAB    t_rfcab
REFPB    t_rfcpb
PDX      t_xp
SRX      t_xs
=======  ===================

A run of NOP cycles fails once, and is printed when it ends with its open
rows, its debts and the commands and port events around it. The watch also
counts the powered-up cycles of each channel, the idle ones, the judged ones
and those past the rule. It counts separately the cycles that would be past
the rule if an admission did not restart the idle count. The specification
does not say that it does, and these cycles are the cost of that restart.

2. Checks
=========

The checks below run in every test. A failure is printed with its cycle, and
the test ends with the line "<test>: N passed, M failed".

=====================  ======================================================================
Check                  Rule
=====================  ======================================================================
Read data              each read sector request returns one allowed version (1.2)
FIXED reads            every beat of a FIXED read repeats the first (section 3.2)
Far writes             each carries a newer version of its sector, with WUSER exactly on
                       the beats that hold a poisoned word of that version
Final image            after a whole-cache clean, far memory equals the model on every
                       sector touched, and holds poison on every beat with an unknown
                       word
Clean guarantee        in the directed clean tests, at completion far memory holds, for
                       every sector in scope, the newest version whose B came before
                       the command or a later one (section 8.3)
Host protocol          R and B hold VALID and payload until READY, RID and BID match an
                       open burst, read data per ID in AR order, RLAST on the last beat
                       only, B only after the last W handshake, RRESP and BRESP OKAY
                       unless the test expects an error and checks the code itself
Far protocol           AR, AW and W hold until READY. Reads are one sector (ARLEN 1,
                       ARSIZE 5, INCR, aligned) with an ID not open, at most 64 open.
                       Writes are 1 to 4 sectors inside one superblock (AWLEN 1, 3, 5
                       or 7, AWSIZE 5, INCR, aligned) with an ID not open, at most 32
                       open. W beats follow AW order and never lead their AW, WLAST
                       on the last beat. No read and write of one sector are open
                       together (section 12.3). RREADY and BREADY are high from
                       cycle 1 after reset
DRAM                   zero DramChannel violations, and no read of a location that was
                       never written. Every word written carries the check bits of
                       its data under the code of section 7.1. They are XOR 0x03
                       (poison) only on a word that the DRAM model holds
                       uncorrectable before the write and that the model holds
                       poisoned in a version whose AW came earlier (E5). Only the
                       first word of the WR that an armed near injection falls on
                       carries the check bits of its unflipped data, and it must
                       (section 13.8). A WR in the cycle after PREADY may take the
                       earlier setting, the new one or none. No word of a tag row
                       is written poisoned
Reset                  from the second reset cycle every host READY and VALID, every far
                       VALID and READY, PREADY and o_irq are low, and every channel
                       holds o_dram_rst_n low with NOP and no write data (section 9.1).
                       o_dram_rst_n is high in cycle 1
Initialization         ID and CONFIG read correctly, MAINT_STATUS.init clears by cycle
                       NUM_SETS + 16, and no host READY rises while it is set
APB                    every transfer has exactly one wait state (section 13.1)
Maintenance            the clean is accepted, completes with done and maint_done, o_irq
                       follows, and IRQ_STATUS clears on a write of 1
Completion bound       every burst completes within the joint bound of section 10.4 for
                       its own writes ahead, plus the cycles in which the testbench held
                       a ready low. A failure names the ID, address and age
Far reads              a far read of a resident superblock meets a claim of the tag, or
                       serves an open request to the sector that met it before the
                       sector became present (1.3). So a hit never reads far memory
Write-backs            a far write pays a write-back owed by an eviction or a clean, or is
                       a write-around (1.3). Every sector that the tag shows dirty when
                       its superblock leaves, or that a clean's tag write clears, is
                       written once, and none is owed when the superblock is allocated
                       again or when the ports are idle
Allocation             a superblock is never allocated while resident, lands in an
                       enabled way that some partition allows, and not above a lower way
                       that every partition allows and that is invalid and not owned
                       (section 5.3) at the allocating tag write
Tag entries            every effects-stage tag write follows the rules of 1.3, and every
                       drain carries the newest effects-stage entry within 72 cycles
                       (1.4)
Tag backdoor           once the ports are idle, before and after the final clean, every
                       enabled way of every set was written since reset and equals the
                       newest effects-stage entry, no superblock has two entries, dirty
                       sectors are present, every present sector is installed, and
                       residency, present and dirty sectors equal the model. Each entry
                       is compared after SECDED correction, a corrected entry is counted
                       and must hold the single flip of an injection, and an
                       uncorrectable one must hold a double flip or come from an E9
                       install (1.4). A home block is read with its single-bit words
                       corrected (E10), and a way with a bit in an uncorrectable word
                       of it is left out while its superblock stays placed. After the
                       clean no sector is dirty
Exemptions             the count of each kind of 1.5 is printed, and it must be zero in
                       the directed eviction, clean and way power tests
Progress               a run in which no host response arrives for 100,000 cycles while
                       requests are open is stopped as a hang
Channel requests       every request taken by a channel scheduler gets its RD or WR within
                       T_CH (section 10.5 of the specification, 1.6), and every RD and WR
                       has a request
Read hits              every read classified by 1.5 returns its last beat within the bound
                       of section 10.5, plus the cycles in which the testbench held a
                       ready low
=====================  ======================================================================

Each log of a top-level test ends with a line that gives the number of
channel requests checked and the largest wait as a fraction of T_CH, and one
that gives the number of read hits checked out of the reads present at their
AR handshake and the largest latency as a fraction of its bound. make test
writes them to the test's log in the build folder (build/test/NAME.log).

make test with seed 1 was run on the 85 top_small tests and on
lat_open_row_hit, lat_closed_bank_hit and stream_resident_4port, and all
passed both checks. The largest channel wait was 446 cycles, 0.102 of T_CH
(rand_small_mixed), and no other test passed 0.1. Read hits were checked in
14 of these tests, up to 17,219 in refresh_row_hit_stream, and the largest
took 325 cycles, 0.021 of its bound (age_cap_bank_conflict). The random tests check no read hit, because
their far traffic never stops. Each check was shown to fail on a copy of the
testbench with its bound divided by 100 (refresh_row_hit_stream). The
other top_full tests and the top_twin tests were not run with these checks.

The completion bound is computed from the formulas of section 10.4 with the
registers that the test has written and with L_far equal to the far model's
longest latency plus 128 cycles of R queueing. Its T_CH terms take P as in
1.6. It is computed again only when a timing, SCHED_CTRL or REF_CTRL register
is written, the window of a lowering ends or the far model's latency settings
change. A burst is checked while open
and again when it completes, and each log ends with its longest burst and the
bound of a one-sector read with no write ahead. That bound is over 100,000
cycles, so in practice the progress check finds a hang first.

The joint bound is still 35 to 100 times the longest burst of the random
tests (161,669 cycles in rand_features, whose longest burst took 1,678 to
4,581 cycles with seeds 1 to 3, make test).
With the default registers and L_far = 200, six drains of the far write
backlog (D_W, 13,936 cycles each) make up two thirds of T_0*: four through
the owner waits of T_0* and T_REL*, and two through the far reads of T_0* and
T_REL*. Nine channel terms (T_CH) make up most of the rest. None of these
waits has been shown to exclude another, so the bound has not been
tightened.

3. Tests
========

The tests are run lines in dv/tests.list. Functional tests use the harness
top_small (NUM_SETS = 32), so that a few hundred superblocks cause evictions,
and performance tests use top_full (NUM_SETS = 16384). Every test starts from
random initial state (the seed of the run also seeds the initial values), and
every test ends with a whole-cache clean and the comparison of far memory.
Each random test runs on seeds 1, 2 and 3, as rows named with the suffixes
_s2 and _s3 (for example rand_small_mixed_s2), with random back-pressure on
the host R and B channels and the far AR, AW and W channels, and random far
latency. make regress runs them on more seeds (section 11.1).

=====================  ===========  =========================================================
Test                   Harness      Covers
=====================  ===========  =========================================================
smoke_write_read       top_small    one allocating 128-byte write and a read of it
rand_small_mixed       top_small    1,500 random bursts per port over 384 superblocks with
                                    six hot ones, random back-pressure on every channel and
                                    far latency of 60 to 180 cycles. Requires evictions
rand_bursts            top_small    1,200 bursts per port, mostly narrow, unaligned, WRAP
                                    and FIXED, sparse strobes, 256 IDs, exclusive accesses
rand_features          top_small    random bursts on four ports over 96 superblocks per
                                    slice, mixed with range and whole-cache clean and
                                    clean-invalidate, way shrink to two or one ways and
                                    grow, random way masks, failing far reads and writes,
                                    and tag and near-data injections (see below)
reset_mid_traffic      top_small    reset with reads and writes open on every port, reset
                                    during the tag initialization, and an AXI and an APB
                                    access in the first cycle after each reset
lat_open_row_hit       top_full     unloaded read hit to an open row, first beat against
                                    10 + t_rl cycles, and no ACT
lat_closed_bank_hit    top_full     unloaded read hit after the row idle time, against
                                    10 + t_rl + t_rcd with an ACT, and the same from
                                    power-down
lat_hit_refresh_owed   top_small    read hits that wake a channel owing refreshes it may
                                    still postpone, eight to closed banks against
                                    10 + t_rl + t_rcd and eight to open rows against
                                    10 + t_rl (see below)
row_wake_open_row      top_full     read hits that wake a channel from power-down with
                                    their row open after 40 to 250 cycles, with and without
                                    a refresh tick in power-down, against 10 + t_rl with no
                                    PRE or ACT of the bank (see below)
row_idle_arrival       top_full     read hits whose AR handshake comes 15 to row_idle + 14
                                    cycles after the RD that opened their row, at row_idle
                                    32 and 24, so that the idle time runs out before,
                                    during and after the read's arrival (see below)
pd_refresh_open_row    top_full     writes that wake a channel owing 0 to 4 refreshes, with
                                    a tick after the WR. PDE must follow pd_idle with the
                                    row open and the refreshes owed until a tick forces
                                    one, or the REFABs where the row closes first (see
                                    below)
pd_idle_refresh_rand   top_small    twelve phases of sparse traffic with idle gaps of up to
                                    3,500 cycles under random refresh, power-down, row
                                    idle, self-refresh and far latency settings, with the
                                    power watch of 1.7 on (see below)
stream_resident_4port  top_full     four ports reading resident 128 KiB regions in
                                    512-byte bursts, bandwidth against 85% of the four
                                    channels' peak with refresh running
stream_pow2_spacing    top_full     the same with the regions 1 MiB apart. Every channel
                                    must carry at least 10% of the column reads
=====================  ===========  =========================================================

lat_open_row_hit takes eight samples and leaves out a sample when a refresh
or a self-refresh exit on its channel came within t_rfcab + t_xs cycles before
the read or during it, because a refresh between the two reads closes the row.
lat_closed_bank_hit takes 16 samples per case with self-refresh turned off,
because a channel left idle between its samples would otherwise be in
self-refresh. A sample is left out when, before its first beat, its channel
issued a REFAB less than t_rfcab cycles before the read was submitted, an SRX
less than t_xs before it, a REFPB to the bank of way 0 less than t_rfcpb
before it, or any REFPB less than t_rrd before it. Way 0 is the bank of the
sample, because an empty set allocates its lowest way. Before each power-down
sample the test waits until the channel is in power-down again, because every
forced refresh takes it out for a while. At least four samples must remain in
every case. The streaming tests warm up for 3,000 cycles and measure over
30,000.

lat_hit_refresh_owed turns self-refresh off and finds the refresh ticks as
the debt sum of a DRAM model rising by 16. Each round reads sector 0 of one
resident superblock per channel 300 cycles after a tick, so that every
channel pays what it owes and powers down again. A closed-bank round then
lets two ticks pass, so every bank owes one or two refreshes, none forced,
because no debt falls below -1. An open-row round sets row_idle to 255 and
reads sector 0 again 140 to 110 cycles before the next tick, while nothing
is owed, so the row is still open when that tick falls during power-down.
The measured reads follow the tick by 6 cycles and more, 60 cycles apart
(30 for open rows), and each must find its channel in power-down since
before the tick, with a debt of at least one. Eight reads of each kind must
reach the case. The test prints the DRAM commands from each AR handshake to
the first R beat. It runs on top_small, because the number of sets changes
no channel timing, and the initialization and final clean of top_full would
add about 90 processor seconds.

In a DRAM-tag build lat_hit_refresh_owed adds four rounds of two superblocks
X, one per slice, whose blocks are taken out of their lines by a range clean
of a partner Y, as in dt4g_fetched_block_hit. After the reads that pay the
debts and the clean, a read of X in mid-interval, with nothing owed, gives
the latency without a tick. The block is taken out again, and a read of X
after the next tick, with the data and home channels asleep through it and
owing, may take no longer.

row_wake_open_row turns self-refresh off and sets pd_idle to 16. Eight
resident superblocks, two per channel on different banks, serve six rounds of
one read per channel. Each round writes a new sector of each superblock whole
with AWCACHE 0xF, which leaves its row open, and every channel then powers
down. The reads follow one at a time, so each is alone in the block. Three rounds keep clear of the refresh ticks and plan 40 to 250
cycles in power-down. The other three start their writes 120 to 200 cycles
before a tick and read from 8 cycles after it. Clearing pd_enable does not
wake a channel, so before each round power-down is turned off and one read per
channel wakes it until no bank owes a refresh. Each read must find its channel
in power-down since its PDE with the row open. No PRE or ACT of its bank may
come before its first beat, which must come within 10 + t_rl cycles of the AR
handshake (specification, sections 11.8 and 15). A sample is left out when a
bank of its channel owed more than P refreshes during it, because a forced
refresh may then come first. At least eight samples with a tick and eight
without must be kept.

row_idle_arrival turns power-down and self-refresh off. A read of sector 1
opens the row, and a read of sector 2 of the same superblock follows with its
AR handshake 15 to row_idle + 14 cycles after the opening RD, at row_idle 32
and then 24. A PRE of the bank on the pins up to AR + 1 was chosen before the
slice announced the read, so that read is a closed-bank hit. It must issue one
ACT of its row and return within 10 + t_rl + t_rcd cycles, plus the part of
t_rp that a PRE at AR or AR + 1 leaves past the ACT of cycle 6 (architecture,
section 2.7). Every other read must issue no PRE or ACT of its bank and return
within 10 + t_rl. Samples are left out by the refresh rules of
lat_closed_bank_hit and for debts above P. Each setting must keep at least
four samples of each kind.

pd_refresh_open_row turns self-refresh off and keeps ref_postpone at 8. It
uses the eight superblocks of row_wake_open_row in 14 cases. Each case starts
with every channel in power-down, every row closed and nothing owed, lets 0 to
4 ticks pass, and writes one sector per channel whole with AWCACHE 0xF, timed
so that the WR comes 2 to 26 cycles before the next tick. No command may come
in power-down before the write, and from PDX to the WR only the ACT of the
write and REFPB of other banks may come.

Ten cases sweep pd_idle from 8 to 24 and row_idle from 120 to 255, so the row
is still open when the idle count ends. The first has pd_idle 17, row_idle 181,
nothing owed and the tick 11 cycles after the WR on channel 0. No command may
come between the WR and PDE, and the row must be open at PDE with the tick's
refresh still owed. PDE must come 0 to 2 cycles after the later of the pd_idle
cycles that follow the last write beat and the t_rfcpb of a REFPB before the
WR (specification, sections 11.4 to 11.6). The two cycles allow one to choose
PDE once the count ends and one for the choice to reach o_dram_cmd. In two
cases the test then waits for the forced refresh. The channel must stay in
power-down until the tick that takes a debt to P + 1, and issue PDX from the
cycle before that tick, because its count leads the DRAM's by one. It may then
issue only PRE, PREA and refreshes, each at most 2 cycles after the wait of
the command before it ends, and PDE likewise with every row closed and nothing
owed.

The other four cases set row_idle to 8 to 32 and pd_idle to 64 to 600, so the
row closes for idleness first. The refreshes after the PRE must be exactly the
REFAB and REFPB that section 11.5 gives for the debts at the PRE. The first
must come at most 2 cycles after t_rp, 64 cycles from PDX and the t_rfcpb of
any earlier REFPB have all run out, each later one within 2 cycles of the end
of the wait of the one before, and PDE within 2 cycles of the end of the last
wait or of the idle count, whichever is later. All 56 samples must reach their
case.

pd_idle_refresh_rand writes four sectors of four resident superblocks per
channel and then runs twelve phases. The first phase sets pd_idle 17 and
row_idle 181, with ref_postpone at 8 and self-refresh off, so that a row
that a write opens outlasts pd_idle by far. Each later phase draws
ref_postpone from 0 to 8, pd_idle from 1 to 600 with pd_enable clear in one
phase in ten, row_idle from 4 to 40 or from 120 to 255, self-refresh on in
two phases in five with sr_idle from 200 to 3,000, far latency of 90 to 150
or 400 to 1,500 cycles and prefetch on or off. A phase that lowers
ref_postpone by four or more first lets the channels sleep for 4,000 to 9,000
cycles with self-refresh off, so that the lowering leaves debts to repay.
The settings are written while the ports and far memory are quiet
(specification, section 13.5). Each phase then makes 10 to 16 actions with
gaps of 4 to 3,500 cycles: full-sector writes with every hint to resident
rows, reads of resident sectors from open rows or closed banks, runs of three
row hits, allocating read misses, sparse-strobe writes of absent sectors,
full-sector writes into new rows and range cleans of one resident
superblock. Every run that the watch flags fails. The test also fails
unless at least eight judged PDE come with a row open and a refresh owed, two
with a far read of the channel open, and one lowering leaves a debt above
the new P + 1.

The test runs on seed 1 in make test, on each seed of make regress, and as
pd_idle_refresh_rand_dts on top_dt_small in make test-dt. Seeds 1 to 3 and
the _dts run pass with no run flagged, and
the latest PDE that ended a judged run came 2 cycles after
max(I + pd_idle, S). On the channel scheduler as it was before sections 11.5
and 11.6 let PDE pass a refresh that may still be postponed, the three seeds
flag 35, 17 and 54 runs and the _dts run 47. Most of them keep an open row
powered up until its PRE at row_idle. The others wait out the 64 cycles
after an announced request before a REFAB or REFPB, or stay up until the
next request. The watch was also put in every test for one run of the 13
top_small and top_full tests whose names hold pd, power, sr\_, ref, wake,
energy or idle, and flagged no run.

rand_features runs 14 random actions per seed and then one of each kind of
error, a far error phase and a way power cycle. Bursts stay inside their
superblock, so a pool of one slice never reaches the other. For a tag or
near-data injection the traffic moves to the other slice, and the test waits
until the injected slice has no request open and its far port is idle. It
then writes a fresh superblock with partition 15, whose mask always keeps
four ways, finds its way in the DRAM model, arms the injection, and makes the
write that takes it. A double tag error must give SLVERR to the read that
finds it and lose the superblock's dirty data, and a single one must be
corrected. A double near error must give SLVERR to the host read and be
written to far memory poisoned by a range clean of the superblock, and both
near reads are counted. The log is checked exactly after each injection
unless a far error came in between, or a failing far read was still open when
the log was cleared, because its error is logged when its data returns. A host read may get SLVERR only on a
sector whose far read failed while the read was open. At the end every
error counter must equal the count of events seen at the ports, and the
interrupt bits of every kind seen must be set. Range and whole-cache
maintenance is checked with the clean guarantee of section 8.3, and no ACT
may open a row of a removed way from 2,000 cycles after a shrink.

Every run has a limit in processor seconds, given by its timeout line in
dv/tests.list (600 where none is given). It counts every process of the run,
so a slow or loaded machine makes a run longer but does not end it. A run that
reaches its limit fails as a time-out, and one that uses no processor time for
900 seconds is ended as hung and fails the same way. The cycle watchdog of
each testbench is separate from these limits.

3.1 Directed tests
------------------

The directed tests run on top_small with quiet host and far timing unless
stated. Each one keeps every check of section 2 live and ends with the
whole-cache clean and far image comparison. Partition 1 is given the way mask
0x1 where a test needs one allowed way. The review cases are named after
their rows in doc/design_review.rst.

================================  =========================================================
Test                              Covers
================================  =========================================================
dr01_victim_new_row_write         one allowed way, 16 allocations that each write sectors
                                  k to k+3 of a new superblock while the victim holds
                                  dirty sectors k to k+3, half of them issued without
                                  waiting for the previous B. The victim is read back from
                                  far memory after each round (C9)
dr02_rmw_victim_race              24 partial-word write hits, each with an allocating read
                                  miss to the same set from another port at -3 to +7
                                  cycles, one allowed way (C11), then a read ordered after
                                  the B of the write
dr02_rmw_clean_race               16 partial-word write hits with a range clean or
                                  clean-invalidate of the superblock at -2 to +5 cycles.
                                  Checks the clean guarantee (C15)
dr03_retry_queue_order            slice 0 filled with dirty data, 24 to 62 allocating
                                  misses with far reads slowed to 1,200 cycles and far
                                  writes held, then an allocating read and a write-around
                                  of one sector from two ports. Reads after the write's B
                                  must return it (C25)
dr04_hazard_reader_starvation     port 0 rewrites one sector with full and sparse writes
                                  while port 1 reads it, three times. The read must
                                  return a version whose AW came no later than 32 cycles
                                  after its AR, because newer writes are admitted after
                                  it (C20)
dr06_poison_partial_write         double-bit near injection, partial write into the bad
                                  word (OKAY, word stays poisoned), reads of the other
                                  bytes of the word and of the sector (SLVERR), eviction
                                  with WUSER on beat 0 only, far read of the poisoned
                                  sector (SLVERR), and a whole write that heals it.
                                  Checks ERR_CNT_NEAR_UE, ERR_CNT_FAR_RD, the error log
                                  with its overflow bit and near_ue
dr07_clean_waits_write_around     write-around with far AWREADY held low, then a range
                                  clean and a whole-cache clean. Each must stay busy for
                                  3,000 cycles and complete only after the far B (C13)
dr15_clean_snapshot_wait_list     one allowed way, an eviction of 32 dirty sectors with far
                                  writes held, a full write into a new superblock whose
                                  victim is dirty, and a whole-cache clean issued after its
                                  B. Checks the clean guarantee
dr16_poison_pattern               each of the eight words of a sector poisoned by
                                  injection in turn, rewritten partly six times with
                                  random data and read after each write (SLVERR), then
                                  healed. Checks the DRAM copy of each injection and
                                  ERR_CNT_NEAR_UE
dr17_bypass_read_order            40 pairs of same-ID bypass reads with a write-around of
                                  the sector between them, far latency 30 to 400 cycles.
                                  The second read may not return an older version (C7)
dr18_maint_share                  four ports reading resident data, 4,000 cycles without
                                  and 4,000 cycles with back-to-back whole-cache cleans.
                                  Host lookups and R beats per cycle must keep 80% of their
                                  rate, and at least two cleans must complete (C17)
dr27_maint_share_drains           one way enabled and filled with clean data, then ports 0
                                  and 1 on slice 0 and ports 2 and 3 on slice 1 with
                                  one-beat writes that each set a new dirty bit in another
                                  set, so each needs a drain of its own. A grow to four
                                  ways starts after 600 cycles. SL_LOOKUP of each slice
                                  over 600 cycles inside the grow must reach 7/16 per cycle
                                  (C17, T_SLOT of section 10.2) less four lookups, because
                                  the update buffer may hold up to eight more entries at
                                  the start of the window than at its end. No write may
                                  miss, and the grow must complete
dr29_maint_turn_closed            the write stream of dr27_maint_share_drains during three
                                  grows from one way to four, each started at another
                                  offset into the stream, with a shrink to one way and a
                                  whole-cache clean between them. Every lookup of the grow
                                  writes a tag, and the grow of 3 x NUM_SETS lookups per
                                  slice must complete within 16 cycles per lookup plus 64
                                  (sections 8.4 and 8.5 of the specification), before the
                                  stream runs out. No write may miss
dr27_clean_share_new_entries      the write stream of dr27_maint_share_drains over way 0
                                  with ways 1 to 3 holding a clean range of 128
                                  superblocks, and a range clean-invalidate of that range,
                                  so every walk lookup writes a tag. Over 640 cycles inside
                                  the walk, the host lookups (SL_LOOKUP) and the tag RAM
                                  writes of way 0 seen by the tag probe must fill at least
                                  n - ceil(n / 8) - 2 of the n cycles, the slots that
                                  maintenance leaves (architecture, section 2.3.5). The
                                  drains counted by the probe take the place of an
                                  allowance for the buffer at the window edges. No write
                                  may merge or miss
dr27_clean_share_head_merge       ports 0 to 3 write sectors already dirty, which write no
                                  tag and keep S0 busy, so drains fall only on the phase of
                                  the maintenance turns. Every 24 cycles a train of eight
                                  writes, eight cycles apart, sets new dirty bits in one
                                  way-0 superblock, with its start moved by one cycle per
                                  train, so some merge into the head in its drain cycle in
                                  a turn (seen as two drains of one entry in a row). Over
                                  the whole range clean-invalidate, host lookups plus the
                                  drains of host entries, less the drains made useless in
                                  a turn, must reach n - ceil(n / 8) - 2, and at least one
                                  such merge must be seen
dr27_turn_pending_replays         the stream of dr27_clean_share_head_merge, and every 48
                                  cycles an allocating read of a fresh superblock into way
                                  3 (partition 1) with 24 reads of its sector behind it,
                                  which replay back to back when the fill is done. A range
                                  clean-invalidate of 40 lookups per slice must complete
                                  within 16 cycles per lookup, plus r - 8 cycles per run
                                  of r replays, one cycle per drain of a host entry, one
                                  more run and 32 cycles. Half the runs must have replayed
dr27_turn_pending_full_s0         the runs of dr27_turn_pending_replays in two sets of the
                                  even channel of each slice, with their waiters on the
                                  ports of their own slice, and the dirty write stream
                                  without the banks of those fills. Between its first RAM
                                  write and its k-th after that, the walk must not fall
                                  more than two turns plus one per host RAM write behind
                                  one turn in eight cycles unless the count stopped, and
                                  at least once it must (a turn pending past eight
                                  cycles). Its 2 k turns must reach the turns due in its
                                  n cycles less r - 7 per run of r replays, one per host
                                  RAM write and 32 cycles, less two kept turns
dr32_walk_end_replays             six range clean-invalidates of 48 superblocks (odd
                                  trials with dirty sectors) while replay runs of 24
                                  waiters every 48 cycles come from ports 2 and 3. In the
                                  cycle after o_irq rises, ports 0 and 1 present a read
                                  hit, a write hit and a bypass read in the odd channels.
                                  Each must complete within 10 + t_rl + t_rcd (plus L_far
                                  for the bypass) plus the replays still to come, 32 cycles
                                  of turns and drains and T_REF, and half the walks must
                                  end with a replay run under way
dr32_first_access_after_init      three resets, each with a bypass read and a full write
                                  into a new superblock presented from the first cycle,
                                  so both handshakes fall in the first ready cycle after
                                  the tag initialization. Each must complete within its
                                  unloaded bound of dr32_walk_end_replays plus 32 cycles
dr34_clean_merge_host_entries     the write stream of dr27_maint_share_drains over way 0
                                  with far latency 8, and a range clean of the same
                                  superblocks. A clean RAM write that clears the new dirty
                                  bit of a host write done before it, never seen in RAM,
                                  carried a host entry. Over the walk, maintenance (its
                                  lookups and the drains of the entries it opened) must
                                  take at most ceil(n / 8) + 2 slots, the host at least
                                  7/16 of the cycles in lookups less four and the rest of
                                  the slots with its drains, and one merge must be seen.
                                  Prints the open writes, B latency and far writes
clean_dirty_read_share            ports 0 to 3 read sector 1 of clean superblocks in ways
                                  1 to 3 while a range clean walks way-0 superblocks with
                                  four dirty sectors each. The reads need no hazard entry,
                                  owner or far request, so they must keep the smaller of
                                  n - ceil(n / 8) - 2 lookups and their rate without the
                                  clean less four per walk lookup. That rate is counted
                                  over 600 cycles, less one lookup for the window's
                                  edges. Prints RD and ACT per cycle of the slice's
                                  channels
clean_dirty_slice_share           default build, power-down and self-refresh off. Ports 0
                                  to 3 keep 32 one-sector read hits open over resident
                                  superblocks of slice 0, which runs f lookups per cycle
                                  alone, while a range clean walks 1,200 superblocks, one
                                  dirty sector in each of those in slice 0. From the
                                  command until the tag RAMs hold no cleaned entry dirty,
                                  the reads must keep f x (n - ceil(n / 8) - 2) lookups
                                  (8.4), and none may miss
dr35_clean_evict_credits          ports 0 to 3 write eight sectors of each superblock of
                                  partition 2 (way 1 only) over four times that way, far
                                  writes acknowledged after 200 cycles, so allocations
                                  wait for eviction credits in the retry queue. A range
                                  clean then covers one way-0 superblock with eight dirty
                                  sectors in each slice. At least one clean lookup must
                                  be parked (park probe), and the command must end under
                                  the traffic within L x T_SLOT + D x (T_OWN + T_SLOT) +
                                  T_FW cycles of 10.2, for L walk lookups and D dirty
                                  superblocks per slice (8.4)
dr37_clean_host_retry             default build, far reads of 30 to 40 cycles, run by make
                                  test-dt. Slice 0 holds 3,072 fully dirty superblocks of
                                  one range, and a range clean covers them while ports 0
                                  and 1 write, and port 2 reads, new superblocks of 16
                                  other sets of slice 0 whose ways hold dirty host data,
                                  so each request is a miss with a dirty victim. Port 3
                                  reads a resident clean superblock of slice 0 every
                                  2,000 cycles. Every request must meet the joint bound
                                  of 10.4, each read hit issued during the clean within
                                  T_0* + 2 x RB, and at least one miss must evict during
                                  the clean (DR-37). The test prints the clean's length,
                                  the longest host wait and the longest gap between host
                                  completions
dr19_tag_ue_write_release         double-bit tag injection, a write whose lookup finds it
                                  (BRESP SLVERR, dirty data of the way lost), then a write
                                  and reads of the sector, which must complete. Checks
                                  ERR_CNT_TAG_UE, the error log and tag_ue
sparse_write_absent_read          31 sparse-strobe writes to absent sectors of a resident
                                  superblock, each with a read of the sector from another
                                  port at -3 to +5 cycles (C6)
evict_prefetch_outstanding        one allowed way, a demand fill whose prefetch is held
                                  for 3,000 cycles, then an allocating write to the same
                                  set, and in a second round a clean-invalidate of the
                                  superblock as well (C10)
tag_ue_dirty_set                  four ways with dirty sectors, a double-bit tag error in
                                  way 2 found by a read (SLVERR). The dirty sectors of way
                                  2 are lost and those of the other ways survive (E2)
way_shutdown_under_alloc          random allocating traffic on four ports while the cache
                                  shrinks to two ways, to one way and grows back to four.
                                  From 2,000 cycles after each shrink completes, no ACT may
                                  open a row of a removed way. Checks WAY_PWR_STATUS and
                                  pwr_done
err_tag_ce                        single-bit tag injection, corrected with no host error,
                                  ERR_CNT_TAG_CE of 1, nothing logged, ce set but o_irq low
                                  until ce is enabled
err_tag_ue                        double-bit tag injection found by a read (SLVERR), the
                                  superblock allocated again afterwards
err_near_ce                       single-bit near injection, two reads corrected, each
                                  counted because DRAM keeps the error
err_near_ue                       double-bit near injection, two reads with SLVERR, healed
                                  by a whole write
err_far_read                      failed demand fill (SLVERR, not installed, fetched
                                  again), poisoned bypass read, and a partial write whose
                                  fetch fails and goes around (E7)
err_far_write                     far SLVERR on a write-around and on a write-back, logged
                                  with the burst address, far_wr_err (E8)
pf_stride_rule                    eight sequences of demand fills in fresh superblocks, by
                                  reads and by partial writes, with strides of -3 to +5,
                                  one out of range and one through a prefetched hit. After
                                  each access the far reads must be exactly the demand
                                  sector and the candidate of section 5.4, which the test
                                  computes from its own record of the superblock
far_write_mix                     one allowed way, 240 allocating writes into one set per
                                  slice, which evict dirty victims or go around while the
                                  way is still owned, and three ports that write around
                                  the cache and read the same sectors back after each B.
                                  Far writes take 400 cycles, so write-backs and
                                  write-arounds are outstanding together (sections 5.5,
                                  5.6 and 12.3). At least 16 evictions are required
fill_turns_channels               prefetch, power-down and self-refresh off, far reads of
                                  exactly 100 cycles, and four ports streaming allocating
                                  reads at unit stride into channel 0 of slice 0. Twelve
                                  single allocating reads of channel 1 are dropped into
                                  the stream, and the WR of each fill must follow the last
                                  R beat of its far read within 64 cycles (section 5.7).
                                  A sample with a refresh on channel 1 in between is left
                                  out, and at least six must remain
fill_hold_self_refresh            power-down off, self-refresh on with sr_idle 300, far
                                  reads of exactly 1,000 cycles, and six single
                                  allocating reads of channel 1 of slice 0, one at a
                                  time. No SRE may come on channel 1 while a fill is
                                  outstanding (section 11.6), the WR of each fill must
                                  follow the last R beat of its far read within 64 cycles
                                  (section 5.7), and the channel must enter self-refresh
                                  after each fill
model_m5_clean_waits_eviction     one allowed way holding A with sector 1 clean and sector
                                  0 dirty, far writes held, a whole-cache clean and an
                                  allocating read of B in set 31 to 28 that evicts A, the
                                  read issued 8 cycles before to 16 cycles after the
                                  command. The clean must stay busy for 2,500 cycles and
                                  complete after the far acknowledge of A sector 0, and
                                  SL_EVICT must rise by one in each trial (M5)
model_m6_far_write_hold           24 bypass reads with a 600-cycle far read, each followed
                                  0 to 11 cycles later by a write-around of the same
                                  sector. No far write may take effect while the read is
                                  outstanding, and from an offset of 2 cycles the read
                                  must return the old data (section 12.3, M6)
model_m7_prefetch_skips_hazard    one allowed way holding A, a write-around of B sector 1
                                  held at the far port, then an allocating read of B
                                  sector 0 40 to 90 cycles later. Neither a far read of
                                  sector 1 nor a rise of SL_FAR_PF may occur before the
                                  write is acknowledged, while SL_FAR_DMD and SL_EVICT
                                  each rise by one (C12, M7)
model_p2_retry_push_forward       the setup of dr03_retry_queue_order with 31, 32 and 33
                                  misses ahead of the read, and the write-around submitted
                                  0 to 4 cycles after the read, so that the write is in
                                  the compare stage as the read is parked in one of the
                                  15 trials (P2)
model_p3_retry_head_stays         the same with 40 misses ahead, so that the parked read
                                  is re-issued and parked again, and the write-around 8
                                  to 320 cycles behind it (P3)
model_p4_owner_holds_replays      an allocating read of C sector 0 with a 300-cycle far
                                  read, a second allocating read of C sector 4 waiting on
                                  it, and a write-around of sector 4 with a read of sector
                                  0 submitted 14 cycles before to 16 cycles after the
                                  fill returns (P4)
model_p5_tracker_release_forward  an allocating fill of A with a 250-cycle far read, two
                                  reads of A from two ports submitted at every offset from
                                  10 cycles before to 59 cycles after the fill returns,
                                  and a third one cycle later. Every read must complete
                                  within 20,000 cycles, a testbench limit (P5)
model_p6_plru_forward             sixteen sets of four clean ways brought to the
                                  pseudo-LRU state (0, 0, 0) by spaced hits of ways 1 and
                                  3, then hits of ways 0 and 2 from one port 0 to 7
                                  cycles apart in both orders, and one allocating read.
                                  SL_EVICT must rise by one, and the way that left must
                                  be the victim of section 5.3 after both hits (way 1 or
                                  way 3), seen through a read of each way (P6)
pf_throttle_recover               demand fills of sector 0 in fresh superblocks of one
                                  slice, whose prefetches of sector 1 are first never used
                                  and then always hit. A model of the 64-entry table and
                                  of the last 16 outcomes gives the state of the throttle
                                  before each candidate. At full rate every candidate must
                                  be fetched, while throttled one in 16 (3 to 5 of 64),
                                  and SL_PF_DROP must count exactly the dropped ones
pf_hazard_drop_not_wasted         80 candidates dropped because a write-around of their
                                  sector is held at the far port (C12), then 20 demand
                                  fills. All 20 must prefetch, and SL_PF_DROP must not rise
refresh_row_hit_stream            three ports reading one resident superblock in a loop
                                  for (P + 5) x t_refi cycles, with ref_postpone 8 and 2.
                                  The bank's debt in the DRAM model may not pass P + 1, the
                                  bank must be refreshed at least three times, and the
                                  stream must keep 0.5 R beats per cycle. The bank's next
                                  RD must follow each refresh issued after its first RD of
                                  the phase within t_rfcpb + t_rcd + 64 cycles. An earlier
                                  refresh may be a REFAB of the idle channel, which the
                                  first read must wait out (C19)
dr09_tag_ce_streaming             ports 0 and 1 read a superblock H in a loop and ports 2
                                  and 3 read superblocks on the slice's other channel, so
                                  the slice looks up in every cycle. A single-bit tag
                                  injection is taken by a write of H's absent sector 31.
                                  The R rate after it must keep 80% of the rate before,
                                  ERR_CNT_TAG_CE must count the error and not rise again,
                                  and the tag probe must see H's new entry in the tag RAM
                                  within 64 cycles of the write's B. The probe does not
                                  show the injected flip, so the write-back of the
                                  corrected entry itself is not observed
dr13_plru_order                   one set holding four dirty superblocks, 24 trials of two
                                  to eight back-to-back read hits to random ways from one
                                  port, then one or two allocating writes back to back.
                                  Each victim, seen through its far write-back and
                                  through the way of the new superblock in DRAM, must be
                                  the way that a model of the tree of section 5.3 gives
row_open_refresh_owed             power-down and self-refresh off, row_idle 255. In two
                                  rounds a fresh full-sector write on each channel opens
                                  a row about 45 or 15 cycles before a refresh tick, and
                                  a read hit of the sector follows 150 cycles after the
                                  WR. The tick must find the row open and its bank
                                  owing, the hit may issue no ACT, and the row must
                                  close between row_idle - 16 and row_idle + 64 cycles
                                  after its last column command (section 11.8)
age_cap_bank_conflict             three ports streaming row hits to one bank while a
                                  fourth reads another row of it, 16 samples with age_cap
                                  256 and 32. Each read must finish within 4 x T_SLOT +
                                  T_CH + t_rl + 16 cycles (section 10.2), and the smaller
                                  cap must give a shorter worst case (C18)
wb_behind_prefetch_full           far reads of 2,500 cycles, 80 allocating reads with
                                  dirty victims, bypass reads of all sectors of V queued
                                  behind them, V written whole and evicted (one allowed
                                  way), so that its write-backs wait behind reads of
                                  their own sectors (section 12.3), then a fill with its
                                  prefetch, a write of the prefetched sector and 16 more
                                  allocations. All 163 requests must complete
err_log_same_source               two far read errors of one slice two cycles apart, two
                                  far write errors answered back to back, and far read
                                  errors of both slices in one cycle followed by another.
                                  Every event must be counted, and the log must keep the
                                  first with overflow set
err_inj_tag_arm_hold              ERR_INJ_TAG.arm must read 1 for 800 cycles with no tag
                                  write and after a read hit, and 0 after the write that
                                  takes the corruption, which a later read then finds
err_inj_tag_cancel                a tag write of slice 1 after arm was written as 0, one
                                  after slice 0 was armed over slice 1, and one after a
                                  write of 0 that names slice 0 must not be corrupted,
                                  and the armed slice 0 must keep arm set until its own
                                  tag write. Arming slice 1 again after each of three
                                  corrupted writes corrupts the next one. ERR_CNT_TAG_CE
                                  is read after each case, and ERR_INJ_TAG after each
                                  write
dr26_router_record_order          a full write of a new sector without the allocation
                                  hint and a read of it with the hint, the read's AR
                                  about 3 cycles before to 3 after the write's last W
                                  beat, 200 times, with slow far AWREADY, 10-cycle far
                                  reads and another port reading the slice. No far AR
                                  of a sector may come while a far write of it is open
                                  (section 12.3), and a read after the write's B must
                                  return the write
inv_read_behind_walk              64 superblocks of slice 0 written whole and cleaned. Three
                                  ports stream read hits over them while port 0 reads one
                                  of them sector by sector without the allocation hint, and
                                  a range clean-invalidate of that superblock is issued, 8
                                  times. Reads behind the walk miss and bypass (C14, L8),
                                  and every read must return the data
clean_rewrite_behind_writeback    X with sector 22 dirty, a range clean of X held at its
                                  far write, and a full write of sector 22 from another
                                  port that must wait for it (section 8.1). A second range
                                  clean must write the sector back exactly once, and far
                                  memory must hold every write acknowledged before each
                                  command (section 8.3)
pf_drop_behind_write_around       a write-around of sector 1 of X held by a 300-cycle far B,
                                  then a partial write of sector 0 that allocates X with
                                  prefetch on and a 2,000-cycle fetch, and a read of sector
                                  5 800 cycles later. The prefetch of 1 must be dropped
                                  (C12), so far memory sees no read of it
dr20_evict_read_after_write       one allowed way holding X with sector 5 clean. A full or
                                  partial write hit of sector 5 meets an allocating read
                                  that evicts X, or a range clean of X, and a read hit of
                                  sector 5 meets an allocating full write of the same
                                  column, each at offsets of -4 to +10 cycles. The
                                  write-back must carry the write, and the read must
                                  return X's data
dr20_clean_after_write_hit        X with sector 5 clean, a write hit of it and a range
                                  clean-invalidate of X written over APB from 41 cycles
                                  before to 15 cycles after the write's last W
                                  handshake, alone and with read or write hits from two
                                  other ports to X's channel, then a read of X from far
                                  memory, which must return the write. Prints how often
                                  the clean's RD of the column came ahead of the write's
                                  WR (the DR-20 case) or within 16 cycles after it
dr20_read_hit_new_row_write       cache shrunk to one way, X with sector 5 clean, a read
                                  hit of it and an allocating full write of sector 5 of
                                  Y in the same set, -6 to +12 cycles apart, alone and
                                  with read or write hits from two other ports to the
                                  channel. The read must return X's data. Prints how
                                  often Y's WR came ahead of the read's RD (the DR-20
                                  case) or within 16 cycles after it
dr21_replay_cancel_order          a dirty victim Y held by far writes of 3,000 cycles, with
                                  an allocating read, a write-around and a read of Y
                                  waiting on it, while 0 to 48 allocations with dirty
                                  victims use up the eviction credits. All must complete
dr22_tag_ue_stale_word            a double tag injection armed while 24 writes hit X back
                                  to back and three ports keep the slice busy, six times.
                                  An error that a lookup finds loses X's dirty data (E2),
                                  and ERR_CNT_TAG_UE must equal the SLVERR responses to
                                  X. The ports cannot tell a lookup that forwarded X's
                                  entry from one that read the RAM word, so that rule is
                                  left to the tag pipeline's own assertion
dr23_tag_ce_stuck_bit             a single tag injection re-armed before each of 50 reads
                                  of X, so that every corrected write-back is corrupted
                                  again, with reads of other sets on three ports. Each
                                  read of X must be OKAY and add exactly one to SL_LOOKUP
                                  and to ERR_CNT_TAG_CE
model_p8_s1_tag_forward           two lookups of one set submitted -3 to +6 cycles apart:
                                  a write hit that sets a new dirty bit and a read of the
                                  sector or a write of another sector, and two allocating
                                  writes into a full set. Each sector is read back (P8)
model_p10_plru_forward            a set of four dirty ways, two allocating writes 0 to 6
                                  cycles apart from two ports and then a third. The new
                                  superblocks must land in the ways that the tree of
                                  section 5.3 gives for one of the two arrival orders, with
                                  the first allocation's way owned, and the third in the
                                  way it gives after both (P10)
model_p11_drain_merge             twelve write hits setting new dirty bits of X at gaps of
                                  0 to 5 cycles while three ports keep the slice busy,
                                  then a range clean of X. Each dirty sector must be
                                  written back exactly once, and no other sector (P11)
same_sector_arrivals              36 trials of a write of sector S, then reads of S from
                                  two other ports in one cycle two to four cycles later,
                                  over six pairs of ports, with sector 0 of superblock 0 in
                                  every fourth trial. Both reads must complete within
                                  20,000 cycles, a testbench limit, and a read after the
                                  last B must return the write (sections 6.1 and 10.4)
cov_srx_refab                     power-down off. Each channel idles into self-refresh
                                  and is woken by a read that misses and does not
                                  allocate. The first command after every SRX must be
                                  REFAB, at the next refresh tick (section 11.5), and each
                                  channel must show it
cov_clean_inv_whole_traffic       24 dirty superblocks of both slices left untouched while
                                  four ports run random bursts over 48 others, and a
                                  whole-cache clean-invalidate written with bursts open.
                                  MAINT_STATUS must read busy after the write, far memory
                                  must hold every write acknowledged before the command,
                                  maint_done must be set, and reads of the untouched
                                  superblocks must all miss (sections 8.1 and 8.3)
cov_replay_rearm                  24 pairs of allocating reads of two absent sectors of
                                  one superblock from two ports, 0 to 7 cycles apart, with
                                  prefetch off. SL_FAR_DMD must rise by two and both
                                  sectors must then hit
cov_retry_hit                     two range cleans with far writes held, each over two
                                  superblocks of 32 dirty sectors, two of one dirty sector
                                  and a superblock X with four dirty sectors, while every
                                  port reads the sectors of X. The clean of X finds no
                                  eviction place and waits for a later turn while the
                                  reads of X hit. Each clean must complete and cover the
                                  writes acknowledged before it
clean_hot_superblock              a range clean, then a range clean-invalidate, of one
                                  superblock X with 32 dirty sectors while all four ports
                                  read X without a break. Each command must end within
                                  T_SLOT + T_OWN* of its start (sections 8.3, 10.2 and
                                  10.4) and cover the writes acknowledged before it
regs_fields                       the reset value of every register of section 13.3 and
                                  of the timings of section 11.3, every read-write field
                                  written with four patterns, all 16 strobe patterns on
                                  every read-write register, the timings raised to their
                                  largest values and restored lane by lane, address bits
                                  1:0 ignored, the fields of MAINT_CMD, ERR_INJ_TAG and
                                  ERR_INJ_NEAR written without arm or start, and writes
                                  to read-only registers ignored without PSLVERR
regs_unmapped                     73 unmapped offsets (gaps of the map, counter indices
                                  past the last, slices 2 and 3, the top of the space).
                                  Each read must give zero with PSLVERR, each write
                                  PSLVERR, and no mapped register may change
regs_commands                     illegal way counts, a command of the current ways, the
                                  W1C and enable rules of IRQ_STATUS and IRQ_ENABLE with
                                  o_irq, a whole-cache clean held by far memory that
                                  rejects a second clean and a way command with PSLVERR
                                  and no field change, an empty range, and a shrink to two
                                  ways held by far memory that rejects both commands,
                                  then one way and four (sections 13.6, 13.7 and 14)
regs_counters                     random traffic, one far read error, the error log kept
                                  by a write of 0 or one that masks lane 0 and cleared by
                                  a 1, then each of the 62 counters written with no
                                  strobe, which must not clear it, and with one strobe,
                                  which must clear it. Counters that count idle time or
                                  refreshes may read at most the cycles since the clear,
                                  and at least 30 counters must have counted
row_hit_counter_lookups           four superblocks fill one set of slice 0 with three
                                  sectors each by full-sector writes, a fifth evicts one
                                  (SL_EVICT 1, SL_FAR_WR 3), then an allocating read
                                  misses and two reads hit, the second sent once a
                                  write's WR is issued to its row. After each step
                                  SL_ROW_HIT may rise no more than SL_HIT and never
                                  exceed it, and the last hit must count once when its
                                  RD found the row open (section 13.10)
dr25_grow_ubuf                    every way of all 64 sets filled with dirty data, a
                                  shrink to two ways, every superblock written again
                                  without allocation, then a grow to four ways with no
                                  host request. Every read of the 256 superblocks must
                                  return the newest data and no tag error may be counted
                                  (DR-25, section 8.5)
dr28_fill_gate_per_channel        prefetch, power-down and self-refresh off, far reads of
                                  exactly 100 cycles. Sixteen resident superblocks on
                                  channel 0 of slice 0, one per bank, take partial-word
                                  write hits from three ports, so that read-merge-writes
                                  and merged writes are always open on that channel.
                                  Allocating reads of fresh superblocks on channel 1 are
                                  dropped into the stream, 24 times, and the WR of each
                                  fill must follow the last R beat of its far read within
                                  64 cycles (section 5.7). A sample with a refresh on
                                  channel 1 from t_rfcab cycles before that beat to the
                                  WR is left out, at least 12 must remain, and in at
                                  least half of them channel 0 must have 8 or more
                                  merges open (RD less WR) at that beat (DR-28)
dr30_fill_forced_refresh          prefetch, power-down and self-refresh off, t_refi 200
                                  and ref_postpone 2. Forty allocating read misses into two
                                  resident superblocks of channel 1, one at a time, half
                                  of them behind a read hit that opens the held row. In
                                  24 samples the far read's latency is chosen from the
                                  DRAM model's debt at the AR, so the data comes -20 to
                                  90 cycles after the tick that forces the held bank's
                                  refresh. In 16 samples far reads take 1,000 cycles from
                                  a swept tick phase. The fill's WR must follow the last R
                                  beat within 64 + T_REF cycles when a forced refresh of
                                  its bank started before that beat and had not ended
                                  (REFPB plus t_rfcpb), and within 64 cycles otherwise
                                  (section 5.7), as when a forced refresh of its bank
                                  starts after the beat. A sample with only another
                                  bank's refresh after the beat is counted only. At
                                  least four forced samples,
                                  two of them closing the held row, and four without a
                                  refresh must remain. No REFAB may come while the bank is
                                  held, and its debt must reach P + 1 before a REFPB of it
                                  and never pass P + 1 (section 11.5, DR-30)
dram_bus_latency_change           mixed traffic over 48 superblocks with four sets of
                                  T_RL, T_WL, T_RTW and T_WTR, each written to the
                                  registers and the DRAM models while the cache is idle.
                                  The writes are ordered so that every set in between
                                  keeps the minimums of section 11.3. Each set must move
                                  over 100 RD and 100 WR
dram_bus_short_rtw                the same with T_RL 14, T_WL 2 and T_RTW 14, the minimum
                                  of t_rtw. At least one WR must follow a RD by exactly
                                  t_rtw, so its first beat comes on the edge after the
                                  last read beat
slot_wait_store_full              default build, prefetch, power-down and self-refresh
                                  off. Four owners on channel 0 of slice 0 each hold
                                  the fills of sectors 1 and 2 at far memory for 2,500
                                  cycles, and ports 0 to 2 send 32 two-sector reads of
                                  those sectors each, which wait for their owners (5.1).
                                  Port 3 sends one write hit at a time to a resident
                                  superblock on channel 1. The flood holds all 16 far
                                  queue and channel 0 places (10.1), so exactly 16
                                  flood lookups (SL_LOOKUP less the probe's write
                                  requests) must come before the release, and none in
                                  the second half of the hold. The probe's first write
                                  request after the release must follow a waiter's
                                  column read request, and the write held across the
                                  release must get its B within T_ADM of section 10.4
                                  plus 36 cycles. From the first owner's last R beat
                                  the probe's B must follow within T_SLOT + 100 cycles
                                  (12.2). Three rounds
ref_postpone_lowered              default build, power-down after 16 idle cycles,
                                  self-refresh off. Self-refresh and one read per
                                  channel clear the debts, and every channel sleeps
                                  through one tick with ref_postpone 8, so every bank
                                  owes one. REF_CTRL is then written to 0 with no host
                                  traffic, its PREADY 3, 4, 5 and 6 cycles before the
                                  next tick. Two more cases lower it to 0 after five
                                  ticks asleep and to 2 after eight, and read two
                                  resident sectors per channel right after the write.
                                  Every debt must stay within -8 and 9, and from the
                                  fourth tick after the write each tick must leave every
                                  debt at most the new P + 1 (section 11.5). After the
                                  write no ACT, RD or WR may go to a bank that owed more
                                  than P + 1 at each of the four edges before it
================================  =========================================================

The protocol-model tests (``model_*``) recreate counterexamples of the protocol
models. The ports cannot place a request in a chosen pipeline stage, so each
of these tests sweeps the submission offset around the cycle of its
counterexample over the range given above.

Every error test checks the response codes, the counter of its kind, the
first-error log (kind, unit, way, set, address) and the interrupt. Where a
test injects a near error, it first checks in the DRAM model that exactly
the expected data bits of the expected word were flipped (section 13.8).

3.2 Performance tests
---------------------

The tests below measure the targets that depend on far traffic and on
activates. Each prints its figure against the target and fails when the
target is missed.

=======================  ===========  =======================================================
Test                     Harness      Covers
=======================  ===========  =======================================================
dr05_write_around_rate   top_small    every way mask empty, four ports each streaming
                                      512-byte writes to their own region. Far reads take
                                      120 cycles, and every far B comes 120 cycles after
                                      the last beat of its burst. The W beats accepted by
                                      both far ports over 20,000 cycles, after a 3,000-cycle
                                      warm-up, must reach 85% of their rate. No allocation
                                      may be counted
miss_stream_activates    top_full     single-sector allocating reads at unit stride over
                                      fresh superblocks, 1,024 with one read outstanding
                                      and 2,048 with 16 outstanding. The ACT commands seen
                                      by the four DRAM models, divided by their RD and WR
                                      commands, must be at most 1/8
pointer_chase_far_bytes  top_full     2,500 allocating single-sector reads, one outstanding,
                                      each address drawn from the data of the previous
                                      read over 1 GiB. After 500 reads of warm-up, the far
                                      sectors read divided by the demand misses must be at
                                      most 1.15, and SL_FAR_PF must count the far reads
                                      beyond demand
stream_write_4port       top_full     four ports writing 512-byte full-sector bursts once
                                      through 1.5 MiB of resident clean data, port p over
                                      the superblocks placed in channel p, so that every
                                      write sets a new dirty bit. Host W beats over four
                                      beats per cycle, with refresh running, must reach 85%
stream_mix_4port         top_full     the same with read and write bursts alternating, the
                                      reads looping over the first 64 KiB of each port's
                                      superblocks. R and W beats together must reach 85%
write_hit_lookup_rate    top_small    one-beat writes that cover four words of a new clean
                                      sector each (L2), port p writing only superblocks
                                      placed in channel p. SL_LOOKUP of each slice must
                                      reach 0.85 per cycle over 2,000 cycles. A second pass
                                      over the same sectors, now dirty, is printed for
                                      comparison
energy_idle_counters     top_small    twelve bursts of up to 24 reads, 6,000 cycles apart.
                                      Prints the activates per sector transfer, the far
                                      bytes beyond demand and the powered-up idle channel
                                      cycles read over APB. CH_ACT, CH_RD and CH_WR must
                                      equal the DRAM models' counts, CH_PD and CH_SR must be
                                      within 8 cycles of them, CH_IDLE may not exceed the
                                      DRAM's powered-up NOP cycles, and SL_FAR_DMD plus
                                      SL_FAR_PF must equal the far reads
=======================  ===========  =======================================================

dr05_write_around_rate runs on top_small because no sector is installed, so
the number of sets does not change the far traffic. The far write rate is
judged against 85% of the two far W channels, the margin of the streaming
target, because the requirements ask for full rate at a 120-cycle round trip.
A read counts as a demand miss when far memory sees a read of its sector after
its AR handshake. Every other far read is taken as a prefetch, so the ratio of
pointer_chase_far_bytes includes useful and wasted prefetches alike. Each
sector transfer of miss_stream_activates is one column command, so the fill
write and the later read of a prefetched sector count separately.

The review case of four ports streaming at a spacing of 1 MiB (DR-10) is the
test stream_pow2_spacing, which checks the 85% target and the share of every
channel.

The regions of stream_write_4port and stream_mix_4port are filled by
allocating reads, so every sector is present and clean, and no eviction may
be counted. Their writes never wrap, and the test fails if one would. They
warm up for 1,000 cycles and measure over 10,000, which spans five refresh
intervals, because each written sector must still be clean and the fill of
larger regions from far memory would dominate the run time. write_hit_lookup_rate
judges lookups against 0.85 of one per cycle, because the two channels of a
slice take at most one WR per cycle between them, so a write hit cannot be
looked up faster.

A superblock lies in one channel (Interface Specification, section 4.3), and a
host port moves at most one beat per cycle. Four ports reach the four channels'
peak only while each keeps to a channel of its own, so each port of these
three tests walks only the superblocks of its region that are placed in its
channel. Four ports walking contiguous quarters would share channels for most
of the window, which limits streaming to about 75% of peak and a slice to
about 0.6 write hits per cycle, whatever the design.

3.3 Measured targets
--------------------

The figures below were measured by make test with seed 1 on the current RTL.
Seed 2 gave the same results for lat_closed_bank_hit and the three tests of
section 3.2, and other seeds were not run.

============================  ==================================  ====================  ======
Test                          Figure                              Target                Result
============================  ==================================  ====================  ======
lat_open_row_hit              18 cycles over 8 samples            at most 10 + t_rl     pass
                                                                  (18)
lat_closed_bank_hit           25 cycles over 12 samples, and 25   at most 10 + t_rl +   pass
                              over 7 samples from power-down      t_rcd (25)
stream_resident_4port         96.8% of peak                       at least 85%          pass
stream_pow2_spacing           99.8% of peak, every channel 25%    at least 85%          pass
dr05_write_around_rate        50.2% of the far W rate, one        at least 85%          fail
                              sector per burst
miss_stream_activates         one ACT per 18.5 sector transfers   at most one per 8     pass
                              with one read outstanding, one per
                              48.0 with 16
pointer_chase_far_bytes       1.062 times the demand-miss bytes   at most 1.15          pass
stream_write_4port            96.8% of peak                       at least 85%          pass
stream_mix_4port              90.4% of peak                       at least 85%          pass
write_hit_lookup_rate         0.972 and 0.970 lookups per cycle   at least 0.85 per     pass
                              (slices 0 and 1), 1.001 and 1.000   slice
                              over sectors already dirty
dr27_maint_share_drains       265 and 266 host lookups in 606     at least 7/16 of the  pass
                              cycles (0.437 and 0.439, slices 0   cycles less 4
                              and 1) during a grow, 0.498 and     lookups (261.1)
                              0.503 per cycle before it
dr29_maint_turn_closed        1536 to 1542 cycles (16.00 to       at most 16 cycles     pass
                              16.06 per lookup) for grows of 96   per lookup plus 64
                              lookups per slice under write hits  (1600)
dr27_clean_share_new_entries  566 and 567 host slots of 646       at least 563          pass
                              (282 and 284 lookups, 7/16 is
                              282.6)
dr27_clean_share_head_merge   952 host slots of 1081 in each      at least 943          pass
                              slice, 5 heads kept by a merge in
                              a turn per slice
dr27_turn_pending_replays     walk of 40 lookups per slice in     at most 814           pass
                              561 cycles, 14 runs of 24 replays
============================  ==================================  ====================  ======

dr05_write_around_rate fails because write-arounds leave as one-sector
bursts, so the 32 bursts that a far manager may have outstanding carry only
64 beats per round trip.

On the design before the owed count dropped only with the head,
dr27_clean_share_head_merge failed with 921 and 920 host slots of 1056
against 922, because each of its 10 merges per slice into the head in a
turn left a maintenance entry to drain in a host slot.

dr27_turn_pending_replays does not show that a turn stayed pending, because
the fills of its runs hold their banks, the write stream then leaves S0
slots free, and maintenance takes them (80 turns in 561 cycles, where
ceil(n / 8) + 2 is 73).

dr27_maint_share_drains keeps its allowance of four lookups, because it
counts lookups alone and the update buffer may hold up to eight more entries
at one edge of its window than at the other. With the owed count dropping
only with the head it still measures 265 and 266 lookups against 265.1 for
7/16 of 606 cycles, so slice 0 would miss without the allowance. The edges
are counted exactly by dr27_clean_share_new_entries, which adds the drains
seen by the tag probe.

The energy figures printed by energy_idle_counters (make test, seed 1) are
listed below. They have no target. The load reads 280 sectors in bursts
6,000 cycles apart over 75,938 cycles.

==========================================  ==========================================
Figure                                      Value
==========================================  ==========================================
ACT per sector transfer (CH_ACT over        0.061 (23 ACT, 376 RD and WR)
CH_RD plus CH_WR)
Far bytes beyond demand (SL_FAR_PF)         6,144 bytes against 6,144 demand bytes,
                                            every prefetched sector later read
Powered-up idle channel cycles (CH_IDLE)    3,006, 1.0% of the channel cycles
Power-down and self-refresh (CH_PD, CH_SR)  34.4% and 63.2% of the channel cycles
==========================================  ==========================================

3.4 Plusargs
------------

Plusargs of the harness are listed below.

==============  ===========================================================
Plusarg         Effect
==============  ===========================================================
+test=NAME      test to run
+seed=N         seed of the traffic and of the random initial state
+txns=N         bursts per port in the random tests
+watchdog=N     cycles without a host response before the run is stopped
+limit=N        cycles of the whole run
+verbose        one line per completed burst
+trace_dram     one line per DRAM command
+stop_on_fail   end the run, failed, at its first failed check (make mutants)
+netlist        the design is a synthesized netlist. Without a monitor of
                effects-stage writes the residency checks are counted as
                skipped (section 11.2)
==============  ===========================================================

3.5 Tag-cache tests
-------------------

The tests below cover the tag cache of a DRAM-tag build (specification,
sections 4.6 to 4.9, 5.9 to 5.11 and 9.2). They run on the harness
top_dt_small, the small tag-cache build (NUM_SETS = 4096, TAG_CACHE_SETS =
256), in which 16 sets share each line, so line misses come quickly. Each
test reads CONFIG first and fails at once, with the message that it needs a
DRAM-tag build, when dram_tags reads 0. Every check of section 2 stays live,
and every test ends with the whole-cache clean, the far image comparison
and the tag comparison.

Line fills are seen at the stacked-DRAM pins. A tag row is a way-3 row of a
reserved set, where no data sector is ever placed, so every column command
in one is a block command. The testbench computes the home of every set with
the home function of section 4.8, checked against the worked example of
section 4.10, and names each block RD and WR by its slice and set. A command
in a tag row that is no home fails. The channel probe reports when each
block request enters its channel queue. Where a test counts block commands
at a quiet point, the block RDs since its start must equal SL_LINE_MISS plus
SL_LINE_NEXT, and the block WRs SL_LINE_WB, per slice.

The tests, their cases and what shows that each case was reached are listed
below.

============================  ====================================  ====================================
Test                          Case                                  Reached when
============================  ====================================  ====================================
dt1_wb_buffer_full            a dirty line whose set has a victim   the victim's far write is held open,
                              waiting for its far B (held by the    the ports stop taking W data short
                              far model for 4,000 cycles), and 128  of the 128 writes for the last 1,000
                              full-sector writes to the other 15    cycles, no write completes in the
                              sets of the line. All writes must     hold, and the old block is written
                              complete after the release and read   back after the release (DT-1)
                              back correctly
dt2_entry_error_dirty_line    a superblock X replaced in way 0 by   the injection is taken, the dirty
                              Y after X's block went home, then a   line is written back after it,
                              double tag injection in Y's entry     ERR_CNT_TAG_UE grows by 1 and the
                              and a lookup of another set of the    log holds a tag error of the set and
                              line. The read of X must return its   way at address 0 (E11, DT-2)
                              far data, not Y's, with OKAY
dt3_next_line_stream          4-sector reads at unit stride over    SL_LINE_NEXT above 0, and at least
                              192 fresh superblocks, eight          a quarter of the lines read from
                              outstanding, far latency 100. The     their homes before the stream's
                              first burst of a line fetched ahead   first address handshake in them
                              must wait less than one that missed   (DT-3)
dt3_next_line_throttle        a pointer chase of 3,000 single       next-line fills in the 1,000 reads
                              reads over four times the stack.      of warm-up, and at least 500 line
                              After the warm-up each slice may      misses per slice after it (DT-3)
                              start at most one next-line fill per
                              16 line misses, plus two
dt4_two_sets_one_line         two ports reading resident data of    at least ten switches of the line
                              two sets of one line, 1,500 reads     between the two sets. The number of
                              each. A read may wait for at most     reads that waited for each number
                              three fills of its line, and the      of fills is printed (DT-4)
                              line, which only serves reads, is
                              never written back
dt_line_arrival_order         a write of set A fills a fresh line.  the read's AR comes before set A's
                              Then port 1 reads sectors 7 and 8 of  block data and the write's AW before
                              X in set B (ARCACHE 0xF), and port 3  set B's block RD (C26, C27). In the
                              writes sector 7 of X with no hint 4   second sweep the read of set B comes
                              to 18 cycles later, 30 trials. A      before set A's block RD
                              read after the write's B must return
                              its data, and the write may not go
                              to far memory before the final
                              clean. A second sweep of 12 trials
                              reads set C in A's pass and set A in
                              C's pass while a read of set B
                              waits, which may see each set filled
                              once before its own (10.6)
dt5_clean_under_reads         four ports reading 128 resident       the walk is still busy at the end of
                              superblocks while a whole-cache       the window, and each slice fills at
                              clean walks all sets. Over 4,000      least one line per 64 cycles of it
                              cycles inside the walk each slice     (DT-5)
                              must keep 7/16 of the cycles in host
                              lookups less four (SL_LOOKUP), as in
                              dr27_maint_share_drains
dt6_init_time                 initialization after reset, with      every home is written exactly once
                              MAINT_STATUS.init polled. It must     from reset, and holds an invalid
                              end before T_TI (5,039 cycles),       block of four entries with good
                              computed from the reset values of     check bits and the set's line tag
                              the timings, and no host READY may    (DT-6)
                              rise before
dt7_clean_after_reset         a whole-cache clean issued as soon    no line is valid at the command, and
                              as the initialization ends, so that   each slice asks for four block reads
                              every walk lookup fills its line. It  before its first install, so all
                              must complete, and each slice must    line entries hold walk fills (DT-7)
                              fill at least NUM_SETS lines. The
                              run is stopped as hung when the
                              clean is busy and no block command
                              has been seen for 10,000 cycles
dt8_owned_line_read_hit       16 reads of present sectors of X in   reads of X whose address handshake
                              set A while a read of set B waits on  falls after B's and before W's far
                              the line behind W's demand fill in    data returns, with the line holding
                              set A, held 3,000 cycles at far       A, are counted and must not be zero
                              memory. No column read of X may come  (DT-8)
                              before A's block is read again after
                              B's install, and each sector of X is
                              read from its row exactly once
dt9_double_error_other_set    a double tag injection into X's       the injection is taken, and the line
                              entry in set A, whose dirty line      is valid, dirty and holds A with no
                              also holds Z, then a read of Y in     block request of A or B after it
                              set B as the first lookup of the      (DT-9)
                              line. Y's read must be OKAY, A's
                              block written home with X's entry
                              invalid and A's line tag and Z's
                              entry kept, ERR_CNT_TAG_UE must grow
                              by 1 and the log hold a tag error of
                              set A and X's way at address 0 with
                              no line_lost (E11). Y, Z and X then
                              read back OKAY
dt_init_end_timings           T_WL 2, T_WR 9 and T_CCD 3 written    the T_WL write completes within 20
                              as soon as MAINT_STATUS.init reads    cycles of init reading 0, and WRs
                              0, then 16 writes and reads. Every    are issued on the new timings
                              home WR must have passed its beats
                              before init read 0, and no two WRs
                              may share a write beat (9.2, 13.5)
dt9_double_error_clean_line   a double near injection into word 0   the injection is taken, A's block
                              of A's block as a read of Y in set B  goes home with word 0 alone
                              sends the line home, with X dirty in  uncorrectable, the read before X
                              way 0 and Z dirty in another way of   misses its line and reads A's block,
                              A. A read of the superblock before X  and the line then holds A valid,
                              then fetches A's block ahead (5.11),  clean and next with X's entry in
                              and a read of Y is the next lookup    error, counted as one install (E9,
                              of the line. Y's read must be OKAY    DT-9)
                              with Y's data, the line dropped with
                              no block write, A's home unchanged,
                              and no count, log or interrupt. The
                              next read of X must get SLVERR,
                              ERR_CNT_TAG_UE must grow by 1, and
                              the log hold a tag error of set A,
                              way 0 and X's address with tag_ue
                              alone (E2). Z, X and Y then read
                              back OKAY, X from far memory, and
                              A's home holds X's way invalid
dt_line_hit_miss              22 accesses, one at a time, over two  at least three write-backs and two
                              lines of slice 0 and one of slice 1,  used next lines in the model
                              and two superblocks that follow one
                              in the stream. The four line
                              counters (SL_LINE_HIT,
                              SL_LINE_MISS, SL_LINE_WB and
                              SL_LINE_NEXT) must equal a model of
                              the lines that follows sections 5.9
                              and 5.11
dt_dirty_line_refetch         a read hit of set B that sends A's    A's block is read within 400 cycles
                              dirty line home, and a read of the    of its write-back in at least half
                              superblock just written into A 0 to   of 12 rounds. Rounds in which the
                              5 cycles later, with A's home         block RD was asked for while its WR
                              channel kept busy by reads. The       was still queued are printed
                              block WR must come before the RD
                              (C31), and X must hit with no far
                              read
dt_fill_waits_old_fill        a demand fill of set A held 3,000     the far read is open when set B is
                              cycles at far memory, and a lookup    looked up
                              of set B on the line. A's write-back
                              and B's block read must follow the
                              fill's data
dt_victim_clean_owners        a victim and a clean-invalidated      two far writes held open with the
                              superblock of set A, both waiting     clean busy, and no block read of B
                              for their far B, and a lookup of set  during the 3,000-cycle hold
                              B. B's block must be read after the
                              release. Checks the clean guarantee
dt_tracker_full_data_misses   64 demand fills of resident           51 to 60 demand fills go to far
                              superblocks held 4,000 cycles, and    memory at once, the admission margin
                              12 reads of present sectors whose     of section 10.1, and a block read of
                              lines hold other sets, sent once 32   the 12 sets comes with at least 51
                              fills are out. All 12 must be         of them open
                              answered before any demand fill
                              returns
dt_reserved_set_way3          partition 1 allowed only way 3. In a  an ordinary set allocates way 3 for
                              reserved set its reads are bypassed   partition 1 with one far read
                              (two far reads for two reads), its
                              write goes around, and nothing is
                              allocated. Four allocations of
                              partition 0 there evict once
dt_shrink_grow_traffic        random traffic on four ports while    each command fills at least NUM_SETS
                              the cache shrinks to one way and      less TAG_CACHE_SETS lines per slice
                              grows to four. From 2,000 cycles
                              after a shrink no ACT may open a
                              removed way's row other than a tag
                              row
dt_grow_refill_added_way      a shrink to one way, then reads of    reads of the line tag 0 sets fill
                              the line tag 0 set of every line in   their lines again after the walk's
                              both slices during the grow to two.   last visit
                              At the final compare every entry of
                              a line, way 1 included, must carry
                              its own set's line tag
dt_grow_line_tags             a shrink from four ways to two and a  blocks of reserved sets are written
                              grow back with no traffic. Every      home after the grow starts
                              block written home, through the
                              final clean, must hold four invalid
                              entries with good check bits and the
                              line tag of its own set (4.6, 4.9)
dt_range_clean_inv            48 dirty superblocks, half of whose   the walk fills at least one line per
                              lines were replaced and sent home,    replaced set
                              and a range clean-invalidate. Checks
                              the clean guarantee, and each later
                              read must go to far memory
dt_whole_clean_inv            the same with a whole-cache           the walk fills at least NUM_SETS
                              clean-invalidate                      less TAG_CACHE_SETS lines per slice
dt_refresh_pd_sr_fills        t_refi 200, power-down after 8 idle   block reads asked for with their
                              cycles and self-refresh after 300.    channel in power-down and in
                              Groups of four line misses at gaps    self-refresh, and a refresh of the
                              of 0, 150 and 1,000 cycles            channel while a block read is queued
dt_reset_mid_fill             reset when a fill's write-back is     the fill's read is still open at the
                              asked for, when its block read is     reset
                              issued and 3 cycles after the read's
                              address handshake, then a bypass
                              read and a full write whose
                              handshakes must fall in the first
                              ready cycle after the initialization
slot_line_wait_store_full     the owner of the line tag 0 set       a probe write is held across the
                              holds the fills of two sectors for    release, and the line is filled at
                              2,500 cycles, and ports 0 to 2 send   least once for each waiting set
                              192 reads of resident superblocks of
                              the other 15 sets of the line, which
                              wait on its line entry (5.9). Port 3
                              sends write hits elsewhere. The
                              flood holds all 16 far queue places
                              (10.1), so exactly 16 flood lookups
                              must come before the release, none
                              in the second half of the hold, and
                              the probe's write request must
                              follow a waiter's column read
                              request. Every request must complete
                              with its data and within the bound
                              of section 10.6, the held probe
                              write within T_ADM^ plus 36 cycles.
dt15_clean_line_turn          four ports stream 16-beat read hits   the line holds the set of Y, not
                              over 64 resident superblocks of       X's, before the command, and
                              slice 0 on other lines. A range       SL_LINE_MISS of slice 0 grows after
                              clean covers one fully dirty          it (DT-15)
                              superblock X whose line holds the
                              set of Y, so its only lookup misses
                              the line. The clean must end within
                              4 x T_SLOT + 2 x T_CH + t_rl + K_F +
                              T_OWN* (10.6 and 10.4, no old
                              owner), and reads of Y and of a
                              third set of the line, issued once
                              the miss is counted, within that
                              plus 4 x T_SLOT
retry_line_short_hit          the four line entries of slice 0      B completes after the first line
                              held by fills that wait on old sets   entry is freed and before the other
                              with far reads of 1,500 and 6,000     three are, with no far read of X
                              cycles. A read P of a present sector  (c_retry_hit)
                              of X, whose set is out of the tag
                              cache, a read C of another line and
                              a read B of P's sector, one cycle
                              apart. B must return the data of X
============================  ====================================  ====================================

dt4_two_sets_one_line judges the wait on the line by fills rather than by a
cycle figure, because the line-fill wait of section 10.6 is far above what a
fill costs. Section 10.6 allows a read two fills with two sets on the line,
counted from its joining the list to its being performed. The lookup is not
seen by the testbench, so the count starts at the read's address handshake and
allows a third fill, begun before the lookup. It ends at the block RD request
of the last fill of the read's own set that comes before the read's data
request, as the channel probe reports them, because a fill of the other set
that starts after the read was performed is not waited for. A read whose data
request is not seen fails the test. dt_dirty_line_refetch cannot force the
block RD to be asked for while the WR is still queued, because the RD may wait
until the write-back data has left the slice (section 5.9, step 3), so that
overlap is printed and not required.

dt7_clean_after_reset ends with the tag comparison after its own clean,
which stands for the final clean, because no host data was written.
dt9_double_error_other_set covers a dirty line. A double error in a clean
line can only come from a fetched block (E9), so dt9_double_error_clean_line
makes one with a near injection into a line write-back and has the block
fetched ahead, because a line fill for a lookup of A would let that lookup
meet the entry first. Only word 0 of a block can take a near injection, so
the bad entry is in way 0 with its line tag readable, and the checks of 1.4
never need another way to name its set. The pseudo-LRU bits that E9 installs
as zero are not checked, because no probe reads them from the line.

dt4_two_sets_one_line reads one sector of each set before the streams,
because the allocations that made the data resident leave the line dirty,
and its write-back would otherwise be charged to the streams.

The tests of this section were run with seed 1 on top_dt_small. Those that
fail, and those that were not run to their end, are listed with their reasons
in the known issues of the README.

3.6 Builds with tags in DRAM
----------------------------

Two more harnesses build the top level with tags in DRAM (specification,
section 1.1), from the same sources and simulator options as top_small and
top_full. top_dt_small (NUM_SETS = 4096, TAG_CACHE_SETS = 256) serves 4096
sets per slice from 256 lines, so ordinary traffic often misses its line and
writes lines back. top_dt4g (NUM_SETS = 262144) is the 4 GiB build, on which
the targets of tags in DRAM are measured. The tests written for these builds
read CONFIG after the initialization and fail at once if dram_tags reads 0,
so they build and fail plainly in the other harnesses.

The released tests run on top_dt_small are listed below. Each run is named
after its test with the suffix _dts, and the random tests also run as
_dts_s2 and _dts_s3 on seeds 2 and 3. The directed tests of the
tag cache (section 3.5) run on top_dt_small as well.

===========================  ======  ==================================================
Test                         Seeds   Covers
===========================  ======  ==================================================
smoke_write_read             1       one write and its read after the initialization,
                                     then the final clean over every line
rand_small_mixed             1 to 3  random traffic of section 3 over many lines
reset_mid_traffic            1       reset under random traffic while lines are filled
                                     and written back, and the initialization after it
rand_bursts                  1 to 3  the same with narrow, unaligned, WRAP and FIXED
                                     bursts
rand_features                1 to 3  maintenance, way power and error injection with
                                     lines filled and written back under them
sparse_write_absent_read     1       the corner case of a sparse-strobe write to an
                                     absent sector while another port reads it (C6)
evict_prefetch_outstanding   1       the corner case of an eviction with a prefetch
                                     fill outstanding (C10)
tag_ue_dirty_set             1       the corner case of an uncorrectable tag error in
                                     a set with dirty sectors (E2)
refresh_row_hit_stream       1       the corner case of refresh falling due inside a
                                     long row-hit stream (C19)
way_shutdown_under_alloc     1       the corner case of a way shutdown while misses
                                     allocate into the removed ways
lat_hit_refresh_owed         1       the read hits of section 3 with their lines in
                                     the tag cache, and eight reads whose block is
                                     fetched while the data and home channels sleep
                                     owing refreshes. Each must be no slower than
                                     the same read before the tick, with nothing owed
row_hit_counter_lookups      1       SL_ROW_HIT against SL_HIT, read also before the
                                     first lookup, after the homes are written
ref_postpone_lowered         1       the six cases of ref_postpone lowered shortly
                                     before a tick (section 3.1)
row_wake_open_row            1       the reads of section 3 that wake a channel with
                                     their row open, lines held in the tag cache
row_idle_arrival             1       the sweep of section 3 over the row idle time,
                                     lines held in the tag cache
pd_refresh_open_row          1       the power-down cases of section 3, lines held in
                                     the tag cache
pd_idle_refresh_rand         1       the phases of section 3 under the power watch,
                                     with lines filled and written back in the gaps
===========================  ======  ==================================================

The pool of rand_small_mixed fits in the cache of a DRAM-tag build, so in
such a build the test adds six superblocks in each of eight random sets to
the pool, and its check that an eviction happened stays in force.

The runs of top_dt4g measure the targets below at the DRAM model's default
timings and the default registers. The released tests keep their names with
the suffix _dt4g. smoke_write_read also runs on top_dt4g
(smoke_write_read_dt4g), which shows that the 4 GiB build leaves reset
within T_TI and completes a clean over every set.

============================  ===================================  ==================
Test                          Case                                 Target
============================  ===================================  ==================
lat_open_row_hit              unloaded read hit to an open row,    at most 10 + t_rl
                              block in the tag cache               (18)
lat_closed_bank_hit           unloaded read hit to a closed bank,  at most 10 + t_rl
                              block in the tag cache               + t_rcd (25)
stream_resident_4port         four ports streaming over resident   at least 85%
                              data, refresh running
stream_pow2_spacing           the same at 1 MiB spacing            at least 85%
dt4g_miss_stream_activates    unit-stride miss streams, blocks in  at most one ACT per
                              the tag cache                        8 transfers
pointer_chase_far_bytes       random pointer chase over 1 GiB      at most 1.15
dt4g_fetched_block_hit        unloaded read hit whose block is     at most 60 cycles
                              fetched from a closed bank, AR to
                              first R beat
dt4g_stream_whole_stack       four ports streaming reads over      at least 85%
                              resident data over the whole stack,
                              one line fill per superblock
dt4g_miss_stream_whole_stack  unit-stride miss streams over dirty  at most one ACT per
                              lines, tag activates counted         8 transfers
============================  ===================================  ==================

The released latency and streaming tests apply unchanged. Their prefill
writes fill the lines of their sets, they use fewer sets than a slice has
lines, and their sets have line tag 0, so no later fill or next-line fetch
replaces one of these lines. The pointer chase also runs unchanged. Tag
blocks are read from the stack and never from far memory, so a line miss
cannot change its far bytes, and the chase runs with its lines not filled
first. miss_stream_activates would meet its lines empty, so
dt4g_miss_stream_activates first runs a range clean over the superblocks of
each stream, whose lookups fill the lines, and then runs the two streams of
miss_stream_activates. SL_LINE_MISS must rise during the clean and neither
SL_LINE_MISS nor SL_LINE_NEXT may rise during a stream.

dt4g_fetched_block_hit makes 24 superblocks X resident with four sectors
each, 257 superblocks apart. For each X it takes the superblock Y with bits
L + 1 and 0 of X flipped (L = LINE_W), which lies in the same slice and
line, with set bit L flipped. A range clean of Y alone puts Y's block in the
line. A read of one sector of X must then fetch X's block and hit, 48 idle
cycles after the clean in the first 12 samples, when every row is closed,
and in the other 12 once the channels of X and of its home are both in
power-down (review DT-11). Self-refresh is off, as in lat_closed_bank_hit.
SL_LINE_MISS of the slice must rise by exactly one and SL_HIT by one, with no
SL_MISS, and the home channel must show an ACT of the home row and a RD of
the home column (specification, section 4.8) before the first beat. A sample
is left out by the rules of lat_closed_bank_hit, applied to the bank of way 0
in the set's channel and to the home bank in the home channel. At least four
samples must remain in each case.

dt4g_stream_whole_stack writes 16 regions of 64 KiB with allocating
full-sector bursts. Region k starts k x 2^(L+12) bytes above the base, so
superblock i of every region falls in one line of one slice with line tag k,
and the regions cover every line tag. Each line must hold exactly one set of
each region, and no eviction may be counted. Port p reads the superblocks of
channel p, region after region, in 512-byte bursts, so every visit finds the
line holding the set of the region before. The ports first complete one lap,
after which every line is clean, and then R beats are counted over 30,000
cycles against four beats per cycle. At least one refresh must fall in the
window, no lookup may miss, and the line fills (SL_LINE_MISS plus
SL_LINE_NEXT) must reach 90% of the superblocks read, which shows that the
lines did not stay resident.

dt4g_miss_stream_whole_stack stands for a stream over the whole stack, which
replaces every line it meets while the line is dirty. One allocating
full-sector write to each of 128 superblocks at line tag 0 makes their lines
dirty. Streams of 4096 sectors with 16 reads outstanding then go through the
same offsets at line tags 3, 7 and 11, each replacing the lines that the one
before left dirty, and a stream of 2048 sectors with one read outstanding
follows at line tag 14. Each stream covers whole groups of 64 sets of a
slice, which share their tag rows. A monitor of the DRAM pins sorts every
command by the row that the last ACT of its bank opened. A row whose top
seven bits are all ones holds tag blocks. Every ACT counts, tag rows
included, and only RD and WR of data rows count as sector transfers, so the
tag traffic can only raise the figure. The monitor's totals must equal the
DRAM models' counts. The RD of tag blocks must equal the line fills started,
the WR of tag blocks must equal SL_LINE_WB, and the write-backs must reach
90% of the superblocks streamed.

Every top_dt4g run has a limit of 7,200 processor seconds. The build writes
its homes for about 300,000 cycles after reset (T_TI, specification section
9.2), and the final whole-cache clean fills the line of each of the 262,144
sets of a slice.

On top_dt_small, smoke_write_read, rand_small_mixed with seeds 1 to 3,
reset_mid_traffic and rand_bursts with seeds 1 and 2 pass. The other runs of this section are listed in the
known issues of the README, as failing or as not yet run to their end.

4. Cover points
===============

The cover points of the test plan are cover properties in bind modules under
dv/coverage/, one file per bound module, so no RTL file changes. They are
compiled into every build of make coverage that contains the bound module,
and each one is counted as reached when it held in at least one cycle of any
test. make coverage lists every cover point not reached and fails. The
bound signals are the ports of the units and the types of the packages,
never internal names.

The groups are listed below.

=========================  ==================  =====  ===========================================
Group                      Bound module        Count  Cover points
=========================  ==================  =====  ===========================================
Channel command pairs      bdz_chan_sched      44     each command after each command that may
                                                      precede it on one channel (ACT, RD, WR,
                                                      PRE, PREA, REFAB, REFPB, PDE, PDX, SRE,
                                                      SRX), and REFPB with a request waiting
Tag pipeline outcomes      bdz_tag_action      25     hit, fill, read-merge-write, victim, dirty
                                                      eviction, join, merge, bypass, write-
                                                      around, prefetch, error response and
                                                      cancel of new host lookups, and the
                                                      possible outcomes of replays, retry
                                                      re-issues, maintenance and fix-up lookups
Error kinds                bdz_regs_errlog     12     each of the six error kinds from each slice
Host and far ports         bdz_top             12     WRAP burst meeting its first sector twice,
                                                      FIXED read and write, zero-strobe beat,
                                                      SLVERR on R and B, far R beats interleaved,
                                                      far read error and poison, far write
                                                      poison, far write error
Maintenance and way power  bdz_top             7      clean and clean-invalidate, whole and by
under traffic                                         range, and way power to 2, 1 and 4 ways,
                                                      each written while host bursts are open
Reset                      bdz_top             1      reset with host bursts open
=========================  ==================  =====  ===========================================

The last completed run of make coverage (section 8) reached 97 of the 101
cover points. Four were not reached: REFAB after SRX, a join by a replayed
lookup, a write-around by a lookup re-issued from the retry queue, and a
whole-cache clean-invalidate written while host bursts are open.

A join by a replayed lookup cannot occur. The tag pipeline joins a lookup to
a wait list only when another entry owns its superblock, and a replay is
issued only once its own entry is done, acts as if the superblock were free
and, when it needs an owner, re-arms its own entry (Badajoz-MSC
Microarchitecture, section 2.4). The cover point is therefore replaced by
c_replay_rearm, a replay that re-arms its entry, and the bind file asserts
that a replay which is not cancelled never joins (a_replay_never_joins). The
assertion runs only in the builds of make coverage.

Three directed tests of section 3.1 were written for the other cases:
cov_srx_refab (REFAB after SRX), cov_clean_inv_whole_traffic and
cov_replay_rearm. cov_srx_refab checks the order of the two commands itself.
A held bank keeps the channel out of self-refresh (section 11.6 of the
specification), so PREA followed by SRE needs a row that is open and not
held when sr_idle runs out. The channel unit test cov_prea_sre (section 6.3)
sets sr_idle below row_idle to reach it.
No run of make coverage has completed with these tests yet, so the cover
points are not confirmed reached. The write-around by a re-issued retry has
no test.

A host lookup enters the retry queue only when it is short of a tracker
entry, a wait node, an eviction queue place, a row-write credit or, in a
DRAM-tag build, a line entry, or when a lookup of its superblock is already
parked there. A hit whose set is in the tag cache needs none of them. Router
admission closes while fewer than 10 entries or 6 wait nodes are free, and
while the queue holds a lookup. A re-issued hit (c_retry_hit) therefore needs
a host access to a superblock in the three cycles after a lookup of that
superblock is parked, and the sector must be present and not pending when the
access is issued again. The sector of a parked allocation stays pending for a
far round trip after it passes, while the access behind it is issued again
four cycles later. retry_line_short_hit (section 3.5) parks a read of a
present sector for want of a line entry and places a lookup of another line
between it and the access, so the access is issued again only after the line
is installed.

The corner cases of the requirements have the directed tests of section 3.1,
except refresh falling due inside a long row-hit stream, which only the
channel testbench covers (chan_row_hit_refresh).

5. Host port unit testbench
===========================

The host port has a SystemVerilog testbench of its own, tb_host
(dv/unit/host/tb_host.sv with dv/unit/host/tb_host_pkg.sv, file list
dv/unit/host/host.f). It runs under the simulator and under Verilator 5.052
(``--binary --timing --assert``), which gives the same checks and the same
stimulus for one seed, because the testbench draws its numbers from its own
xorshift generator. The expected values come from the AXI4 address rules and
from sections 3, 6.1, 7.3 and 9 of doc/interface.rst, never from the design.

Inputs change one time unit after the rising edge and outputs are read just
before the next one, so each handshake is judged on settled values.

5.1 Models
----------

The testbench plays the host on the AXI side and the router on the sector
side.

============  ===============================================================
Model         Behaviour
============  ===============================================================
Host          INCR, WRAP and FIXED bursts of 1 to 256 beats, sizes 1 to 32
              bytes and the unusual requests X3 to X12, 8-bit IDs, AxLOCK,
              AxCACHE and AxUSER at random, W data that may lead its AW,
              random gaps on AR, AW and W, random RREADY and BREADY with long
              stalls
Router        one two-entry queue per slice that hands back a credit per
              request after a random delay with long stalls, a sparse
              memory of sectors, both beats of each read sector returned
              after a random delay in any order (beat 1 may come first,
              and sectors of younger bursts may come first), write
              completions on a random slice lane after a random delay,
              sometimes on both lanes in one cycle, and SLVERR on a few
              sectors of each kind
============  ===============================================================

The router model delivers read beats on both lanes of i_rbeat. In a cycle
with a beat it adds a second one at a set rate (50% unless the test changes
it), and that second beat is often the other half of the same sector,
otherwise any due beat of any ID. The beats are then placed on the lanes in a
random order, so either lane carries beat 0 or beat 1, and a single beat goes
on either lane. Two lanes never carry the same rslot and beat, as the port
requires. An idle lane carries a random rslot, beat, error bit and data, so
a port that reads a lane without its valid bit corrupts a live slot and is
caught by the R data check.

5.2 Checks
----------

Every check below runs on every cycle of every test.

======================  =====================================================
Item                    Rule checked
======================  =====================================================
Sector requests         one per run of consecutive beats in a sector, in
                        burst order, with saddr, alloc (ARCACHE[2] or
                        AWCACHE[3]) and part (AxUSER) exact
Write sectors           sent only after their last beat is accepted, with
                        strobes equal to the merged WSTRB of the active lanes
                        and data exact on every strobed byte
Return slots            never reused before both beats of the sector were
                        returned, nor while more than two of its R beats
                        remain unless it is the sector being sent
Write tags              one per burst, never taken while another burst still
                        waits on it
R channel               data of the whole 32-byte word, RRESP per beat from
                        its sector, RLAST, AR order per ID, no beat before
                        its sector data was returned
B channel               AW order per ID, only after every sector with strobes
                        is done, SLVERR if any sector had an error
Flow control            no AR or AW handshake at 32 bursts outstanding, no W
                        handshake ahead of its AW, no sector request to a
                        slice whose queue credits are used up
Reset                   every READY, VALID and o_req_valid low from the second
                        reset edge through cycle 0, and READY low while
                        i_init_done is low
Stability               R and B held with a stable payload until their READY
Progress                a burst outstanding for 40,000 cycles, or traffic not
                        drained in time, fails the test
======================  =====================================================

5.3 Tests
---------

Each test prints a closing line with its number of passed and failed checks
and fails if any cover point that it names was not reached. The cover points
of the return lanes are two beats in one cycle, both beats of one sector in
one cycle (also with beat 1 on lane 0), two beats of different IDs in one
cycle, and a lone beat on each lane. host_rand requires all of them and
host_id_order requires beats of different IDs in one cycle.

======================  =====================================================
Test                    Stimulus
======================  =====================================================
host_rand               ten rounds of 300 mixed bursts with new rates each
                        round, the two-beat rate from 0 to 100% (also as
                        host_rand_s2 and host_rand_s3)
host_narrow_unaligned   narrow and unaligned bursts, sparse and empty
                        strobes, INCR bursts past the 4 KiB page
host_wrap_fixed         WRAP, FIXED, reserved bursts and sizes above 5, read
                        after write of each shape, then WLAST on wrong beats
host_id_order           a younger ID completing while an older one is held,
                        same-ID bursts returned in reverse, many IDs with
                        scattered delays
host_backpressure       32 reads and 32 writes outstanding, the 128-sector
                        return buffer filled, 129-sector reads, W ahead of AW,
                        heavy back-pressure on every channel
host_reset_mid_traffic  20 resets of 1 to 8 cycles under traffic, with AR,
                        AW and W offered in cycle 0 after each
======================  =====================================================

5.4 Results
-----------

All eight tests pass with the two-lane router model, under the simulator
through make test with ONLY='^host_' and under Verilator 5.052
(``--binary --timing --assert``) with seed 1 (2 and 3 for the host_rand
copies). Both simulators report the same number of passed checks for each
test. Verilator stops on its SYMRSVDWORD warning for the field named ``near``
in bdz_pkg, so that warning is turned off for this build.

A Verilator build with line coverage over the same eight runs reached every
line and branch of bdz_host_port, bdz_host_read, bdz_host_write and
bdz_host_order.

When one bit of the second lane's data was flipped in a copy of the
testbench, host_rand failed on R data in the first cycles with two beats, which
shows that beats on lane 1 are checked.

5.5 Limits
----------

The testbench accepts a write sector without strobes whether the port sends
it or completes it at once. The port completes it at once (section 7.3, X10),
and the test prints how many such sectors it saw. The slot rule of 5.2 lets an
output stage keep a sector it has started, so an early reuse is caught by the
R data check rather than by the slot check. A port that wrote an idle lane's
payload into a free slot would not be seen, because only live slots are read
back.

6. Channel scheduler unit testbench
===================================

The channel scheduler has a testbench of its own in dv/unit/chan/. A thin
wrapper (tb_chan_sched.sv) flattens the ports of bdz_chan_sched, and a C++
bench drives the slice side and one DramChannel model on the DRAM side. The
slice side sends requests with random data and check bits, random masks and
hazard slots, random gaps, random i_row_hold patterns and random read-return
back-pressure. A scoreboard of its own holds the expected contents of every
(bank, row, column) and follows every request from acceptance to its last
data beat. Every test starts from random initial state seeded by the run.

6.1 Checks
----------

The checks below run in every test and are reported at the end of each
bench.

=====================  ======================================================================
Check                  Rule
=====================  ======================================================================
DRAM                   zero DramChannel violations, which include every timing, the debt
                       limits of -8 and 9, the power states and the reset
Read data              each beat carries the rtag of an open read, comes no earlier than
                       t_rl after its RD and once only, and matches the scoreboard on data
                       and check bits, with masked words of earlier writes kept
Write data             both beats at t + t_wl and t + t_wl + 1 with the request's wmask,
                       data and check bits
Column order           every RD and WR is the oldest request queued to its column
Hazard release         exactly one o_wr_rel pulse per hz_valid write, from one cycle before
                       its WR to 4 cycles after it, and none for a write dropped by reset
Completion bound       every command within T_CH of acceptance (6.2), every request done
                       within T_CH plus its data tail
Read return            a beat held back by i_rsp_ready keeps its payload (also an assertion)
Queue                  at most 64 requests accepted and not yet issued
Reset                  o_dram_rst_n low from the second reset cycle and in cycle 0 after
                       reset, high in cycle 1, and no beat or release for an abandoned
                       request
Power                  PDE and SRE only with their enable set, after pd_idle or sr_idle quiet
                       cycles, with nothing queued and with no request on i_req_valid in the
                       cycle of their choice, which is the cycle before the edge that shows
                       them. PREA and SRE only when no bank was held in the cycle of their
                       choice or the one before. The exit follows i_wake within 6 cycles, or
                       t_cke + 2 after the entry if that is later. An entry must come once
                       the quiet time passes the threshold by the slack of 6.2, and
                       self-refresh once it does so after the last hold
Power-down entry       an idle, powered-up channel with pd_enable set sends PDE pd_idle
                       cycles into its idle stretch, or within the waits of 6.2 after the
                       commands sent meanwhile, plus 4 cycles, unless a refresh is forced or
                       self-refresh is due
PDE and refresh        no PDE while every open row is held and a precharged bank that is
                       not held owes a refresh, unless i_wake came within 66 cycles before
                       the choice (6.2)
Row close              every PRE closes its row for a reason of the interface specification
                       (section 11.8): a queued request to another row of the bank, a
                       forced refresh (the channel's count of the bank at P + 1 or more,
                       6.2), or row_idle cycles with no request queued for the row (6.2).
                       A request counts for its row from the cycle of its handshake, a
                       bank held in the cycle of the choice is not closed for idleness,
                       and while nothing is queued no row is closed for idleness at the
                       1st to 8th edge after i_wake. The next command after a PREA is
                       SRE, unless a request, i_wake or a hold came from the cycle of its
                       choice on
Refresh ceiling        no bank owes more than P + 1, with P = min(ref_postpone, 8), and
                       inside the window of a lowering of ref_postpone (6.2) no bank owes
                       more than the old P + 1
Lowered postponement   inside the window of a lowering, a debt that the second or a later
                       tick leaves above the new P + 1 is no higher than after the tick
                       before, and no ACT, RD or WR goes to a bank that has owed more than
                       the new P + 1 at each of the four edges before it. The window must
                       end by the fourth tick where t_refi is at least 4 x t_rfcpb + 256,
                       and within the repay limit of 6.2 otherwise
Refresh preconditions  REFPB only to a bank that owes at least one refresh, and REFAB only
                       when no bank owes less than zero and one bank owes at least one, both
                       in the channel's count (6.2)
Held bank refresh      REFPB to a bank held in the cycle of its choice only when the
                       channel's count of the bank is above P, that is when it is forced
Events                 ACT, RD, WR, REFAB and REFPB events equal the commands seen. PD and SR
                       events are within one of the cycles in power-down and self-refresh.
                       Postpone events lie between the low and high tick counts of 6.2
Assertions             no assertion of the design fails
=====================  ======================================================================

6.2 Bounds and counts
---------------------

The completion bound is T_CH of the specification (section 10.2), computed
from the registers of the run with Q_CH = 64. A request is held to the larger
of the T_CH at its acceptance and the T_CH of the registers in force, and a
request accepted inside the window of a lowering takes the old P. It also
gets one cycle for each read beat refused after its acceptance and for each
read beat owed at its acceptance, and t_init + 2 if it was accepted before
the DRAM was initialized. The data tail is t_rl + 6 cycles for a read and
t_wl + 6 for a write.

The window of a lowering of ref_postpone opens at the edge at which the new
value reaches the scheduler and ends at the first DRAM tick that leaves
every debt within the new P + 1. The old P is the highest P since just
before the first lowering, and a second lowering inside the window starts
the count of ticks again. Ticks are counted from the first DRAM tick at or
after the lowering. The specification lets debts stay above the new P + 1
for three ticks and compares the debts left by the second and third of
them, so ticks 1 to 3 may leave debts above it and the fourth may not. Below
t_refi = 4 x t_rfcpb + 256 the specification gives no limit. The bench then
requires the window to end within 12 + ceil(40 x R / (t_refi - R)) ticks,
with R = t_rfcpb + t_rp + 16, which is four times the time that ten
refreshes per bank take at one per R cycles while the ticks go on.

The channel takes its refresh tick up to four cycles ahead of the DRAM. The
channel's count of a bank is therefore the DRAM debt, or the DRAM debt plus
one for a command within four edges of the next DRAM tick. A refresh there
may leave a bank at -1 until the tick, and REFAB leaves a bank that owed
nothing at -1.

A command seen at edge P was chosen in cycle P - 1 from the inputs of that
cycle. A request is queued for its row from the cycle of its handshake to the
cycle in which its RD or WR is chosen, and an ACT counts as a request in the
cycle before it. The row-close check takes the idle time of a row as the
number of cycles from the last cycle with a request queued for it to the
cycle of the PRE's choice. It accepts a PRE at edge C + row_idle after the
row's last column command at C, one cycle earlier than a count of whole
idle cycles before the choice would allow, because the specification does
not say whether the cycle of the choice counts.

For CH_POSTPONE each DRAM tick is compared with the five edges that end at
it. The low count adds one when at every edge a bank owed a refresh, and the
high count adds one when at some edge a bank did. Edges in self-refresh count
nothing, and the edges of SRE and SRX may count either way. The run ends at
least five cycles before the next tick and eight after the last one.

A missing PDE or SRE is reported once the channel has been quiet for the
threshold plus row_idle + 2 x t_rp + t_rfcpb + t_xp + t_cke + t_ras + t_wr +
64 cycles. Quiet time starts after the last command or data beat, t_rfcab
after the last refresh and max(t_xs, t_xp) after the last exit.

The power-down entry check holds PDE to a much tighter time. An idle stretch
starts in the cycle after the last request is done, that is after its last
write beat and hazard release or its last read beat returned to the slice,
and neither a refresh nor a power-down ends it. Each edge of a powered-up
channel with pd_enable set is judged while the stretch lasts, the DRAM is
initialized, no bank owes more than P in the channel's count (with the lead
of a tick) and self-refresh is not due. Self-refresh is due with sr_enable
set, no hold in the two cycles before the choice and the stretch within 4
cycles of sr_idle. PDE is due at the latest of three edges: the start of the
stretch plus pd_idle, the edge after the last one that was not judged, and
the end of the wait of every command sent, given in the table below. A NOP
more than 4 cycles after that edge is reported once per stretch. The 4
cycles cover the cycle of the choice and an idle count in the channel that
starts up to three cycles before the bench's.

=========  ======================  =======
Command    Wait                    Default
=========  ======================  =======
ACT        max(t_ras, t_rcd)       15
RD         max(t_rtp, t_rl + 2)    10
WR         t_wl + 2 + t_wr         12
PRE, PREA  t_rp                    7
REFAB      t_rfcab                 160
REFPB      t_rfcpb                 72
PDX        t_xp                    4
SRX        t_xs                    170
PDE, SRE   t_cke                   3
=========  ======================  =======

These are the precharge and refresh spacings of specification 11.4 and the
exit times, so an idle close, the refreshes that specification 11.5 lets an
idle channel issue and the PDE after them are each allowed their spacing and
no more. The wait of a REFPB applies to the next command of any bank, which
leaves a channel up to t_rfcpb of slack between REFPBs to different banks.
Waits for row_idle and for the 64 cycles after i_wake are not allowed,
because neither may delay PDE (specification 11.6).

A PDE is also judged against the refreshes that an idle channel may issue.
When every open row was held in the cycle of the choice and in the one
before, and a bank that was precharged and held in neither cycle owes a
refresh in the DRAM's count, which the channel's count never trails, REFAB or
REFPB was allowed, so the PDE is reported. It is excused when i_wake came
within 64 cycles before the choice, plus two cycles for the channel to
register the hint.

6.3 Tests
---------

The tests are run lines of the "channel scheduler" block of dv/tests.list,
each with a time-out of 120 seconds.

============================  ==================================================================
Test                          Covers
============================  ==================================================================
chan_rand_default             200,000 cycles of random traffic over all banks with default
                              timings, held rows, long idle gaps and random back-pressure
chan_rand_timings             eight runs of random registers, each timing from its minimum
                              (2 for t_wl and t_ccd, t_rl + 2 - t_wl for t_rtw, 1 for the
                              others) to about twice its default, with random scheduler,
                              postpone and power settings
chan_row_hit_refresh          one bank streaming row hits for P + 5 refresh intervals with P of
                              8, 3 and 1. The bank must postpone to at least 2 and no more than
                              P + 1, be refreshed, and reopen its row
chan_same_column_order        two banks, four columns and half writes with masks, then 200
                              write, read, conflict, masked write and read rounds on one column,
                              once with default settings and once with age_cap 8, row_idle 4
                              and watermarks of 4 and 1
chan_backpressure             read return held off for 100 to 1,500 cycles at a time
chan_idle_refresh             12 idle intervals with one REFAB each and no REFPB. Then rows held
                              in banks 1, 7 and 10 after traffic, for P + 6 intervals. Each
                              held open bank must reach P + 1 and be forced, and every bank not
                              held must end at 1 or less. Then 10 intervals unheld with at least
                              7 REFAB and every debt at 1 or less
chan_stream_util              row-hit reads and then writes over four banks with refresh
                              running. Reads must reach 85% data-bus utilization
chan_power_states             a held row kept open across power-down, then traffic with idle
                              gaps for power-down alone, both states, and self-refresh alone,
                              with random held rows in every other phase
chan_reset_traffic            four resets in mid-traffic, each followed by a write and a read of
                              one column in the first cycle after reset
chan_inject                   one-bit and two-bit flips reach exactly the next WR
chan_sched_policy             the scheduling rules of 6.4, with watermarks of 12 and 4 (age_cap
                              1000) and 24 and 8 (age_cap 256), and age_cap 64 for the row-hit
                              and mixed phases alone
chan_fill_hold_refresh        32 samples, each holding one bank (closed) in an idle channel with
                              power-down and self-refresh off, waiting for a refresh tick and the
                              per-bank refreshes after it, then pushing a write to the held bank.
                              With no refresh between acceptance and WR, the WR must follow
                              acceptance within 64 cycles (interface specification 5.7, whose
                              bound counts from the earlier last R beat). At least 16 samples
                              must count
chan_fill_hold_self_refresh   eight samples per variant (power-down off, then on) that hold one
                              bank for sr_idle + 200 to 900 idle cycles with self-refresh on. No
                              SRE may come during the hold, and with power-down off the write
                              that follows must issue within 64 cycles of acceptance. After each
                              hold ends the channel must enter self-refresh
cov_prea_sre                  eight rounds per variant (power-down off, then on with pd_idle 24)
                              of reads and writes to one to three banks with sr_idle 64 and
                              row_idle 200, clear of refresh ticks. After the last RD or WR the
                              channel must issue exactly PREA and SRE (PDE, PDX, PREA and SRE
                              with power-down), PREA 64 to 112 cycles after that column command
                              and with every accessed row still open. Each later round starts
                              with SRX, and its reads of earlier writes are checked
chan_hold_rise_sre            two quiet rounds per variant (power-down off with row_idle 8, then
                              on with row_idle 200) give the distance from a lone WR to SRE and
                              to PREA. Eight later rounds raise i_row_hold for 120 cycles in the
                              cycle in which SRE or PREA would be chosen, or one or two cycles
                              earlier. Neither may come during the hold, and the channel must
                              enter self-refresh after it
chan_row_idle_arrival         a row opened by a read or a write, then a read of that row taken
                              around the first cycle in which the row may be closed for
                              idleness (row_idle after its column command, or later where tRAS,
                              tRTP or the write recovery binds). Powered up with row_idle 4, 32
                              and 200, the read comes unannounced or with i_wake 3 or 6 cycles
                              ahead. From power-down with row_idle 32 and 200 and t_xp of 4 and
                              1, i_wake comes from 2 cycles before that first cycle to 250
                              after it, and the read 3 to 6 cycles after i_wake, with no
                              refresh owed and no tick near. A read that comes, or is
                              announced, while its row is still open or before the row may
                              close must find it open, with no PRE or ACT to its bank and its
                              RD at the first edge that the timings allow
chan_postpone_lowered         24 cases of ref_postpone lowered from 8 to 0, 8 to 2, 5 to 0, and
                              8 to 4 followed by 4 to 0 before tick 1 or 2 of the window. The
                              lowering comes 0 to 8 cycles before a DRAM tick in about two
                              cases of three and anywhere in the interval otherwise. Each kind
                              runs with random timings where t_refi is 4 x t_rfcpb + 256 to
                              1,200 above it (a third of them exactly on it), and with t_rfcpb
                              16 to 255 and t_refi from T_REF + 1 to 4 x t_rfcpb + 255. Debts
                              are built up by sleeping through new P + 2 to old P ticks in
                              power-down, by one to four held banks over old P + 2 ticks, or by
                              a stream of row hits to every bank over old P + 2 ticks, which
                              runs on through the lowering. Random requests come from up to 40
                              cycles before the lowering to one or two ticks after it in half
                              of the other cases, and the holds of half of the held cases last
                              through the window. Every case must find a debt above the new
                              P + 1 at the lowering and see its window end. Self-refresh is
                              off, because SRX clears the debts. The test also runs as
                              chan_postpone_lowered_twin with the completion-bound checker of
                              section 7 bound
chan_wake_refresh             six reads that wake a channel from power-down after a tick in
                              power-down left every bank owing, to the open row and to a closed
                              bank in turn. The read's ACT or RD must be the first command after
                              PDX, at the first edge that t_xp allows. With the rows then open
                              and not held, no refresh may come in the next half interval, in
                              which the channel must power down with the read's row open
chan_pd_refresh_owed          63 cases in which a full-sector write wakes a channel asleep with
                              every row closed and a refresh tick follows its WR. In 45 the row
                              stays open, over ref_postpone 0 to 8, 0 to P earlier debts,
                              pd_idle 8 to 24 and row_idle 84 to 255, including pd_idle 17 and
                              row_idle 181 at P = 8 with 0 and 3 earlier debts. Unless a refresh
                              is forced, PDE must be the next command, at most 4 cycles after
                              pd_idle from the last write beat and after t_rfcpb from any REFPB
                              sent while the write was queued, with the row open and every debt
                              kept, and no command may follow within row_idle + 64 of the WR. A
                              forced refresh must refresh every bank over P and close the row
                              of its bank. In nine cases row_idle of 8 to 32 closes the row with
                              pd_idle 64 to 200, and the channel must repay by REFAB while no
                              bank owes less than zero, then by REFPB what some banks owe more,
                              then send PDE with every debt at 0 or -1. In nine the row is held,
                              and every other bank must be refreshed by REFPB for what it owes,
                              never twice within t_rfcpb, before PDE with the held row open. No
                              such refresh may come within t_rp of the close or 64 cycles of
                              i_wake
chan_pd_idle_close_refresh    166 cases in which 120 writes leave bank 5 open and owing a
                              refresh while REFAB is not allowed, because bank 0 is held with
                              its row closed and a tick falls inside the stream, or because an
                              ended hold of bank 5 over two ticks and a REFAB have left every
                              other bank at -1. pd_idle runs from 4 to 30 at row_idle 20, and
                              row_idle 12, 33 and 47 each take the pd_idle values that end
                              row_idle from 14 cycles before the edge at which PDE is due to 4
                              after it. Where the idle PRE of bank 5 comes first, its REFPB must
                              follow no earlier than t_rp after it, PDE no earlier than t_rfcpb
                              after the last REFPB and no later than the power-down entry check
                              allows, with no REFAB and no command but REFPB to unheld banks
                              that owe, every unheld debt at 0 or below and the held debt kept.
                              Otherwise PDE must come first with the row open. Each kind must
                              see the PRE come first at every edge from t_rp + 4 to 4 cycles
                              before the due edge
chan_pd_request_no_hint       256 cases in which a read or a write reaches a channel in
                              power-down (pd_idle 8 to 120) or self-refresh (sr_idle 300 to
                              2,500, power-down off and on) with i_wake low throughout. The
                              channel sleeps with the row of an earlier write open or with every
                              row closed, and owes refreshes in some cases from ticks slept
                              through before or after the entry or from a tick after the write.
                              The handshake comes from 2 cycles before the PDE edge to 6 after
                              it, or from t_rp + 2 cycles before the SRE edge to 2 after it,
                              both measured in a first run of the same bench, or long after the
                              entry. The channel must leave each state it is in at or after the
                              handshake by its own exit, the RD or WR must follow within T_CH of
                              the handshake, and a write must read back. In power-down a hit to
                              the open row must find it, with no ACT, PRE or PREA ahead of its
                              column command
chan_pd_held_and_open         24 cases in which two writes wake a channel asleep with every row
                              closed and every bank owing 1 to P refreshes, for P of 8, 3 and 1,
                              pd_idle 8 to 150 and row_idle 200 to 255. One write goes to a bank
                              held from its push on and the other to a bank that is not held.
                              With the hold, every other bank must be refreshed by REFPB until
                              it owes nothing, never twice within t_rfcpb, the two open banks
                              must keep their debts, and PDE must follow no earlier than t_rfcpb
                              after the last REFPB and no later than the power-down entry check
                              allows, with both rows open. The same case without the hold must
                              see no refresh after the last write beat, and PDE within the same
                              limit, which is pd_idle after that beat unless a REFPB sent while
                              the writes were queued ends later, with both rows open and every
                              debt kept. t_rfcpb is set low enough that one REFPB per t_rfcpb
                              cycles ends before row_idle, and the writes are announced where
                              pd_idle outlasts the 64 cycles after i_wake
============================  ==================================================================

6.4 Scheduling policy
---------------------

A policy monitor follows the queue from the acceptances and the commands and
checks the scheduling rules of the interface specification (section 11.8).
Reads go to banks 0 to 7 and columns 0 to 15, and writes to banks 8 to 15 and
columns 16 to 31, so that no read and write meet on a bank or column. Power-down
and self-refresh are disabled. A request counts as seen by the channel 6 cycles
after its acceptance, and up to two WRs may be chosen and not yet driven. A
verdict is dropped when its bank is refreshed within t_rp + 16 cycles, because
a forced refresh goes ahead of any request. The rules are listed below.

=====================  ======================================================================
Rule                   Check
=====================  ======================================================================
Read priority          no WR while fewer than wr_hi writes are queued and a read is ready,
                       unless a batch may still be running (the queue last held wr_hi
                       writes and has not fallen to wr_lo). A read is ready once seen
                       and when no refresh holds its bank
Write batch            no RD while a batch is sure to run, that is, from wr_hi + 2 seen
                       writes until the seen writes fall to wr_lo + 2, while a write is
                       ready
Batch length           a queue raised to exactly wr_hi writes, or wr_hi plus 3 or 6 more
                       arriving back to back, is served with exactly that many writes less
                       wr_lo before the next RD, with reads waiting throughout
Row hits               a row with a seen hit queued is closed only when a request has
                       waited age_cap - 1 cycles or more, or for a refresh
Age cap                an ACT to a bank with a request over the cap opens the row of the
                       oldest of them. A conflict behind a stream of row hits is served no
                       earlier than age_cap after acceptance and no later than age_cap +
                       t_ras + t_rtp + t_rp + t_rcd + 22, with at least age_cap / (4 x
                       t_ccd) hits served first, and a second conflict follows the first
Requests over the cap  the read and write rules are suspended while any request has waited
                       age_cap - 1 cycles or more
=====================  ======================================================================

The test runs four rounds with writes held below wr_hi behind reads (every WR
must follow the last RD of the round), four rounds of watermark batches, two
rounds of row hits with two conflicts, and 12 bursts of mixed traffic with row
conflicts and at most 28 requests queued. It fails unless the read rule, the
row-hit rule and the age-cap rule each had a chance to be broken. The write
batch rule is not required to arm, because the channel usually starts the
batch before the bench can be sure of it. The batch length check bounds it in
every run. Reads and writes to one bank are not mixed in this test.

6.5 Results
-----------

make regress with SEEDS=1-24 and REGRESS='^(chan_|cov_prea_sre)' runs the
tests of 6.3 and the five runs with the completion-bound checker of section
7 (harness chan_twin). It was last run on 24 seeds before the power-down
entry and PDE checks and chan_pd_refresh_owed were added, with the 20 tests
then in the list. The results are listed below.

=========  ======  ================================================================
Seeds      Passed  Tests
=========  ======  ================================================================
1 to 24    24      every test of 6.3 but chan_sched_policy and chan_pd_refresh_owed,
                   and the five chan_twin runs
1 to 24    21      chan_sched_policy, which fails seeds 13, 17 and 20
=========  ======  ================================================================

chan_sched_policy fails seeds 13, 17 and 20 because its third variant arms
the read rule in 98 and 88 cycles with seeds 13 and 17, and the row-hit rule
in 64 and 94 cycles with seeds 13 and 20, below the 100 cycles that the test
requires. Its stimulus falls short there, and none of its policy rules is
broken in these runs. No PRE in the 600 runs closed a row without a reason
of the row-close check (687,502 idle, 2,567,813 conflict, 100,598 forced
refresh and 566 PREA closes), and chan_row_idle_arrival found every row it
needed open. chan_backpressure ran 66,416 and 66,348 cycles of
traffic with seeds 7 and 8 and at most 61,410 with the others, and completed
at least 2,061 reads.

In chan_postpone_lowered every window where t_refi is at least 4 x t_rfcpb +
256 ended by tick 3 (53 of the 288 at tick 1, 197 at tick 2 and 38 at tick
3). The other windows ended by tick 17, and 13 of them after tick 9. The
22,968 requests taken inside a window waited at most 0.77 of T_CH with the
new P, so T_CH with the old P was never the deciding bound. In 126 of the
144 cases with two lowerings the second came while the first window was
open.

With the power-down entry and PDE checks, the same run was last made on
seeds 1 to 8 (SEEDS=1-8). It ran the 24 tests of the list and the five
chan_twin runs, and all 232 runs passed. In them 12,504 PDE ended a judged
idle wait, the latest 2 cycles after its due edge, and 8,246 PDE came with
every open row held, of which 68 left a refresh owed within 66 cycles of
i_wake and were excused.

Both checks were shown to fail, on the 21 tests and 208 runs of the list at
the time. The scheduler of the previous release, which kept an idle channel
that owed a refresh powered up until row_idle closed its row, failed 49 of
the 208 runs: chan_pd_refresh_owed, chan_wake_refresh,
chan_row_idle_arrival, chan_postpone_lowered and its chan_twin run on every
seed, chan_fill_hold_self_refresh on seven and chan_rand_timings and its
chan_twin run on seed 8. With pd_idle 17 and row_idle 181 it sent PRE 182
cycles after the WR, REFAB at 189 and PDE at 349, and with four debts PDE at
829. With its i_wake allowance removed, the PDE check failed seed 1 of
chan_fill_hold_self_refresh and chan_postpone_lowered on PDE sent 58 and 57
cycles after i_wake.

A channel woken with debts owed sends REFPB to up to five banks while the
write waits for t_rcd, which specification 11.5 allows because the write is
queued and its WR is not delayed. The last of them holds PDE until t_rfcpb
after it, so with earlier debts chan_pd_refresh_owed sees PDE 71 cycles after
the WR rather than 22 at pd_idle 17.

chan_pd_request_no_hint and chan_pd_held_and_open passed on all eight seeds.
In 38 cases per seed of chan_pd_request_no_hint the request is first shown on
i_req_valid in the cycle of the edge at which PDE or SRE is seen. The entry
was chosen in the cycle before, when no request was shown, and the Power
check judges it against that cycle. In these cases the channel left
power-down or self-refresh 3 cycles after the handshake and served the
request. Over all cases the column command came at most 180 cycles after the
handshake, after a self-refresh exit, against a T_CH of 4,377.
chan_pd_held_and_open repaid every bank that was precharged and not held
under the hold, with PDE t_rfcpb after the last REFPB, and sent no refresh in
the idle stretch without it.

The Power check was shown to fail on two copies of the bench, each run on
chan_pd_request_no_hint with seed 1. A copy that held i_req_valid low in the
first cycle of each request, while counting the request as shown from that
cycle, failed the check in each of the 32 cases whose request is first shown
in the cycle before the PDE or SRE edge, and in no other case. A copy that
counted each request as shown one cycle before it was driven failed the
check in the 38 cases above, and in no other case.

The scheduler of the previous release was run on seeds 1 to 4 before the Power
check judged the entry against the cycle of its choice, and was not run again.
It failed chan_pd_held_and_open in all 24 cases on each seed. Under the hold
it closed the open row that was not held at row_idle and refreshed its bank
before PDE. Without the hold it closed both rows at row_idle and repaid by
REFAB, with PDE 363 to 1,513 cycles into the idle stretch. It woke for
requests without i_wake as the current scheduler does, so it failed
chan_pd_request_no_hint only in the same 38 cases and in the 32 other
power-down cases whose debts were owed before the write, where it closed the
row at row_idle and repaid them before PDE.

The bench does not check the REFPB rotation order, the rule that REFAB is
issued only with no request queued, or the five spacings that the DRAM
model leaves unchecked (t_rp before a refresh or SRE, REFPB to one bank
within t_rfcpb, REFAB or SRE within another bank's t_rfcpb, and SRE with a
read beat due). chan_pd_refresh_owed checks the first two in its own
cases.

7. Formal proofs
================

The proofs are run by SymbiYosys at small sizes by make formal, which runs two
proof tasks at a time and prints each task's result with its kind: proved,
bounded at N cycles, or cover. Each harness in dv/formal/ models the unit's
neighbours by assumptions and checks its properties with immediate
assertions. A proof is either unbounded (abc pdr, or k-induction that closed)
or bounded, in which case the table gives its depth in cycles from reset and
the task name carries it. A bounded proof shows only that no property fails
within that many cycles of reset. Every proof file has a cover task that
reaches its corners, so a proof that holds only because the harness blocks
the case is caught. The host port limit proof has a bounded stream task in
its place, which asserts that both limits are reached. make formal fails on any task that does not pass, uses
more than 600 s of processor time in one process, runs for an hour or cannot
run. Only a task waived in the known issues of the
README may fail without failing the run, and only on the assertions that its
waiver names.
The following table lists the results of make formal.

=============================================  ======================  ================  ======  ========
Property                                       Unit                    Proof             Result  Time
=============================================  ======================  ================  ======  ========
Count equals accepted pushes less pops, never  bdz_fifo (DEPTH 3 and   abc pdr           pass    1 s, 2 s
above DEPTH, and flags match it                4, WIDTH 2)
A tracked item leaves after exactly the items  bdz_fifo                abc pdr           pass    1 s, 2 s
ahead of it, with its data
Grant is one-hot, goes to a requester, exists  bdz_rr_arb (N 3 and 4)  abc pdr           pass    1 s, 1 s
whenever a request does, matches its index
A requester held high is granted within N      bdz_rr_arb              abc pdr           pass    1 s, 1 s
grants
Occupancy and address of any entry match its   bdz_router_hazard (64   k-induction       pass    15 s
allocation and release history                 entries)
No entry allocated twice, also for a held      bdz_router_hazard       k-induction       pass    15 s
offer, and release only of an occupied entry
The probe answer one cycle later equals the    bdz_router_hazard       k-induction       pass    15 s
table, with a write admitted in the probe
cycle
Each bank's owed count equals the ticks less   bdz_chan_refresh        abc pdr           pass    37 s
the refreshes, within -1 and min(P, 8) + 1     (t_refi 2 to 6)
Interval ticks come exactly t_refi cycles      bdz_chan_refresh        abc pdr           pass    37 s
apart
A queued request issues within T_CH (a read    bdz_chan_sched          bounded, depth    pass    49 s
stream to bank 15, t_refi 1000, T_CH 65)       (QUEUE_SLOTS 1)         74
A queued request that meets no forced bank     bdz_chan_sched          bounded, depth    pass    33 s
issues within 8 cycles                         (QUEUE_SLOTS 1)         17
A queued request that meets no forced bank     bdz_chan_sched          bounded, depth    pass    77 s
issues within 14 cycles                        (QUEUE_SLOTS 2)         22
No superblock and no set and way has two       bdz_miss_tracker        bounded, depth 9  pass    15 s
valid entries                                  (ENTRIES 4, NODES 8)
An entry is released only when its sectors,    bdz_miss_tracker        bounded, depth 9  pass    15 s
write-backs, read-out and fix-up are done and
its list is empty
A waiter keeps its entry valid until popped,   bdz_miss_tracker        bounded, depth 9  pass    15 s
and is never replayed after its pop
A later waiter of an entry is replayed only    bdz_miss_tracker        bounded, depth 9  pass    15 s
after a new replay of each earlier one, or
after the earlier one was popped
No tag-cache line has two line entries         bdz_miss_tracker        bounded, depth    pass    200 s
                                               (4096 sets, 256 lines,  22
                                               ENTRIES 6, LINES 2,
                                               NODES 6)
A line entry leaves WAIT_OLD, and is           bdz_miss_tracker (as    bounded, depth    pass    200 s
installed, only while no data entry has its    above)                  22
old set
A waiter put back during a pass leaves the     bdz_miss_tracker (as    bounded, depth    pass    170 s
tail in place while a lookup that joined       above, three sets on    20
after the install is listed                    line 0)
A line waiter is performed only while no       bdz_miss_tracker (as    bounded, depth    pass    148 s
older waiter of its set is listed in its       above)                  18
entry. A list that puts waiters back at the
tail still passes at this depth
The head of an ID is its oldest open burst,    bdz_host_order          bounded, depth    pass    5 s
one head per ID, and occupancy matches the     (ENTRIES 4, two IDs)    11
allocations
R beats of a burst come after every earlier    bdz_host_port (full     bounded, depth 8  pass    169 s
burst of its ID, from its own return slots,    size, reads only)
with RLAST on its last beat
The B of a burst comes in its ID's order,      bdz_host_port (full     bounded, depth    pass    190 s
after every sector of it completed             size, writes only)      10
No AR (AW) is taken while 32 reads (writes)    bdz_host_port (full     k-induction       pass    149 s
are open at the ports                          size, free inputs)
No B is given while no write is open           bdz_host_port (full     k-induction       pass    149 s
                                               size, free inputs)
One-beat reads and writes offered in every     bdz_host_port (full     bounded, depth    pass    330 s
cycle reach 32 open of each, which are then    size)                   76
refused
A far read ID and a far write ID are issued    bdz_far_mgr             bounded, depth    pass    83 s
only while not open                                                    12
The AW of a sector waits while a far read of   bdz_far_wr (RD_N 4)     bounded, depth    pass    20 s
it is queued or open                                                   10
=============================================  ======================  ================  ======  ========

The results are those of one run of make formal on the work tree of this
revision, on the shared 8-core machine under a load of 20 to 40, which took
731 s of wall time and 687 processor seconds on 2 jobs and passed. The time
column is the wall time of each task in that run, as make formal prints it. make formal starts the
tasks longest first by the times of the last run in its output folder, and a
task without a time first. The task list replaced host_port_read_bmc10 and
router_hazard_bmc12 under abc bmc3, which timed out at 600 s on a loaded
machine, by host_port_read_bmc8 and router_hazard_bmc10 under smtbmc, and
router_hazard_bmc10 has since become router_hazard_prove. The
channel cover task with all four corners at depth 16 timed out at 600 s, so
its corners are now split into chan_sched_cover and chan_sched_cover_waits.
Both run under Bitwuzla and write no waveform. Under Yices
chan_sched_cover_waits timed out at 600 s under a load of about 27, and
Bitwuzla spent about two minutes writing each of its waveforms.
The hazard table's proof was k-induction of depth 4 until its admitted write
became a pending entry one cycle late, after which the induction under Yices
did not close within 10 min and the proof was bounded at 10 cycles. It is
k-induction of depth 2 again, under Bitwuzla, with the harness unchanged.
abc pdr did not close it within 9 min. Run by hand, the induction failed at
the check that the free flag matches the table on a copy of
bdz_router_hazard whose next free flag left out the channel releases, a
fault that needs at least 63 entries occupied, far beyond the old bound. A bounded
depth counts the cycles from reset, the first of which is a reset cycle.

The refresh proof assumes that the scheduler refreshes a forced bank before the
next interval tick. That assumption is checked in simulation by the assertion
a_forced_refreshed_in_time. The harnesses read the RTL with SYNTHESIS defined,
because the proof front end does not take the RTL's own concurrent assertions.
Every property of the FIFO, arbiter, hazard table and refresh rows has a
simulation twin among the assertions at the end of its module (for example
a_tracked_item_in_order, a_granted_within_n, a_probe_matches_table and
a_tick_spacing), which run in every test. The twin
of the owed-count equality is the pair of floor and ceiling bounds.

7.1 Channel completion bound
----------------------------

The channel proof runs the whole bdz_chan_sched with one or two queue places
(QUEUE_SLOTS) and checks that a queued request issues its column command
within a bound, counted from its handshake. The bound is T_CH of the interface
specification (section 10.2) with the queue depth in place of Q_CH, extended
by one cycle for each cycle in which a read beat waits on i_rsp_ready. The
register values of the proof are listed below.

=============================  ===========================================
Register                       Value
=============================  ===========================================
t_rcd, t_rp, t_ras, t_rrd,     1
t_wr, t_rtp, t_wtr, t_rfcab,
t_rfcpb, t_xp, t_xs, t_cke,
t_init
t_rc, t_rl, t_wl, t_ccd,       2
t_rtw
t_faw                          4
t_refi                         40 (1000 in the spec task), and 3 up to
                               that value until initialization ends
age_cap                        2
row_idle                       2
wr_hi, wr_lo                   1, 0
ref_postpone                   0
pd_enable, sr_enable           0
=============================  ===========================================

With these values C_ACT is 9 cycles, C_CMD 14 and T_REF 46. T_CH is defined
only where t_refi exceeds T_REF, so it is not defined at a t_refi of 40, and
at 1000 it is 65 cycles for one queue place. The interval register may hold
another value while the DRAM initializes, so the first refresh tick can fall
at any cycle of the proof, and with ref_postpone 0 that tick forces every
bank. The harness models the DRAM's read beats at t_rl after each RD.
Requests use any bank, two rows and two columns, and carry no data.
i_rsp_ready, i_row_hold and i_wake are free. Reset is applied in the first
cycle only, and the registers keep their values after initialization. The write buffer's data array is read as zero, because its
data reaches only the write data pins.

A tick that forces all 16 banks sends a PRE and a REFPB to each bank, lowest
bank first, ahead of a request to bank 15. An earlier T_CH counted only
(P + 1) x t_rfcab for refresh, and with one queue place and a t_refi of 40
chan_sched_spec_q1_bmc26 found a read that waited 20 cycles against 18. The
specification's T_REF now counts the forced burst. Because T_REF exceeds
2 x 16 + C_ACT, T_CH is at least about 60 cycles at any register values, and a
bounded proof can find a longer wait only for a request accepted T_CH cycles
before its depth. chan_sched_spec_q1_bmc74 therefore runs to 74 cycles at a
t_refi of 1000 and checks T_CH fully for requests accepted in cycles 4 to 7,
and for later requests as long as the proof runs. Its stimulus is a read
stream to bank 15 with read data taken at once, and the first tick is free,
so a forced burst can fall in any cycle of the proof. The same task with a
bound of 19 cycles in place of T_CH failed at cycle 24, on a read that
waited 20 cycles behind a forced burst, which shows that the check is
reached. That run, made by hand at a depth of 70 cycles, is not part of make
formal.

The two unforced tasks check every request whose wait meets no forced bank
against a tighter bound, 8 cycles for one place and 14 for two, at a t_refi
of 40. T_CH is not defined there, and where it is defined it exceeds these
bounds. Because a bounded proof sees only the first cycles after reset, they
cover requests accepted up to cycle 7 and 6 respectively (requests are taken
from cycle 4), with the first tick at any cycle. They are tighter than T_CH
by choice, from random runs of the harness, so a failure of theirs alone is
not a fault of the design. Two cover tasks with two places reach a watched
request at a forced bank and one under the age cap (chan_sched_cover, cycles
6 and 7), and one with read stalls and one with an unforced wait of 8 cycles
(chan_sched_cover_waits, cycles 13 and 14). The second task sends requests to
bank 0 only, with the first tick late, which narrows the proofs' stimulus, so
the corners it reaches can also be reached in the proofs.

The simulation twin is bdz_chan_sched_props, bound into every instance of
bdz_chan_sched by bdz_chan_sched_bind.sv. It checks T_CH for every queue entry
at the registers in use and the full queue depth, with power-down and
self-refresh enabled as the tests set them, and skips only an entry that sees a
register change, which the specification's bound excludes (section 10.1). In
chan_rand_timings_twin, chan_row_hit_refresh_twin, chan_backpressure_twin and
chan_power_states_twin, run by make test with the corrected T_CH, it checked
85,610 requests, with a longest wait of 672 cycles against bounds of 2,025 to
4,608 cycles.

7.2 Host port
-------------

The host port proof runs the whole bdz_host_port at its full size (32 bursts
and 128 return slots each way), because its sizes come from the package. The
harness drives two IDs, full-width INCR bursts of one to four beats with all
strobes set, and a free router that takes every request, returns a credit per
request, two beats per read sector and one completion per write sector, in any
order and at any time after the request. The AXI manager holds each valid and
its payload until ready. One read and one write burst carry a mark address
bit. The router returns the beats of marked sectors with the error bit set, so
that the port answers them with SLVERR, and the harness checks that exactly
the beats of the marked burst carry SLVERR, after every earlier burst of its
ID and with RLAST on its last beat. That covers same-ID read order and a
return slot overwritten before it was read. The marked write burst must have
all its sectors sent and completed when the B of its position in its ID
arrives. The harness also checks the limits of 32 open reads and 32 open
writes and that no response comes without an open burst of its ID.

Reads and writes are proved in separate tasks, each with the other direction
idle, bounded at 8 cycles for reads and 10 for writes. The cover task reaches
a read burst that completes while a later burst of its ID is open, an R beat
of an earlier burst while the marked one waits, and the two write cases, at 5
to 8 cycles. The return buffer's data array is read as zero in the proof,
because no property reads data, so the data path from the array to RDATA is
checked only in simulation. The limits cannot fail within the depth of these
tasks, which ends well before 33 bursts can be accepted.

The limits are proved by a harness of their own, bdz_host_limit_formal, on
the whole port at full size with every input free after a reset in the first
cycle. It counts the open bursts at the ports, a read from its AR handshake to
its last R beat and a write from its AW handshake to its B, and asserts that
ARREADY (AWREADY) is low while 32 reads (writes) are open. The proof is
unbounded, by k-induction of depth 1, with the lemma that the port's own
counters equal these counts. The counts wrap as the port's counters do, so
that lemma alone does not catch a response without an open burst, which
would lower the count. For writes a second lemma closes this: the open
writes equal the valid entries of the write side's order table plus a B
loaded in its output register, and BVALID is asserted only while a write is
open. Run by hand, a copy of bdz_host_write that kept BVALID high after a B
handshake failed the induction at both checks, and a bounded run of the same
copy from reset gave a B with no write open in step 7 of its trace. The stream task
leaves the second lemma out, because the induction proves it. The same lemma
counted for one watched ID, which would cover the ID of each B, did not close
within 10 min under Yices or 5 min under Bitwuzla. The read side has no such lemma. Its beats pass through the
selection, a RAM stage and a four-entry output queue, and the lemma would
have to count the bursts and last beats held there and rule out two bursts
that share a return beat, which needs invariants of the return-slot ring. A
read response without an open burst, and any response without an open burst
of its ID, are therefore checked only by the order tasks above within their
depth and by bdz_host_port_props in simulation. The stream task offers one-beat reads and
one-beat writes with their data in every cycle, holds R and B back and
returns each request's credit in the next cycle. It asserts that from cycle
72 on 32 reads and 32 writes are open and AR and AW are refused. Run by hand,
a cover of the same stimulus with one direction at a time reached 32 open
bursts with a further AR or AW offered at cycle 34. The stream task failed
when its check was moved to cycle 60, and the proof failed its induction
when run with a read limit of 31, so both checks can fail.

The simulation twin is bdz_host_port_props, which checks the limits, the ID
of every response and, for two watched IDs, that each R burst ends after the
beat count of the oldest open AR of its ID (a_host_r_same_id_order), which
catches a reorder of two bursts of different lengths only. B order and the
return buffer are checked in simulation through the testbench's data model.

7.3 Checkers and assumptions
----------------------------

The miss tracker and far manager properties are kept in one checker per unit
(dv/formal/bdz_*_props.sv), which holds immediate assertions for the proof and
concurrent assertions for simulation. The host port and channel checkers run
in simulation only, beside the proof harnesses. The order table proof has its
assertions in its harness, and bdz_host_order_props checks the same rules in
simulation. The checkers are bound into the unit testbenches and the top level
by the files listed below. Each prints at the end of a run how often its
checks fired, so a run that checked nothing is seen.

==============================  ======================  ==================================
Checker                         Bound by                Tests
==============================  ======================  ==================================
bdz_miss_tracker_props          mt_twin.f               mt_rand_twin,
                                                        mt_wait_replay_order_twin
bdz_miss_tracker_props,         mt_line.f               mt_line_alloc_join and the
bdz_miss_tracker_line_props                             other mt_line tests
bdz_host_port_props,            host_twin.f             host_rand_twin,
bdz_host_order_props                                    host_backpressure_twin
bdz_chan_sched_props            bdz_chan_sched_bind.sv  chan_rand_timings_twin,
                                (harness chan_twin)     chan_row_hit_refresh_twin,
                                                        chan_backpressure_twin,
                                                        chan_power_states_twin,
                                                        chan_postpone_lowered_twin
bdz_far_mgr_props,              bdz_far_bind.sv         rand_small_mixed_twin,
bdz_far_wr_props                (harness top_twin)      far_write_mix_twin,
                                                        model_m6_far_write_hold_twin
==============================  ======================  ==================================

The proofs rest on the assumptions below, each of which is a rule of a
neighbour. In simulation the far manager checker asserts the hazard rule for a
watched sector that moves to each newly queued read when the last one has
nothing open (a_far_read_not_behind_write), and the far write checker asserts
the write order for every sector (a_far_wr_after_reads).

- Miss tracker: the pipeline allocates only a superblock that the answer of
  the cycle before reported unowned, in a way outside o_owned_ways, and
  victims carry superblocks that no entry owns. A replay passes only as the
  head of a done entry. Merges, hints, fix-ups, read-outs and maintenance are
  not driven.
- Miss tracker line owners: three sets share line 0 and one set has line 1.
  A lookup of an owned line joins its line entry, a line miss takes the free
  line entry and joins it, and a lookup of a line that holds its set takes a
  data entry or joins its owner. A line entry's replay is performed when the
  line holds its set, re-arms the entry when its pass has ended and is put
  back otherwise, whether or not a wait node is free. The read slot is taken and done, installs come
  after the fetch, and dirty updates name valid line entries, all at free
  times. Replays of data entries are only popped, so a performed replay that
  allocates a new data entry is not driven, and victims, merges, errors and
  maintenance are not driven either.
- Host order table: only a head that was not allocated in the same cycle
  retires.
- Far manager and far write path: a read of the watched sector does not enter
  while a write of it is in flight, far memory answers only open IDs, and
  sectors lie in eight sectors of one superblock.
- Channel scheduler: the register values above, held after initialization,
  no power-down or self-refresh, reset in the first cycle only, and read beats
  at t_rl. The twin checks the bound without the first two restrictions.
- Host port: the AXI rules of the manager, and a router that answers only
  requests it was sent, each exactly once. The limit proof assumes only a
  reset in the first cycle.

The checks listed below are not proved, and are covered by simulation only.

- The host port's order beyond the proof depth, that it sends no response
  without an open burst of its ID, and that it sends no R beat while no read
  is open. The limit proof covers only the B without any open write.
- The channel scheduler's completion bound for requests accepted later than
  the cycles above, and T_CH with any stimulus other than the spec task's
  read stream.
- The far manager's feed of queued and open reads to the far write path (the
  order proof drives that vector freely).

8. Line and branch coverage
===========================

Coverage is measured with Verilator 5.052 by make coverage, which calls
dv/coverage/run_coverage.py. The script builds every testbench of
dv/tests.list with line, branch and user coverage and with the assertions
enabled, runs every test of the list from a random initial state with the
seed given, merges the data with verilator_coverage into one lcov file and
takes every figure from lcov's summary. A line counts as reached when a
statement on it ran in any instance, and a branch when its arm was taken in
any instance. Branches are the arms of if, case and conditional operators.
Continuous assignments without a conditional operator are not measured by
the tool.

The long random tests run shorter under coverage, with the extra arguments of
dv/coverage/short_runs.txt, and every other test runs as in make test with
three times its limit of processor seconds. A build that differs from another
build of the list only by the property checkers of dv/formal/ is not made, and
its tests run on that other build (top_small on top_twin, chan on chan_twin,
and the host and miss tracker benches on their twins). The checkers only
observe the design, so these runs keep their stimulus and coverage and are
checked by the properties too. The shorter runs are listed below.

=========================  ===================  ===================
Test                       make test            make coverage
=========================  ===================  ===================
rand_small_mixed           1,500 bursts a port  600 bursts a port
rand_bursts                1,200 bursts a port  500 bursts a port
pointer_chase_far_bytes    2,500 reads          1,000 reads
=========================  ===================  ===================

Code is left out only by the rules of dv/coverage/exclusions.txt, each with
its reason, which the script turns into coverage-off line ranges before the
build. Two kinds of code are excluded: the assertion sections of every RTL
file, which are compiled only without SYNTHESIS, with their shadow state, and
constant functions evaluated during elaboration. The harnesses are compiled at -O1, and the
SystemVerilog testbenches at -O0 because they run briefly.

make coverage fails if a testbench does not build, a test fails other than
as its waiver in the known issues allows, a test leaves no data, a file of
rtl/ other than a package has no data, lcov gives no figure, the lines or the branches are below 90%, or a
cover point of section 4 is not reached. The annotated sources are written to
the build folder (html/index.html).

The figures below were measured by make coverage with seed 1 in a run of
.ci/run on a clean clone of release 1.0. Every test of the list passed or is
a listed known issue.

==================  ===============  =================
Unit                Lines            Branches
==================  ===============  =================
host port           519/519 100%     1,285/1,286 99.9%
router              274/274 100%     591/597 99.0%
tag pipeline        797/799 99.7%    2,539/2,744 92.5%
miss tracker        422/423 99.8%    1,068/1,076 99.3%
allocation filter   76/76 100%       173/182 95.1%
prefetcher          158/158 100%     55/55 100%
eviction engine     163/163 100%     402/404 99.5%
data path           409/412 99.3%    1,504/1,596 94.2%
far manager         408/408 100%     193/193 100%
channel scheduler   664/664 100%     1,610/1,620 99.4%
maintenance, power  123/124 99.2%    434/465 93.3%
registers           356/379 93.9%    1,079/1,263 85.4%
slice, top          13/13 100%       63/64 98.4%
common blocks       102/102 100%     1,284/1,287 99.8%
total               4,530/4,560      12,377/12,952
                    99.3%            95.6%
==================  ===============  =================

The totals meet the 90% target, and every one of the 101 cover points is
reached. The branches of the registers are below it as a unit. The run took
4,246 processor seconds. The register tests regs_fields, regs_unmapped,
regs_commands and regs_counters (section 3.1) were written from the register
tables of the specification, aimed at the kinds of branch that the other
tests leave: reserved bits, byte strobes, every timing register, read-only
and unmapped offsets, rejected commands, W1C bits and the clear of every
counter.

9. Miss tracker testbench
=========================

The miss tracker is verified on its own by tb_mt (dv/unit/mt/). The
testbench drives the tracker as the tag pipeline and the data side do, from a
four-stage model of the slice pipeline and a model of sector completions,
evictions and prefetch drops. The model queries in the compare stage, decides
in the outcome stage on the entries after the effects-stage writes of the
same cycle, and drives those decisions as writes one cycle later. A reference model of the entries and wait lists
is written from doc/miss_tracker.rst and updated at every clock edge. Every
output is compared with it in every cycle. Stimulus comes from a seeded
xorshift generator, so both simulators see the same sequence.

9.1 Checks
----------

The checks below run in every test.

======================  =====================================================
Check                   Rule
======================  =====================================================
Ownership answer        hit, entry and owned ways equal the entries after the
                        effects-stage writes of the same cycle (section 4 of
                        the tracker specification)
o_sel                   equals that model entry when selected for replay or
                        while o_own_hit is high. With no lookup in the
                        compare stage, an entry that the next effects-stage
                        write names is selected in half of the cycles
Free outputs            free entries distinct, free and not allocated in the
                        same cycle, two offered whenever two exist, o_node_ok
                        net of the join of the same cycle, and o_admit_ok
                        from the counts of the previous cycle
Row control             o_row_ready of every valid entry and o_row_hold
Completion              an entry that owns a way is done only once its row
                        is ready, and every read-out names a valid entry
Replay                  waiters replayed in join order after the fix-up, no
                        node in flight twice, no run started with replays in
                        flight, no replay after a squash
Progress                an eligible entry starts within 64 runs of other
                        entries, every list drains after traffic stops, and
                        no eligible entry waits 3000 cycles for a run (a
                        testbench limit, not a specified one)
Ownership invariants    no superblock and no set and way owned twice
Maintenance             o_maint_busy from parked maintenance lookups, clean
                        entries and marked victims
======================  =====================================================

9.2 Tests
---------

Each test ends with a drain and requires its cover points.

==============================  ============================================
Test                            Stimulus
==============================  ============================================
mt_alloc_release                every kind of entry, the admission limit,
                                reset in traffic with a query in the first
                                cycle after it
mt_wait_replay_order            long wait lists, late joins, cancelled
                                replays and re-arms
mt_victim_row_ready             fills over victims with slow read-outs,
                                cleans and victim marking
mt_far_error_fixup              far errors on all or some sectors, with
                                cancelled fix-ups
mt_fill_fail_over_dirty_victim  every sector of a fill over a dirty victim
                                fails before the read-out, then the entry
                                number is reused over another victim
mt_rand, mt_rand_s2 and         random phases of all of the above
mt_rand_s3
==============================  ============================================

All eight tests pass in the simulator of make test. The testbench also
builds under Verilator with the coverage options of make coverage (about
three minutes on two cores), and all eight tests pass there with the same
check and cover counts as in the simulator of make test. make coverage
itself was not run on the testbench.

The line entries of a DRAM-tag build have a testbench of their own
(tb_mt_line), which instantiates the tracker in the small tag-cache build
(4096 sets, 256 lines). It drives the tracker from a model of the tag
pipeline's stages, with a tag-cache model that records the set each line
holds, and it takes the home of a fetch from the placement rules of the
specification rather than from the package. Every cycle it checks that no
data entry is offered from the line entries and that a fetch never leaves
while a data entry has the old set. The tests below are directed.

==============================  ============================================
Test                            Stimulus and checks
==============================  ============================================
mt_line_alloc_join              a line miss takes a line entry, the lookup
                                right behind it sees the owner through the
                                allocation of the same cycle, all three
                                waiters join, and nothing replays before the
                                install
mt_line_wait_old                a data entry has the old set; no fetch or
                                read slot until it is released, then the
                                clean fetch with the target's home
mt_line_dirty_read              a tag write during WAIT_OLD makes the line
                                dirty; the read slot is asked for and held
                                until taken, and no clean fetch is sent
mt_line_pass_two_sets           waiters of two sets: the installed set is
                                performed in arrival order, the other set is
                                put back in order, the first replay after
                                the pass re-arms the entry over the installed
                                set, and the second fill releases the entry
                                with an empty list
mt_line_next_probe              a probe entry has no waiter and is released
                                after its install, and a probe of an owned
                                line takes nothing
mt_line_maint_turn              replays of an entry whose first waiter is a
                                maintenance lookup carry o_rp_turn and wait
                                for a maintenance turn
==============================  ============================================

10. Mutants
===========

dv/mutants/mutants.tsv lists deliberate test bugs. Each row is a one-line
change drawn by dv/mutants/draw.sh and the test that must fail on it.
dv/mutants/run.py applies a row to a copy of rtl/ and dv/ in the build folder,
never to the design itself, checks that the copy builds and runs the row's
test there. make mutants runs every row of the table, and CI runs make
mutants. A row's test is run with +stop_on_fail, which ends a run of the
top-level testbench at its first failed check, because one failure is all a
kill needs. The copies share their compiled testbench objects through the
compiler cache (ccache), when it is installed.

Every distinct test of the rows is first run once on an unchanged copy of
the design, in the same run. Where make test has run the whole list on
exactly the same files and seed into the folder beside it, as in CI, its
results are taken instead. A row whose test does not pass on the design
cannot be killed by it. The row is then reported with its test's result, and
it fails the run unless it is open or waived with the reason that its test
fails on the design. A test that cannot be run on the design (no build, a
time-out or an unreadable result) fails every row that names it.

The last column of a row says how it is closed. A killed row must make its
test fail with a failure that the testbench reports (a failed check, an
assertion or the cycle watchdog). An equivalent row survives its test, and
dv/mutants/equiv.sh must then prove the mutated module equal to the design at
default parameters. The script elaborates the module from rtl/ and from the
mutated copy, flattens both and drops source locations. Two netlists that
are then equal after private names are numbered need no further proof.
Otherwise the script pairs the registers of the two modules. A flip-flop
that drives an internal signal is cut into an input and an output named
after its register, and any other (one that drives a port, for example) is
merged with its twin in the other copy when both have the same inputs. If
no flip-flop is left, ABC proves the two combinational networks equal
(dprove, which runs a combinational check on a network without latches).
Equal outputs and next states for the same inputs and register values make
the modules equal from any common state. A copy whose registers cannot all
be paired, or whose next state differs only in states that never occur, goes
on to a sequential miter of the two modules. Both copies start in the same
state, with every register zero, share every input, reset included, and read
the undefined constants of the elaboration as zero.
ABC proves that the miter's output never rises: signal correspondence first
merges the signals that induction proves equal in both copies, and dprove
then runs a bounded check and its own induction on the rest. Only its report
that the networks are equivalent is a pass. A waived row survives its test
and gives its reason, and at most two rows are waived. A row fails when its copy does not
build, its line is gone, its test reaches its processor-time limit, its result
cannot be read from the test's output, or it survives without a proof or a
waiver. Where a line has moved since the draw, the nearest line with the same
text is changed. ``dv/mutants/run.py --resync`` writes those line numbers
into the table and lists the rows whose line is gone, which then leave the
table and are replaced by a new draw (``EXCLUDE=dv/mutants/mutants.tsv
dv/mutants/draw.sh N SEED`` over the RTL files, which skips lines that the
table already holds).

The proofs of the earlier design ran eqy, which split each module into
thousands of partitions of one net each and did not finish within the time
of a CI run. The netlist comparison proves the same modules at full size in
about a minute each on a loaded machine (make mutants prints the time). The
earlier script matched the two netlists by name and proved each match by
SAT and induction, which did not finish on M02 and M33 within 19 minutes.
The miter proves M02 in 65 s and M33 in 621 s of wall time, run alone by
dv/mutants/equiv.sh on a heavily loaded machine. M33's miter holds 108,217
registers, of which signal correspondence leaves 7,491. As a check that the
script can fail, it reports the killed row M07 (bdz_far_wr) as not equal in
38 s. The miter of M21 did not finish within 900 s. With the registers paired
the script proves M19 in 267 s and M21 in 145 s of wall time, run alone under
a load of about 40. A copy of bdz_far_mgr with ``<`` changed to ``<=`` in the
line of M21, which is not equal, is not proved by that step, and the miter
then reports it not equal (406 s). M33 keeps 2,677 flip-flops that the
step cannot pair, so it too goes on to the miter, and the script took 1,130 s
in all on it under a load of about 25.

The rows that survive their tests are listed below.

=====  =================  =============================================================
Row    Module             Closure
=====  =================  =============================================================
M02    bdz_far_wr         equivalent. The held second beat is loaded in more cycles,
                          but it is read only in the cycle after a load that both
                          designs make. The miter is proved
M19    bdz_router         equivalent. The loop bound is widened by one and the extra
                          iteration only writes past the end of an array, which the
                          language defines as no write. The registers are paired
M21    bdz_far_mgr        equivalent, for the same reason as M19. The registers are
                          paired
M23    bdz_dp_chan        equivalent. The netlists are equal
M30    bdz_router_rsp     equivalent. The netlists are equal
M33    bdz_datapath       equivalent. The loop bound is widened as in M19. The
                          netlists have the same cells and wires but number their
                          private names in another order, and the miter is proved
M35    bdz_router_hazard  equivalent. The loop bound is widened as in M19, and the
                          netlists are equal
=====  =================  =============================================================

M20 lets a request depend on every queue slot of every port that presents
the same sector address, its own included. It survived the random tests, and
same_sector_arrivals (section 3.1) kills it. M25, which lets one channel of a
slice keep the fill buffer, is killed by fill_turns_channels, which passes on
the design since an idle channel refreshes per bank while a fill is held.
M26, which keeps a channel in power-down while a refresh is forced, no longer
fails chan_rand_default on the rewritten scheduler, and chan_power_states
kills it with overdue refreshes in the DRAM model.

make mutants was run on the whole table of this revision on a clean clone,
with eight jobs, after make test of the same tree and beside synthesis and
layout runs, in about nine minutes. The design results came from make test.
22 rows were killed, and M02, M19, M21, M23, M30, M33 and M35 survived their
tests and were proved equivalent, M19 and M21 by the paired registers. M16
failed because the tag action's timing work had rewritten its line, so it
left the table. M36 and M37 were drawn in its place (draw.sh 2 20261224,
skipping lines in the table), and make mutants ROWS='^(M36|M37)$' showed
both killed by rand_small_mixed. No row is waived.

Rows M17 and M18 left the table because the channel scheduler's timing work
removed their lines. M34 and M35 were drawn in their place with a new seed,
with the draw told to skip lines that the table already holds. M34 is killed
by rand_small_mixed. M04 and M32
name the same line with the same change: M32 was drawn on that line after M04
had moved onto it, before the draw could skip lines in the table. Both rows
stay, because neither line is gone.

10.1 Protocol-model faults
--------------------------

dv/mutants/model_faults.tsv puts back, one at a time, the faults that the
protocol models found (doc/protocol_models.rst). Each fault removes one rule
of the models and may change several lines, which are applied together by
the same runner (make model-faults). The fault must make its counterexample
test fail. These are deliberate test bugs and never a switch of the design.

The faults, the change that puts each one back, and the result of its test
are listed below. DR-01, DR-07, M5 and M6 were run on the RTL of the commit
that states the performance targets as the design's own, and DR-03, M7 and
P2 on the re-pipelined tag pipeline before it was committed. DR-02, P4 and P5
were expressed again on the rewritten miss tracker, and P6 on the compare
stage that left the tag pipeline's file. P5 and P6 were run with their
reworked tests on the working tree of this revision, and both tests pass on
the unchanged copy of the same run.

=====  ======================  ===================================  =================================
Fault  Rule removed            Change to the copy                   Result of the test
=====  ======================  ===================================  =================================
DR-01  NEW_ROW_WAITS_READOUT   every tracker entry reports its row  fails: far write not justified by
                               ready                                a host write, and read data of
                                                                    no allowed version
DR-02  RMW_OWNS_SUPERBLOCK     the owner and owned-way answers      fails, by the tracker assertion
                               leave out read-merge-write entries   of one owner per superblock
DR-03  RETRY_JOIN              no lookup joins the retry queue      fails, by the data-path assertion
                                                                    that a row write waits for its
                                                                    row
DR-07  CLEAN_WAITS_FAR_ACK     the clean no longer waits for the    fails: range clean completed with
                               hazard entries open at the command   its write-around not acknowledged
M5     CLEAN_WAITS_EVICTIONS   victims are marked only at the       fails: clean completed with the
                               command                              write-back of A held
M6     FAR_WRITE_HOLD          a far write is never held by an      fails: far write while a read of
                               open read of its sector              its sector is open
M7     PREFETCH_SKIPS_HAZARD   a prefetch is never dropped on a     fails: far read of B sector 1
                               hazard                               over the held write, SL_FAR_PF
                                                                    rises,
                                                                    and a later read returns stale
                                                                    data
P2     FWD_RETRY_PUSH          the lookup being parked does not     fails: far read while a write of
                               count as a retry-queue match         its sector is open
P3     RETRY_HEAD_STAYS        the retry head leaves the queue at   fails, by the progress watchdog.
                               its re-issue                         The run hangs instead of showing
                                                                    the data loss of the model
P4     OWNER_HOLDS_REPLAYS     a done entry is released with its    fails, by its own wait limit and
                               waiters still listed                 the progress watchdog
P5     FWD_TRACKER_RELEASE     an entry that the lookup in the      fails, by the tracker assertion
                               outcome stage matched may be         that a join names a valid entry
                               released in that cycle
P6     FWD_PLRU_PREVIOUS       the pseudo-LRU write of the last     fails: with the hits 3 cycles
                               cycle is not forwarded               apart, way 0 (or way 2) is
                                                                    replaced instead of the victim
                                                                    way 1 (or way 3)
=====  ======================  ===================================  =================================

model_p5_tracker_release_forward now sweeps the reads over 70 offsets around
the fill's return, past the fill's path to DRAM, and model_p6_plru_forward
checks the victim of section 5.3 after two hits rather than two allocations,
whose ways the tracker's ownership already keeps apart. DR-02 with only the
owner answer changed also passes dr02_rmw_victim_race, because the owned-way
answer still keeps the way from being chosen as a victim.

To see whether the data checks of DR-02, DR-03, P3 and P4 catch their faults
on their own, make model-faults was run for those four with the harness
flags of tools/tools.mk less the simulator's assertion option. The simulator
still evaluated the concurrent assertions in that build, so the run does not
answer the question for DR-02: its test stopped on the tracker assertion of
one owner per superblock, as with the option. dr03_retry_queue_order failed
on the testbench's far-port check (a far read of a sector while a write to
it was open) before any assertion. model_p3_retry_head_stays and
model_p4_owner_holds_replays hung, and under a load average of about 50 both
reached the wall-clock limit of 600 s before their own wait limits, which is
no kill. The two tests, and the P5 test, now end as soon as a wait limit is
passed, so that the drain at the end of the test no longer adds its own
limit. None of these four tests was given a new data check.

11. Runs outside CI
===================

11.1 Seed regression
--------------------

make regress runs every random test of dv/tests.list on seeds 1 to 25. The
tests are chosen by a regular expression on their names (REGRESS, by
default the names that hold the word rand), and lines that differ only in
their seed, such as rand_small_mixed and rand_small_mixed_s2, count as one
test. SEEDS sets the seeds, as a range or a list (SEEDS=4-9 or SEEDS=3,17).
Every run keeps the processor-time limit of its line in dv/tests.list. A
seed that fails, reaches its limit or whose testbench does not build fails
the target, whether or not the test is a known issue. The seeds run and
passed per test, with the processor time of a seed, are printed at the end
and written to build/regress/seeds.txt.

The run of make regress on the RTL of release 1.0 (JOBS=3, on a machine
shared with other jobs) is summarized below, with the processor seconds of a
seed.

===========================  ==========  =====  ======  ======  ======  ==============
Test                         Testbench   Seeds  Passed  Mean s  Max s   Failed seeds
===========================  ==========  =====  ======  ======  ======  ==============
rand_small_mixed             top_small   25     25      80.8    101.4
rand_small_mixed_twin        top_twin    25     25      60.8    73.5
rand_bursts                  top_small   25     25      46.8    58.0
rand_features                top_small   25     22      115.6   181.3   18, 20, 24
chan_rand_default            chan        25     25      1.3     1.6
chan_rand_timings            chan        25     25      2.1     2.6
chan_rand_timings_twin       chan_twin   25     25      2.1     2.6
host_rand                    tb_host     25     25      5.3     7.4
host_rand_twin               tb_host     25     25      6.6     8.1
mt_rand                      tb_mt       25     25      7.8     11.0
mt_rand_twin                 tb_mt       25     25      11.3    16.9
===========================  ==========  =====  ======  ======  ======  ==============

The run used 8,646 processor seconds. The three failed seeds were traced,
and none was a design fault. Seeds 18 and 24 allocated a superblock again in
a higher way while a clean-invalidate with no dirty sector had emptied the
lower one. That clean-invalidate had waited for the superblock's fill, and
the design keeps the way owned until the requests that waited with it have
been looked up again, which the victim rule of specification section 5.3 did
not say. The rule and the check now do. Seed 20 failed the reference model's
rule that a present sector must be filled or written, because the model took
a whole-sector write after a failed far read of that sector as gone around,
while the design writes it into the row (specification section 7, E7 goes
around for partial writes only). The model now counts it as written. After
both changes, make regress REGRESS='^rand_features$' passed all 25 seeds
(2,187 processor seconds), and make test passed as before.

11.2 Gate-level simulation
--------------------------

make gls runs the synthesized netlists with the kit's cell models, without
timing, and with the simulation models of the RAM macros in dv/macros. The
steps are listed below.

==============  ==================  ==========================================================
Step            Netlist             Run
==============  ==================  ==========================================================
gls-reset       full size           syn/gls/tb_reset_x.sv: from X through reset, every
                (make synth)        control output known in the cycles after it
gls-smoke       full size           smoke_write_read on the top-level harness
gls-rand        NUM_SETS 32         rand_small_mixed with seed 1 on the top-level harness,
                (make synth-small)  chosen by GLS_RAND_TEST and SEED
==============  ==================  ==========================================================

The harness runs with +netlist. At full size each tag RAM is eight banks of
three 2048x39 macros. dv/tb/tag_probe_macro.sv binds a write monitor to every
such macro, and the macros under a slice and a way form one tag RAM whose
entry is put together from the three columns of its bank. At NUM_SETS 32 a
tag RAM holds 3,200 bits and is built from flip-flops, so no macro holds
tags. The reduced synthesis therefore keeps the one-port RAM wrapper and the
tag update buffer (bdz_tag_ubuf) as modules with their ports, and
syn/gls/probe_binds.awk writes the binds of the monitors of section 1.4 for
them. The ports keep their names and widths. The packed entry i_wr_entry
becomes a 92-bit vector, which the monitor's entry port takes as it is. The
widths of the write port found in the netlist are checked against the
package when the simulation starts, and a mismatch stops the run. gls-rand
fails if the netlist lacks either module, and if its run skips a residency
check, so it runs every check of the RTL run.

The full-size netlist is flat and has no update buffer for the monitor of
effects-stage writes, so the reference model cannot follow residency. The
harness finds no such monitor at the end of reset and prints that the
residency, present and dirty, and write-back-once checks and the tag compare
against the model are skipped, with that reason. The checks below are then
counted as skipped and never as passed, and the counts are printed at the end
of the test.

==========================  ===============================================
Skipped check               Rows of section 2
==========================  ===============================================
drain compare               Tag entries
far-read present check      Far reads
write-completion check      Tag entries (sectors of a completed write, 1.3)
far-write write-back check  Write-backs
tag compare against model   Tag backdoor, and the owed write-backs and
                            claims checked with it
==========================  ===============================================

Every other check runs, among them the read data, far writes, final image
and protocol checks. In place of the tag compare the tag RAMs alone are
checked before and after the final clean: every entry was written since
reset and decodes clean, no superblock has two entries, dirty sectors are
present, and after the clean none is dirty. An RTL run that finds no
effects monitor fails instead, because its checks cannot run. A run whose
netlist has no probed tag RAM at all prints its tag compare as skipped.

make gls was run once, on a full-size netlist of make synth and on the
netlist of make synth-small. The full-size netlist was synthesized from this
release's RTL except for the split of rtl/bdz_tag_pipe.sv into smaller files. Every step passed. The
results are given below.

==========  ================================  ==============  ===================
Step        Residency checks and tag compare  Checks passed   Effects-stage writes
==========  ================================  ==============  ===================
gls-reset   none, no harness                  not counted     none, no harness
gls-smoke   skipped and counted, tag RAMs     578,989         none, 131,075 drains
            alone checked at both compares                    not compared
gls-rand    run, both tag compares            360,435         13,583
==========  ================================  ==============  ===================

gls-smoke counted as skipped 131,075 drain compares, two write-completion
checks, two far-write write-back checks and both tag compares against the
model, and found one valid tag entry and no wrong one at each check of the
tag RAMs. The gate-level rand_small_mixed printed the same lines and counts
as the RTL run of seed 1, with 254 valid tag entries, all resident in the
model, at both compares. The three steps took 895 processor seconds, with
both harnesses built at one job. The netlist of make synth-small has
1,193,056 cells (239,870 registers) and a worst setup slack of -284.3 ps
before layout, against -137.8 ps in the previous run, which kept only the RAM
wrapper. Its worst paths start in the tag pipeline, where the update buffer
now keeps its border. A run without timing does not use the slack.

12. Known issues
================

The README lists each known issue in one line. This section gives the
longer account of each.

12.1 Maintenance turns held past eight cycles
---------------------------------------------

dr27_turn_pending_full_s0 was written to keep every S0 slot busy with host
lookups and replays, so that maintenance turns stay pending for more than
eight cycles. In its run the host used 411 and 402 lookups and left up to
176 and 165 slots idle, which maintenance took, so the walk never fell
behind one turn in eight and the case was not reached. The stop of the turn
count while two turns are kept is checked by the tag pipeline's assertions
(a_maint_turn_kept, a_maint_count_stop) and not by a test. The pipeline
protocol model reaches two kept turns but never a third turn falling due,
so turning its MAINT_COUNT_STOPS switch off reports nothing.

12.2 Slot bound
---------------

T_SLOT of specification section 10.2 (763 cycles, and 1,522 with the I_H of
section 10.6) was derived from the design's retry, replay, drain and turn
rates after review finding DR-33. Its W_S and R_Q terms count a full wait
store and a full retry queue. A host request keeps its place in its channel
queue and in the far request queue until its final lookup, and each of these
queues has 16 places (specification 10.1), so host traffic fills neither the
wait store nor the retry queue. No test reaches the W_S and R_Q terms, and
only the proof lines_cover reaches the full wait store of review finding
DT-12.

slot_wait_store_full and slot_line_wait_store_full measure the bound behind
the most waiting lookups that the places admit. No counter of section 13
gives the wait-store occupancy, so the tests read SL_LOOKUP back to back on
the register port during the hold and subtract the probe's write requests,
which the channel probe sees. The probe is idle when the flood starts, so
every later lookup of it is one write request. In every round of seeds 1 to
3 the slice took exactly 16 flood lookups within 27 cycles of the flood's
start and then none until the first owner was released about 2,500 cycles
later. The probe's first write request after the release came 4 or 5 cycles
after the first column read request of a waiter in the default build, and 75
to 83 cycles after it in the small tag-cache build, where the line is filled
first (make test).

T_SLOT is measured at a write hit that is alone at the head of its port
queue, from the last R beat of the first owner's held fills to the write's B.
The allowance of 100 cycles holds the fill write bound of section 5.7 (64),
which stands for the owner's release, the lookup pipeline (4) and the B
return of section 10.3 (32). The B came within 21 cycles in the default
build. In the small tag-cache build the line fill comes first, and the B
came within 185 cycles, which slot_line_wait_store_full prints but does not
hold to T_SLOT. The wait before the release is an admission wait. It is held
to T_ADM plus the pipeline and the B return, with T_ADM taken from section
10.4 in the default build (555,684 cycles) and from section 10.6 in the
small tag-cache build, and it was at most 2,469 and 2,579 cycles. The bound
leaves out a retry re-issued while it waits for a resource, replays
cancelled behind a re-arm, fix-ups after far-memory errors and the second
cycle of a bypass that also writes back a corrected tag.

12.3 Fill write bound
---------------------

The 64-cycle bound of the fill write (specification section 5.7) has two
exceptions of up to T_REF: a forced refresh of the fill's bank that starts
before the WR, and a refresh issued before the hold rose. The bound is stated
with self-refresh disabled. dr30_fill_forced_refresh reaches the first
exception with one forced bank at a time (worst 83 of 224 cycles), so the up
to 16 forced precharges and refreshes that T_REF allows for are not reached,
and a regression below 224 cycles would pass. The second exception is not
reached at the top level, because every far read there takes longer than
T_REF. Because a held bank's refreshes are put off until forced, the miss
stream with one read outstanding takes one ACT per 16.7 sector transfers
instead of 18.3 (miss_stream_activates). The rule that PREA and SRE come
only after two cycles without a hold (specification 11.6) is checked by the
channel bench (chan_hold_rise_sre), not by the top-level testbench.

12.4 Completion bounds
----------------------

The joint bound of specification section 10.4 is 35 to 100 times the longest
burst seen, because it adds six drains of the far write backlog that were not
shown to exclude each other. T_CH is defined only where t_refi exceeds T_REF,
and the testbench then takes the difference as one cycle, so it checks
nothing at such timings, which no top-level test uses. T_CH is measured from
the scheduler's request handshake (1.6), so a wait in the slice's output
queue ahead of it is not checked. T_HIT (section 10.5) adds a hazard wait and
a credit wait of T_CH each, so it catches a hang long before section 10.4
does but not a small slowdown. The random tests keep far traffic running, so
none of their read hits is held to T_HIT. The watchdog also stops a run after
100,000 cycles with no host response while requests are open, a limit of its
own.

12.5 Proofs
-----------

The proofs of the miss tracker, host order table, far manager, far write
path, channel scheduler and host port are bounded, at 8 to 76 cycles
(section 7). The channel proofs cover requests accepted in the first cycles
after reset, and the channel bound is proved at t_refi 1000 for a read
stream to one bank. An R beat with no read open and a response with no open
burst of its ID are ruled out only by the bounded proofs. The refresh proof
assumes that the scheduler refreshes a forced bank before the next tick
(checked in simulation by a_forced_refreshed_in_time). The hold of a far
write behind an earlier far read of its sector is exercised only by
model_m6_far_write_hold, and the far write proof takes the list of open
reads as free inputs.

12.6 Reference model
--------------------

Four exemptions remain (section 1.5): late_request, ways_changed,
poison_unplaced and ue_owner. Each use is counted and printed at the end of
every top-level test. In make test, rand_features_s3 used ways_changed once
and no other test used any. Some windows of
the model come from the architecture and not from the specification: the
72-cycle drain bound of the update buffer, the three cycles after an
injected double flip is drained, and the 8,192 cycles within which a sector
marked present must be fetched. A poisoned DRAM word is accepted where the
word was uncorrectable in the DRAM model and any kept version of its sector
with an earlier AW holds it poisoned. The testbench does not pass writes of
the timing registers to the DRAM models, so a test that changes timings sets
the models itself.

12.7 Gate-level runs
--------------------

The full-size netlist of make synth is flat, so it has no tag update buffer
and no channel scheduler for the probes to bind to. gls-smoke therefore
prints the residency checks, the model's tag compare and the T_CH check as
skipped, and checks the tag RAMs alone through the macro probe (11.2).
gls-rand runs the residency checks and the tag compare on the netlist of make
synth-small, which keeps the RAM wrappers and the update buffers as modules.
That netlist keeps no channel scheduler either, so gls-rand prints the T_CH
check as skipped too. The gate-level runs are without timing.

12.8 Coverage, models and runners
---------------------------------

Coverage is measured with shorter runs of three long tests
(dv/coverage/short_runs.txt), and continuous assignments are not measured by
the tool.
The pipeline protocol model parks a maintenance lookup that is short of a
tracker entry in its retry queue, unlike the design, which keeps it for a
later turn. The pipeline protocol model cannot reach review finding DR-21 at
four requests, so that rule is covered by its directed test only. Of the protocol models' faults run by make model-faults, DR-02, DR-03,
P3 and P4 are caught by an assertion, the far-port check or the watchdog,
not by the data check of their case. A test's limit counts the processor
time of its process tree, sampled every 5 s, so a run that ends between two
samples can pass over its limit.

12.9 Design limits
------------------

The read return buffers of the channel schedulers are not clock-gated in
power-down and self-refresh, because elaboration treats the clock-gate
wrapper as a black box and flags its output as a clock made from logic. Way
power only removes ways from lookup and allocation. The tag RAMs of gated
ways are not power-gated, because the RAM wrapper has no power port.
