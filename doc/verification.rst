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
                           tests), every READY and the R and B VALIDs can be held back,
                           reads complete out of order and their beats interleave. Read
                           SLVERR, read poison and write SLVERR can be injected, and
                           poison written with WUSER is stored and returned on RUSER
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

2. Checks
=========

The checks below run in every test. A failure is printed with its cycle, and
the test ends with the line "<test>: N passed, M failed".

=====================  ======================================================================
Check                  Rule
=====================  ======================================================================
Read data              each read sector request returns one allowed version (1.2)
FIXED reads            every beat of a FIXED read repeats the first (section 3.2)
Far writes             each carries a newer version of its sector, and no WUSER poison
                       unless errors are injected
Final image            after a whole-cache clean, far memory equals the model on every
                       sector touched
Host protocol          R and B hold VALID and payload until READY, RID and BID match an
                       open burst, read data per ID in AR order, RLAST on the last beat
                       only, B only after the last W handshake, RRESP and BRESP OKAY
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

The latency tests take eight samples each and leave out a sample whose read
overlaps a refresh or a self-refresh exit on its channel. At least four
samples must remain. The streaming tests warm up for 3,000 cycles and measure
over 30,000.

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

Cover points other than those marked as checked are not yet measured, and
the corner cases of the requirements (sparse write to an absent sector while
another port reads it, eviction with a prefetch outstanding, uncorrectable tag
error with dirty sectors, refresh inside a long row-hit stream, way shutdown
under allocation) have no directed test yet.
