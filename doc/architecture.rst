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
Slice control             2          ``bdz_slice_ctrl.sv``, ``bdz_tag_pipe.sv``,
                                     ``bdz_miss_tracker.sv``, ``bdz_alloc_filter.sv``,
                                     ``bdz_prefetcher.sv``
Slice data                2          ``bdz_slice_data.sv``, ``bdz_datapath.sv``,
                                     ``bdz_evict_engine.sv``, ``bdz_far_mgr.sv``
Channel scheduler         4          ``bdz_chan_sched.sv`` and ``bdz_chan_*.sv``
Maintenance and power     1          ``bdz_maint_pwr.sv``
Registers                 1          ``bdz_regs.sv``
Common blocks             many       ``bdz_ram_1p.sv``, ``bdz_ram_1r1w.sv``,
                                     ``bdz_secded_enc.sv``, ``bdz_secded_dec.sv``,
                                     ``bdz_fifo.sv``, ``bdz_rr_arb.sv``, ``bdz_ffs.sv``
========================  =========  ==============================================

Every shared size, type and placement function is in ``bdz_pkg.sv``.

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

2.2 Router
----------

The router keeps one small queue per port and slice. Each slice takes one
request per cycle from these queues. A request is admitted only against a
credit for its channel queue and one for the slice's far request queue, so the
tag pipeline never stalls on an output. Unused credits come back from the action
stage in the same cycle as the decision.

Every admitted write holds an entry of its slice's 64-entry hazard table until
its DRAM write command is issued or far memory acknowledges it. The entry index
also names the write's slot in the slice's write buffer, so the two are
allocated and freed together. A request that matches an occupied entry waits at
the head of its queue, and waiting requests are admitted in age order ahead of
newer requests to the same sector. The response network moves up to two
beats per cycle into each port, from different slice lanes, with round-robin
arbitration.

2.3 Tag pipeline
----------------

The tag pipeline runs one lookup per cycle in four stages.

=====  ===========  ==========================================================
Stage  Name         Work
=====  ===========  ==========================================================
S0     arbitration  replay, then retry queue, then maintenance, then the router
S1     RAM read     four way RAMs and the pseudo-LRU array, owner search
S2     compare      tag compare on forwarded entries, SECDED check, filter
S3     action       outcome, tag and LRU update, queues and tracker writes
=====  ===========  ==========================================================

Tag bits are updated eagerly in S3. A fill sets its present bit at once, since
the superblock stays owned by a miss-tracker entry until the data is in DRAM
and every other access to it waits in that entry's wait list. A far read that
fails clears the bit again through the pipeline before the waiters replay.

Every tag change passes through a four-entry update buffer that coalesces by
set and way. It drains into a way RAM when the RAM is free, and forces a
one-cycle stall when it is full or an entry has waited 16 cycles. The action
stage and the update buffer are forwarded into S2 for the same set, so two
lookups of one set can follow each other without a stall.

2.4 Miss tracker
----------------

Each slice has 64 tracker entries. An entry owns one superblock, and for fills,
read-merge-writes and cleans also one set and way. A victim entry owns the old
superblock until far memory has acknowledged its write-backs. Requests that
meet an owned superblock join the entry's list in a shared wait store of 128
requests and replay in arrival order when the entry is done. When the tracker,
the wait store or an output credit is short, a lookup in flight is parked in
the retry queue, which is served ahead of new requests. A lookup to a
superblock already in the retry queue joins the queue behind it.

The protocol models settled the ordering rules below, and the design
follows them.

- A victim counts as read out when the data of every captured dirty sector
  has returned, not when the reads are queued.
- A fill sets present (and dirty for a merged write) in the action stage of
  the lookup that starts it, and a fix-up lookup clears the bits of a sector
  that far memory failed. A write hit, a direct write and a read-merge-write
  set dirty at their lookup.
- A done entry keeps its superblock until its last waiter has passed the
  action stage. A replay that needs an owner for the same superblock re-arms
  the entry, a cancelled replay stays at the head of its list and ends its
  run, and replays never join the retry queue.
- The retry head is re-issued one at a time and stays queued until it
  passes. New lookups match against the queue and the lookup being parked,
  and new requests are admitted only while the retry queue is empty.
- The last pseudo-LRU write and a tracker release in the action stage are
  forwarded to the compare stage like tag changes and allocations.
- An update-buffer drain is a bubble at arbitration, so the lookups ahead
  move on. The stall starts while two entries are free, because the two
  lookups ahead of the bubble can each add one.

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
buffer. The eviction engine reads a victim's dirty sectors back to back, so they
share one activate, and drains them to far memory in bursts of up to four
contiguous sectors.

2.6 Channel scheduler
---------------------

Each channel scheduler keeps its own request queue and write data buffer, so a
write command never waits on the slice. It serves row hits first, reads ahead
of writes until the write watermark, and any request older than the age cap
first. Rows stay open until the idle timeout, unless the tracker holds them for
outstanding fills. Refresh is per bank under traffic and all-bank when the
channel is idle, with up to eight refreshes postponed per bank.

3. Interfaces between units
===========================

The structures named below are defined in ``bdz_pkg.sv``.

========================  ==========================  =================================
From                      To                          Content
========================  ==========================  =================================
host port                 router                      ``sreq_t`` with sector data and
                                                      strobes, valid/ready
router                    host port                   up to two ``rbeat_t`` per cycle,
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
