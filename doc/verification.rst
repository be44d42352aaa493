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
                           write versions per sector
==================  =====  ===============================================================

Sectors never written read from the far image as a hash of their address, so
a read of the wrong address is seen as wrong data.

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
                       never written
Reset                  from the second reset cycle every host READY and VALID, every far
                       VALID and READY, PREADY and o_irq are low, and every channel
                       holds o_dram_rst_n low with NOP and no write data (section 9.1).
                       o_dram_rst_n is high in cycle 1
Initialization         ID and CONFIG read correctly, MAINT_STATUS.init clears by cycle
                       NUM_SETS + 16, and no host READY rises while it is set
APB                    every transfer has exactly one wait state (section 13.1)
Maintenance            the clean is accepted, completes with done and maint_done, o_irq
                       follows, and IRQ_STATUS clears on a write of 1
Completion bound       every request completes within the bound of section 10.3, plus
                       the cycles in which the testbench held a ready low
Progress               a run in which no host response arrives for 100,000 cycles while
                       requests are open is stopped as a hang
=====================  ======================================================================

The completion bound is computed from the formulas of section 10 with the
default registers and with L_far equal to the far model's longest latency
plus 128 cycles of R queueing. It is several million cycles, so in practice
the progress check finds a hang first.

3. Tests
========

The tests are run lines in dv/tests.list. Functional tests use the harness
top_small (NUM_SETS = 32), so that a few hundred superblocks cause evictions,
and performance tests use top_full (NUM_SETS = 16384). Every test starts from
random initial state (the seed of the run also seeds the initial values), and
every test ends with a whole-cache clean and the comparison of far memory.

=====================  ===========  =========================================================
Test                   Harness      Covers
=====================  ===========  =========================================================
smoke_write_read       top_small    one allocating 128-byte write and a read of it
rand_small_mixed       top_small    1,500 random bursts per port over 384 superblocks with
                                    six hot ones, random back-pressure on every channel and
                                    far latency of 60 to 180 cycles. Requires evictions
rand_bursts            top_small    1,200 bursts per port, mostly narrow, unaligned, WRAP
                                    and FIXED, sparse strobes, 256 IDs, exclusive accesses
reset_mid_traffic      top_small    reset with reads and writes open on every port, reset
                                    during the tag initialization, and an AXI and an APB
                                    access in the first cycle after each reset
lat_open_row_hit       top_full     unloaded read hit to an open row, first beat against
                                    10 + t_rl cycles, and no ACT
lat_closed_bank_hit    top_full     unloaded read hit after the row idle time, against
                                    10 + t_rl + t_rcd with an ACT, and the same from
                                    power-down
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
model_p5_tracker_release_forward  an allocating fill of A with a 250-cycle far read and
                                  two reads of A submitted at every offset from 10 cycles
                                  before to 20 cycles after the fill returns. Every read
                                  must complete within 20,000 cycles (P5)
model_p6_plru_forward             sets of four clean ways, each taking two allocating full
                                  writes 0 to 5 cycles apart from two ports in both
                                  orders. SL_EVICT must rise by two, and both new
                                  superblocks must then hit, because tree pseudo-LRU never
                                  replaces the way just filled (P6)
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

3.3 Measured targets
--------------------

The figures below were measured by make test with seed 1 on the current RTL.
Seed 2 gave the same results for lat_closed_bank_hit and the three tests of
section 3.2, and other seeds were not run.

=======================  ==================================  ====================  ======
Test                     Figure                              Target                Result
=======================  ==================================  ====================  ======
lat_open_row_hit         18 cycles over 8 samples            at most 10 + t_rl     pass
                                                             (18)
lat_closed_bank_hit      25 cycles over 12 samples, and 25   at most 10 + t_rl +   pass
                         over 7 samples from power-down      t_rcd (25)
stream_resident_4port    96.8% of peak                       at least 85%          pass
stream_pow2_spacing      99.8% of peak, every channel 25%    at least 85%          pass
dr05_write_around_rate   50.2% of the far W rate, one        at least 85%          fail
                         sector per burst
miss_stream_activates    one ACT per 18.5 sector transfers   at most one per 8     pass
                         with one read outstanding, one per
                         48.0 with 16
pointer_chase_far_bytes  1.062 times the demand-miss bytes   at most 1.15          pass
=======================  ==================================  ====================  ======

dr05_write_around_rate fails because write-arounds leave as one-sector
bursts, so the 32 bursts that a far manager may have outstanding carry only
64 beats per round trip.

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
==============  ===========================================================

4. Cover points
===============

The random tests print the slice counters (lookups, hits, misses,
allocations, evictions, far reads on demand and by prefetch, far writes) and
the far and DRAM statistics, so the cases below can be read from each log.

===================================  ==========================================
Cover point                          Where it is reached
===================================  ==========================================
eviction with dirty sectors          rand_small_mixed (checked)
write-around and bypass read         rand_small_mixed, rand_bursts
prefetch fill                        rand_small_mixed, rand_bursts
WRAP burst meeting one sector twice  rand_bursts
FIXED read and write                 rand_bursts
zero-strobe write beat               rand_bursts (sparse strobes)
far R beats interleaved              rand_small_mixed, rand_bursts
refresh under streaming              stream tests (checked)
power-down exit on a read            lat_closed_bank_hit (checked)
reset with bursts open               reset_mid_traffic
===================================  ==========================================

Cover points other than those marked as checked are not yet measured. The
corner cases of the requirements have the directed tests of section 3.1,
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
Router        random back-pressure on i_req_ready, a sparse memory of
              sectors, both beats of each read sector returned after a random
              delay in any order (beat 1 may come first, and sectors of
              younger bursts may come first), write completions on a random
              slice lane after a random delay, sometimes on both lanes in one
              cycle, and SLVERR on a few sectors of each kind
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
                        handshake ahead of its AW
Reset                   every READY, VALID and o_req_valid low from the second
                        reset edge through cycle 0, and READY low while
                        i_init_done is low
Stability               R, B and the sector request held with a stable
                        payload until their READY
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
Power                  PDE and SRE only with their enable set, after pd_idle or sr_idle
                       quiet cycles and with nothing queued. The exit follows i_wake within
                       6 cycles, or t_cke + 2 after the entry if that is later. An entry
                       must come once the quiet time passes the threshold by the slack
                       of 6.2
Refresh ceiling        no bank owes more than P + 1, with P = min(ref_postpone, 8)
Refresh preconditions  REFPB only to a bank that owes at least one refresh, and REFAB only
                       when no bank owes less than zero and one bank owes at least one, both
                       in the channel's count (6.2)
Events                 ACT, RD, WR, REFAB and REFPB events equal the commands seen. PD and SR
                       events are within one of the cycles in power-down and self-refresh.
                       Postpone events lie between the low and high tick counts of 6.2
Assertions             no assertion of the design fails
=====================  ======================================================================

6.2 Bounds and counts
---------------------

The completion bound is computed from the registers of the run as

  T_CH = ceil(W x t_refi / (t_refi - t_rfcab)) + (P + 1) x t_rfcab

with W = age_cap + 64 x (max(t_rc, t_rcd + t_wl + 2 + t_wr + t_rp) +
max(t_rtw, t_wl + 2 + t_wtr)) + t_cke + t_xs. A request also gets one cycle
for each read beat refused after its acceptance and for each read beat owed
at its acceptance, and t_init + 2 if it was accepted before the DRAM was
initialized. The data tail is t_rl + 6 cycles for a read and t_wl + 6 for a
write.

The channel takes its refresh tick up to four cycles ahead of the DRAM. The
channel's count of a bank is therefore the DRAM debt, or the DRAM debt plus
one for a command within four edges of the next DRAM tick. A refresh there
may leave a bank at -1 until the tick, and REFAB leaves a bank that owed
nothing at -1.

For CH_POSTPONE each DRAM tick is compared with the five edges that end at
it. The low count adds one when at every edge a bank owed a refresh, and the
high count adds one when at some edge a bank did. Edges in self-refresh count
nothing, and the edges of SRE and SRX may count either way. The run ends at
least five cycles before the next tick and eight after the last one.

A missing PDE or SRE is reported once the channel has been quiet for the
threshold plus row_idle + 2 x t_rp + t_rfcpb + t_xp + t_cke + t_ras + t_wr +
64 cycles. Quiet time starts after the last command or data beat, t_rfcab
after the last refresh and max(t_xs, t_xp) after the last exit.

6.3 Tests
---------

The tests are run lines of the "channel scheduler" block of dv/tests.list,
each with a time-out of 120 seconds.

======================  ==================================================================
Test                    Covers
======================  ==================================================================
chan_rand_default       200,000 cycles of random traffic over all banks with default
                        timings, held rows, long idle gaps and random back-pressure
chan_rand_timings       eight runs of random registers, each timing from its minimum
                        (2 for t_wl and t_ccd, 1 for the others) to about twice its
                        default, with random scheduler, postpone and power settings
chan_row_hit_refresh    one bank streaming row hits for P + 5 refresh intervals with P of
                        8, 3 and 1. The bank must postpone to at least 2 and no more than
                        P + 1, be refreshed, and reopen its row
chan_same_column_order  two banks, four columns and half writes with masks, then 200
                        write, read, conflict, masked write and read rounds on one column,
                        once with default settings and once with age_cap 8, row_idle 4
                        and watermarks of 4 and 1
chan_backpressure       read return held off for 100 to 1,500 cycles at a time
chan_idle_refresh       12 idle intervals with one REFAB each and no REFPB. Then rows held
                        in banks 1, 7 and 10 after traffic, for P + 6 intervals. Each
                        held open bank must reach P + 1 and be forced, and every debt must
                        end at 1 or less. Then 10 intervals unheld with at least 7 REFAB
chan_stream_util        row-hit reads and then writes over four banks with refresh
                        running. Reads must reach 85% data-bus utilization
chan_power_states       a held row kept open across power-down, then traffic with idle
                        gaps for power-down alone, both states, and self-refresh alone
chan_reset_traffic      four resets in mid-traffic, each followed by a write and a read of
                        one column in the first cycle after reset
chan_inject             one-bit and two-bit flips reach exactly the next WR
chan_sched_policy       the scheduling rules of 6.4, with watermarks of 12 and 4 (age_cap
                        1000) and 24 and 8 (age_cap 256), and age_cap 64 for the row-hit
                        and mixed phases alone
======================  ==================================================================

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

The results of make test with ONLY='^chan_' are listed below.

=========  =====  ======  ==========================================================
Seeds      Tests  Passed  Notes
=========  =====  ======  ==========================================================
1 to 11    10     10      every test but chan_sched_policy, every seed
1 to 24    1      1       chan_sched_policy
=========  =====  ======  ==========================================================

The bench does not check the REFPB rotation order, the rule that REFAB is
issued only with no request queued, or the five spacings that the DRAM
model leaves unchecked (t_rp before a refresh or SRE, REFPB to one bank
within t_rfcpb, REFAB or SRE within another bank's t_rfcpb, and SRE with a
read beat due).

7. Formal proofs
================

The proofs are run by SymbiYosys at small sizes by make formal. Each harness in
dv/formal/ models the unit's neighbours by assumptions and checks its
properties with immediate assertions. Every proof below is unbounded (abc pdr,
or k-induction that closed), and each has a cover task that reaches its corner.
The following table lists the results of make formal.

=============================================  ======================  ================  ======  ========
Property                                       Unit                    Proof             Result  Time
=============================================  ======================  ================  ======  ========
Count equals accepted pushes less pops, never  bdz_fifo (DEPTH 3 and   abc pdr           pass    1 s each
above DEPTH, and flags match it                4, WIDTH 2)
A tracked item leaves after exactly the items  bdz_fifo                abc pdr           pass    1 s each
ahead of it, with its data
Grant is one-hot, goes to a requester, exists  bdz_rr_arb (N 3 and 4)  abc pdr           pass    < 1 s
whenever a request does, matches its index
A requester held high is granted within N      bdz_rr_arb              abc pdr           pass    < 1 s
grants
Occupancy and address of any entry match its   bdz_router_hazard (64   k-induction,      pass    5 s
allocation and release history                 entries)                depth 4
No entry allocated twice, also for a held      bdz_router_hazard       k-induction,      pass    5 s
offer, and release only of an occupied entry                           depth 4
The probe answer one cycle later equals the    bdz_router_hazard       k-induction,      pass    5 s
table, with a write admitted in the probe                              depth 4
cycle
Each bank's owed count equals the ticks less   bdz_chan_refresh        abc pdr           pass    8 s
the refreshes, within -1 and min(P, 8) + 1     (t_refi 2 to 6)
Interval ticks come exactly t_refi cycles      bdz_chan_refresh        abc pdr           pass    8 s
apart
=============================================  ======================  ================  ======  ========

The refresh proof assumes that the scheduler refreshes a forced bank before the
next interval tick. That assumption is checked in simulation by the assertion
a_forced_refreshed_in_time. The harnesses read the RTL with SYNTHESIS defined,
because the proof front end does not take the RTL's own concurrent assertions.
Every property in the table has a simulation twin among the assertions at
the end of its module (for example a_tracked_item_in_order, a_granted_within_n,
a_probe_matches_table and a_tick_spacing), which run in every test. The twin
of the owed-count equality is the pair of floor and ceiling bounds. The miss
tracker has no proof yet.

8. Line and branch coverage
===========================

Coverage is measured with Verilator 5.052 by make coverage, which calls
dv/coverage/run_coverage.py. The script builds every testbench in
dv/tests.list with line and branch coverage and the assertions enabled, runs
each test from a random initial state with the seed given, and merges the
counts. A line counts as reached when a statement on it ran in any instance,
and a branch when its arm was taken in any instance. Branches are the arms of
if, case and conditional operators. Continuous assignments without a
conditional operator are not measured by the tool, so the figures below cover
procedural code and conditional operators only. The run fails if a test leaves
no data, a file of rtl/ is in no build, an exclusion matches nothing, a failing
test is not a known issue, or the total of lines or branches is below 90%.

Every exclusion is listed with its reason in dv/coverage/exclusions.txt. Only
two kinds of code are excluded: the assertion sections with their shadow
state, and constant functions evaluated during elaboration.

The table below gives one measurement, on an earlier commit of this session,
without the full-size performance tests (lat_* and stream_*) and without the
two miss tracker tests that failed then and left no data.

========================================================  ======  ========
Unit                                                      Lines   Branches
========================================================  ======  ========
host port, router, filter, eviction, far manager, slice   100%    100%
tag pipeline                                              99.1%   100%
miss tracker                                              99.6%   97.9%
prefetcher                                                100%    97.4%
data path                                                 99.0%   96.4%
channel scheduler                                         100%    97.4%
maintenance and power                                     99.2%   100%
registers                                                 93.1%   100%
common blocks                                             100%    100%
total                                                     99.0%   98.8%
========================================================  ======  ========

Not yet reached: read-back of the DRAM timing registers, tag errors met by
maintenance and fix-up lookups, and an error completion while both channel
lanes complete. make coverage is not part of CI, and it was not run on the
final commit.

9. Miss tracker testbench
=========================

The miss tracker is verified on its own by tb_mt (dv/unit/mt/). The
testbench drives the tracker as the tag pipeline and the data side do, from a
four-stage model of the slice pipeline and a model of sector completions,
evictions and prefetch drops. A reference model of the entries and wait lists
is written from doc/miss_tracker.rst and updated at every clock edge. Every
output is compared with it in every cycle. Stimulus comes from a seeded
xorshift generator, so both simulators see the same sequence.

9.1 Checks
----------

The checks below run in every test.

======================  =====================================================
Check                   Rule
======================  =====================================================
Ownership answer        hit, entry and owned ways equal the entries valid in
                        the next cycle, with the old way allowed after a
                        re-arm (section 4 of the tracker specification)
o_sel                   equals the model entry when selected for replay or
                        while o_own_hit is high
Free outputs            free entries distinct and free, o_node_ok, and
                        o_admit_ok from the counts of the previous cycle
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

All eight tests pass in the simulator of make test. The testbench's Verilator
build for line and branch coverage has not been completed, because the
generated model did not compile within 20 minutes.

10. Mutants
===========

dv/mutants/mutants.tsv lists deliberate test bugs, each a one-line change
applied only to a copy of the design by dv/mutants/run.py, with the test that
must fail on it. make mutants runs the rows of units whose tests pass. Rows
that survive are checked against the RTL with eqy, on their own module at
default parameters (dv/formal/eqy/run_eqy.sh). The mutated copy is built in
the build folder. Where a loop bound is widened by one, the extra iteration
only writes an element past the end of an array, which the language defines as
no operation, and the front end removes that iteration. The check treats any
undefined value in the mutant as a free input, so a proof holds whatever an
out-of-range read returns.

The surviving rows and their status are listed below.

=====  ====================  ==========================================================
Row    Module                Status
=====  ====================  ==========================================================
M30    bdz_router_rsp        proved equivalent by eqy
M19    bdz_router            equivalence run stopped unfinished, no partition failed
M21    bdz_far_mgr           equivalence run stopped unfinished, no partition failed
M23    bdz_dp_chan           equivalence run stopped unfinished, no partition failed
M02    bdz_far_wr            induction on the output queue storage did not close
M25    bdz_datapath          not equivalent: with both channels requesting in
                             consecutive cycles the mutant gives the fill buffer to
                             channel 0 twice where the design alternates
=====  ====================  ==========================================================

