.. =============================================================================
.. interface.rst : Badajoz-MSC behaviour at its ports and registers
.. =============================================================================

===================================
Badajoz-MSC Interface Specification
===================================

1. Overview
===========

Badajoz-MSC is a memory-side cache controller for stacked DRAM placed in
front of DDR5 main memory. The default build fronts a stack of 256 MiB, and
one RTL fronts stacks of up to 4 GiB (section 1.1). It sits below the coherence point and
sees only memory reads and writes, and software needs no knowledge of it. Four
AXI4 host ports bring requests in, two AXI4 far-memory ports lead to DDR5, and
four stacked-DRAM channels of 16 banks hold the cached data.

The cache is 4-way set-associative. Its unit of allocation is the 2 KiB
superblock of 32 sectors of 64 bytes, and each superblock is placed in one
DRAM row. A tag entry holds the tag of the superblock, a valid bit, and one
present bit and one dirty bit per sector. A miss fetches only the missing
sector, and an eviction writes back only the dirty sectors.

The block is built as two slices. Addresses are hashed to a slice, and each
slice has a tag pipeline (one lookup per cycle), a miss tracker, two DRAM
channels and a far-memory manager. Channel c belongs to slice c/2 (rounded
down), and far-memory manager m belongs to slice m.

1.1 Parameters
--------------

The top level, bdz_top, has two parameters.

==============  =======  ===========================  ===========================
Parameter       Default  Legal values                 Meaning
==============  =======  ===========================  ===========================
NUM_SETS        16384    power of two, 32 to 262144   sets per slice
TAG_CACHE_SETS  16384    power of two, 256 to 16384   tag-cache lines per slice
==============  =======  ===========================  ===========================

A build in which NUM_SETS is at most TAG_CACHE_SETS holds every tag in the
SRAM of its slices. A build in which NUM_SETS is larger is a DRAM-tag build.
It holds the tags of each set in a 64-byte tag block in the stacked DRAM, and
the tag RAMs of each slice become a direct-mapped cache of these blocks, the
tag cache, with TAG_CACHE_SETS lines (sections 4.6 and 5.9). A DRAM-tag build
must have NUM_SETS of at least 4096.

The sizes below follow from the parameters, with S = SET_W.

=======================  ==============================  =======  =========  =========
Size                     Formula                         Default  4 GiB      Small tag
                                                                             cache
=======================  ==============================  =======  =========  =========
SET_W                    log2(NUM_SETS)                  14       18         12
LINE_W                   log2(min(NUM_SETS,              14       14         8
                         TAG_CACHE_SETS))
TAG_W                    32 - LINE_W (stored tag field)  18       18         24
Line tag width           S - LINE_W                      0        4          4
Places per slice         4 x NUM_SETS                    65,536   1,048,576  16,384
Stack size               8 x NUM_SETS x 2 KiB            256 MiB  4 GiB      64 MiB
Cache capacity           stack size, less 1/128 in a     256 MiB  4064 MiB   63.5 MiB
                         DRAM-tag build (4.6)
Rows per bank            NUM_SETS / 8                    2,048    32,768     512
Row address bits used    S - 3                           11       15         9
Tag rows per channel     2^(S - 6) in a DRAM-tag build,  0        4,096      64
                         else 0
Tags in DRAM             NUM_SETS > TAG_CACHE_SETS       no       yes        yes
=======================  ==============================  =======  =========  =========

Three builds are shipped and tested, as listed below.

================  ========  ==============  =======  ================================
Build             NUM_SETS  TAG_CACHE_SETS  Stack    Use
================  ========  ==============  =======  ================================
default           16384     16384           256 MiB  release 1.0, tags in SRAM
4 GiB             262144    16384           4 GiB    the product build with tags in
                                                     DRAM, performance targets (15)
small tag cache   4096      256             64 MiB   tests that need many line
                                                     misses in a short run, no
                                                     performance target
================  ========  ==============  =======  ================================

In a build with tags in SRAM the tag-cache logic is not generated. The
default build is therefore unchanged from release 1.0 in function, latency
and timing, and every figure of this specification that is not marked as
belonging to a DRAM-tag build holds for it as before.

1.2 Clock and reset
-------------------

The block has one clock, i_clk, with a target frequency of 450 MHz. Inputs
are sampled and outputs change at the rising edge of i_clk. The reset i_rst_n
is synchronous and active low. It is also the reset of the six AXI interfaces
and of the APB interface, and the channels reset the DRAM stack from it
(section 9).

2. Ports
========

Port arrays are packed, and the outer index selects the host port p (0 to 3),
the far-memory manager m (0 to 1) or the channel c (0 to 3). For example,
i_host_awaddr[2] is the write address of host port 2. A width such as 4 x 44
means four ports of 44 bits.

2.1 Clock, reset and interrupt
------------------------------

The global signals are listed below.

=======  ===  =====  ===============================================
Name     Dir  Width  Description
=======  ===  =====  ===============================================
i_clk    in   1      clock
i_rst_n  in   1      synchronous reset, active low
o_irq    out  1      interrupt, level, active high (section 14)
=======  ===  =====  ===============================================

2.2 Host ports
--------------

Each host port is an AXI4 subordinate. The write channels are listed first.

================  ===  =======  ===========================================
Name              Dir  Width    Description
================  ===  =======  ===========================================
i_host_awvalid    in   4 x 1    write address valid
o_host_awready    out  4 x 1    write address ready
i_host_awid       in   4 x 8    write ID
i_host_awaddr     in   4 x 44   write start address
i_host_awlen      in   4 x 8    beats minus one
i_host_awsize     in   4 x 3    bytes per beat, log2
i_host_awburst    in   4 x 2    FIXED 0, INCR 1, WRAP 2
i_host_awlock     in   4 x 1    exclusive access
i_host_awcache    in   4 x 4    memory type, bit 3 is the allocation hint
i_host_awuser     in   4 x 4    partition ID
i_host_wvalid     in   4 x 1    write data valid
o_host_wready     out  4 x 1    write data ready
i_host_wdata      in   4 x 256  write data
i_host_wstrb      in   4 x 32   byte strobes
i_host_wlast      in   4 x 1    last beat of the burst
o_host_bvalid     out  4 x 1    write response valid
i_host_bready     in   4 x 1    write response ready
o_host_bid        out  4 x 8    write response ID
o_host_bresp      out  4 x 2    write response
================  ===  =======  ===========================================

The read channels of the host ports are listed below.

================  ===  =======  ===========================================
Name              Dir  Width    Description
================  ===  =======  ===========================================
i_host_arvalid    in   4 x 1    read address valid
o_host_arready    out  4 x 1    read address ready
i_host_arid       in   4 x 8    read ID
i_host_araddr     in   4 x 44   read start address
i_host_arlen      in   4 x 8    beats minus one
i_host_arsize     in   4 x 3    bytes per beat, log2
i_host_arburst    in   4 x 2    FIXED 0, INCR 1, WRAP 2
i_host_arlock     in   4 x 1    exclusive access
i_host_arcache    in   4 x 4    memory type, bit 2 is the allocation hint
i_host_aruser     in   4 x 4    partition ID
o_host_rvalid     out  4 x 1    read data valid
i_host_rready     in   4 x 1    read data ready
o_host_rid        out  4 x 8    read ID
o_host_rdata      out  4 x 256  read data
o_host_rresp      out  4 x 2    read response
o_host_rlast      out  4 x 1    last beat of the burst
================  ===  =======  ===========================================

The host ports have no PROT, QOS or REGION signals.

2.3 Far-memory ports
--------------------

Each far-memory port is an AXI4 manager serving the slice of the same index.
The write channels are listed first.

===============  ===  =======  ============================================
Name             Dir  Width    Description
===============  ===  =======  ============================================
o_far_awvalid    out  2 x 1    write address valid
i_far_awready    in   2 x 1    write address ready
o_far_awid       out  2 x 6    write ID
o_far_awaddr     out  2 x 44   write start address, 64-byte aligned
o_far_awlen      out  2 x 8    beats minus one (1, 3, 5 or 7)
o_far_awsize     out  2 x 3    always 5 (32 bytes)
o_far_awburst    out  2 x 2    always INCR
o_far_wvalid     out  2 x 1    write data valid
i_far_wready     in   2 x 1    write data ready
o_far_wdata      out  2 x 256  write data
o_far_wstrb      out  2 x 32   byte strobes
o_far_wlast      out  2 x 1    last beat of the burst
o_far_wuser      out  2 x 1    poison of this beat
i_far_bvalid     in   2 x 1    write response valid
o_far_bready     out  2 x 1    write response ready
i_far_bid        in   2 x 6    write response ID
i_far_bresp      in   2 x 2    write response
===============  ===  =======  ============================================

The read channels of the far-memory ports are listed below.

===============  ===  =======  ============================================
Name             Dir  Width    Description
===============  ===  =======  ============================================
o_far_arvalid    out  2 x 1    read address valid
i_far_arready    in   2 x 1    read address ready
o_far_arid       out  2 x 6    read ID
o_far_araddr     out  2 x 44   read address, 64-byte aligned
o_far_arlen      out  2 x 8    always 1 (two beats)
o_far_arsize     out  2 x 3    always 5 (32 bytes)
o_far_arburst    out  2 x 2    always INCR
i_far_rvalid     in   2 x 1    read data valid
o_far_rready     out  2 x 1    read data ready
i_far_rid        in   2 x 6    read ID
i_far_rdata      in   2 x 256  read data
i_far_rresp      in   2 x 2    read response
i_far_rlast      in   2 x 1    last beat of the burst
i_far_ruser      in   2 x 1    poison of this beat
===============  ===  =======  ============================================

2.4 Stacked-DRAM channels
-------------------------

Each channel drives one command per cycle and moves 256 data bits with 32
check bits per beat (section 11).

===============  ===  =======  ============================================
Name             Dir  Width    Description
===============  ===  =======  ============================================
o_dram_rst_n     out  4 x 1    DRAM reset, active low
o_dram_cmd       out  4 x 4    command code
o_dram_bank      out  4 x 4    bank
o_dram_row       out  4 x 15   row, for ACT (section 4.3)
o_dram_col       out  4 x 5    column (sector index), for RD and WR
o_dram_wvalid    out  4 x 1    write data beat valid
o_dram_wdata     out  4 x 256  write data
o_dram_wcheck    out  4 x 32   check bits, 8 per 64-bit word
o_dram_wmask     out  4 x 4    word w is not written when bit w is 1
i_dram_rvalid    in   4 x 1    read data beat valid
i_dram_rdata     in   4 x 256  read data
i_dram_rcheck    in   4 x 32   check bits, 8 per 64-bit word
===============  ===  =======  ============================================

2.5 Register interface
----------------------

The registers are reached through an APB4 completer with 32-bit data and a
12-bit byte address (section 13).

===============  ===  =====  ==============================================
Name             Dir  Width  Description
===============  ===  =====  ==============================================
i_apb_psel       in   1      select
i_apb_penable    in   1      enable (access phase)
i_apb_pwrite     in   1      write when high
i_apb_paddr      in   12     byte address
i_apb_pwdata     in   32     write data
i_apb_pstrb      in   4      write byte strobes
o_apb_pready     out  1      ready
o_apb_prdata     out  32     read data
o_apb_pslverr    out  1      error response
===============  ===  =====  ==============================================

3. Host port behaviour
======================

Each host port is an AXI4 subordinate. It splits bursts into 64-byte sector
requests, sends each to the slice that owns its address, and assembles the
responses in AXI order.

3.1 Supported transactions
--------------------------

The host ports support the AXI4 features below. Section 7.3 gives the outcome
of requests outside this set.

========================  ===================================================
Feature                   Support
========================  ===================================================
INCR bursts               1 to 256 beats
WRAP bursts               2, 4, 8 or 16 beats
FIXED bursts              1 to 16 beats
Transfer size             1 to 32 bytes per beat (AxSIZE 0 to 5)
Narrow and unaligned      supported, with AXI address rules
IDs                       8 bits, any value
Outstanding bursts        32 reads and 32 writes per port
Write interleaving        none (AXI4)
Read interleaving         beats of different IDs may be interleaved
Exclusive access          performed as a normal access, answered OKAY
AxCACHE                   any value, and only the allocation hint is used
AxUSER[3:0]               partition ID of the burst
========================  ===================================================

The allocation hint is ARCACHE[2] for a read and AWCACHE[3] for a write, the
AXI4 allocate bits. The partition ID selects the way mask that limits
allocation for the whole burst (section 5.3).

3.2 Sector requests
-------------------

A burst is split into sector requests in burst order. For INCR and WRAP
bursts, consecutive beats that fall in the same 64-byte sector form one
request. A FIXED burst addresses one sector and forms one request. Its read
returns the same sector data on each beat, and its write beats are merged in
order, so a later beat wins on a byte that two beats write. A read request
reads its whole sector, and a write request carries the data and byte strobes
of its beats.

Each port has a read return buffer of 128 sectors. A read request is sent to
its slice only when it holds a slot in that buffer, and slots are taken in AR
order. A read burst of more than 128 sectors reuses the slots of its earlier
sectors. A write request is sent when all of its beats have been accepted.

3.3 Read responses
------------------

Each R beat carries the whole 32-byte aligned word that contains the beat's
address, and a narrow read finds its bytes on the lanes that AXI assigns.
Read data of one ID is returned in AR order. Bursts of different IDs may
complete in any order, and their beats may be interleaved. o_host_rlast marks
the last beat of each burst. The response is given per beat, so an error in
one sector marks only the beats of that sector (section 7).

3.4 Write responses
-------------------

B is sent when all sector requests of the burst have had their final lookup.
The final lookup is the one that performs the write, sends it to far memory,
or finds an error. A lookup that only makes the request wait (for a superblock
owner, a tag-cache line or a full miss tracker) is not final. B of one ID is sent in AW order,
and B of different IDs may be sent in any order. o_host_bresp is SLVERR if any
sector of the burst met an uncorrectable tag error, and OKAY otherwise.

3.5 Flow control
----------------

A port accepts an AR while it has fewer than 32 read bursts outstanding, from
the AR handshake to the handshake of the last R beat. It accepts an AW while
it has fewer than 32 write bursts outstanding, from the AW handshake to the B
handshake. W beats are accepted in AW order and only for a burst whose AW has
been accepted, so o_host_wready stays low for write data that arrives ahead
of its address. The ready outputs may be low at other times for back-pressure.

A host that holds i_host_rready or i_host_bready low stalls the responses of
its port only. Once the return buffer of that port is full, its reads stop
entering the slices, and the other ports are not affected.

3.6 Response codes
------------------

The host ports answer with the two codes below.

======  =====  ==============================================================
Code    Value  Used for
======  =====  ==============================================================
OKAY    0b00   accesses without an error, exclusive accesses included
SLVERR  0b10   a read sector with uncorrectable near data, a failed far read,
               or an uncorrectable tag error (section 7)
======  =====  ==============================================================

The host ports never answer EXOKAY or DECERR.

4. Address map and placement
============================

Far memory and the host ports share one 44-bit address space, and far
addresses equal host addresses. The placement functions below decide where a
superblock lives in the cache. They are written for S = SET_W, up to 18,
and bit ranges past the top of a field read as zero.

4.1 Address fields
------------------

An address A is divided as follows.

=============  ===========  =================================================
Field          Bits         Meaning
=============  ===========  =================================================
SB             A[43:11]     superblock number, 33 bits
sector         A[10:6]      sector within the superblock, and DRAM column
beat           A[5]         beat within the sector
byte           A[4:0]       byte within the beat
=============  ===========  =================================================

4.2 Slice, set and tag
----------------------

The slice, set and tag of a superblock are computed as follows.

=======  ====================================  ==============================
Field    Definition                            Width
=======  ====================================  ==============================
slice    XOR of all 33 bits of SB              1
set      SB[S:1] XOR SB[2S:S+1]                S
tag      SB[32:S+1]                            32 - S
=======  ====================================  ==============================

The slice parity sends consecutive superblocks to alternate slices. Where 2S
is at most 32, SB[2S:S+1] lies inside the tag. In a build with S above 16,
the bits of SB[2S:S+1] past bit 32 read as zero, so set is SB[S:1] XOR
SB[32:S+1], the tag extended with zeros, and the top 2S - 32 bits of set are
those of SB[S:1] alone. In the 4 GiB build (S = 18), set[13:0] is SB[14:1]
XOR SB[32:19] and set[17:14] is SB[18:15].

4.3 Channel, bank, row and column
---------------------------------

A superblock held in way w of a set is placed in one DRAM row as follows.

=======  ========================================================  =========
Field    Definition                                                Width
=======  ========================================================  =========
c        set[0] XOR set[1] XOR set[3] XOR set[5] ... (every odd    1
         bit of set below S)
channel  2 x slice + c                                             2
F        XOR of the 4-bit groups set[8:5], set[12:9], ... of       4
         set[S-1:5], the top group padded with zeros
bank     ((set[4:1] XOR F) + 4 x w) mod 16                         4
row      {w, set[S-1:5]}                                           S - 3
column   sector                                                    5
=======  ========================================================  =========

The row is driven on the low S - 3 bits of o_dram_row, and the upper bits are
zero. The default build uses bits 10:0 and drives bits 14:11 as zero, and
the 4 GiB build uses all 15 bits. All four ways of a set lie in one
channel and in four different banks. The mapping from (slice, set, way) to
(channel, bank, row) is one to one.

4.4 Worked example
------------------

The example takes the address A = 0x9E4_B6D3_172C in the default build
(S = 14) and places its superblock in way 2. The steps are shown below.

=========================  ==================================================
Step                       Value
=========================  ==================================================
SB = A[43:11]              0x1_3C96_DA62
sector = A[10:6]           28 (0x1C), byte 44 of the sector, beat 1
slice                      1, because SB has 17 bits set
SB[14:1]                   0x2D31
SB[28:15]                  0x392D
set                        0x2D31 XOR 0x392D = 0x141C (5148)
tag = SB[32:15]            0x2_792D
c                          set[0] = 0 and the odd bits 1, 3, 5, 7, 9, 11, 13
                           are 0, 1, 0, 0, 0, 0, 0, so c = 1
channel                    2 x 1 + 1 = 3
set[13:5]                  0x0A0, in groups set[8:5] = 0x0, set[12:9] = 0xA,
                           set[13] = 0
F                          0x0 XOR 0xA XOR 0x0 = 0xA
bank                       ((0xE XOR 0xA) + 4 x 2) mod 16 = (0x4 + 8) = 12
row                        {2'b10, 9'h0A0} = 0x4A0 (1184)
column                     28
=========================  ==================================================

In the 4 GiB build (S = 18) the same address and way give set 0x3_4AA3,
channel 3, bank 2 and the 15-bit row {2'b10, 13'h1A55} = 0x5A55 (23125).
Section 4.10 works this case out.

4.5 Rebuilding a far address
----------------------------

A victim's far address is rebuilt from its slice, set and stored tag. The
tag gives SB[32:S+1] directly, and so also SB[2S:S+1]. Then SB[S:1] is
set XOR SB[2S:S+1], and SB[0] is the slice XOR the parity of SB[32:1]. The
far address of sector k is {SB, k, 6'b0}. In a DRAM-tag build the tag is
the low 32 - S bits of the stored tag field (section 4.6). In the example, tag 0x2_792D gives
SB[28:15] = 0x392D, set 0x141C gives SB[14:1] = 0x2D31, SB[32:1] has 17 bits
set, and SB[0] = 1 XOR 1 = 0, which returns SB = 0x1_3C96_DA62.

A DRAM location is turned back into a superblock in the same way. The way is
the top two bits of the row, set[S-1:5] is the rest of the row, set[4:1] is
((bank - 4 x way) mod 16) XOR F, and set[0] follows from c.

4.6 Tag-cache line and stored tag
---------------------------------

In a DRAM-tag build each set is cached in one line of the tag cache of its
slice. The line and the tags are formed as follows, with L = LINE_W.

================  ================================  ==========================
Field             Definition                        Width
================  ================================  ==========================
line              set[L-1:0]                        L
line tag          set[S-1:L]                        S - L
stored tag field  {line tag, tag}                   32 - L (TAG_W)
================  ================================  ==========================

Each tag entry stores the stored tag field in place of the tag, so the line
tag lies inside the entry's SECDED code word and each line holds four
protected copies of it. An invalid entry also carries its line tag. A lookup
compares the stored tag field of each way with {set[S-1:L], tag}, which is the
superblock compare and the line compare in one. In a build with tags in SRAM
the line tag is empty and the stored tag field is the tag, as in release 1.0.
In the 4 GiB build the stored tag field is 18 bits wide, as in the default
build.

4.7 Reserved sets
-----------------

In a DRAM-tag build a set whose top five bits set[S-1:S-5] are all ones is a
reserved set, which is 1/32 of the sets. The row of way 3 of a reserved set
holds tag blocks instead of a superblock. Way 3 of a reserved set is never
looked up, allocated, counted as a hit or chosen as a victim, as if every way
mask cleared it (section 5.10). The cache capacity is therefore 1/128 smaller
than the stack. A build with tags in SRAM has no reserved set.

4.8 Home of a tag block
-----------------------

Each set has one tag block, and its place in the DRAM is the home of the set.
The homes of the sets of slice q are the way-3 rows of the reserved sets of
that slice. The home of set s is computed as follows, with chan_of, bank_of
and row_of the channel c, bank and row functions of section 4.3.

==============  ==========================================================  =====
Field           Definition                                                  Width
==============  ==========================================================  =====
h               NOT chan_of(s), the home channel within the slice           1
u               s[S-1:6]                                                    S - 6
r               {5'b11111, u, r0}, with r0 chosen so that chan_of(r) = h    S
home channel    2 x q + h                                                   2
home bank       bank_of(r, 3)                                               4
home row        row_of(r, 3) = {2'b11, r[S-1:5]}                            S - 3
home column     s[5:1]                                                      5
==============  ==========================================================  =====

A block is never in the channel of its set's own ways, and so never in one of
their banks. The mapping from (slice, set) to (channel, bank, row, column) is
one to one onto the way-3 rows of the reserved sets, so each channel holds
2^(S-6) tag rows (4096 in the 4 GiB build, 64 in the small tag-cache build).
A home row holds the 32 sets of one value of u whose own ways lie in the other
channel of the slice. These are 16 sets of a group of 32 (one value of
s[S-1:5]) and the 16 of the neighbouring group (s[5] flipped). A unit-stride
stream, which visits consecutive sets of a slice, therefore opens each of
the two tag rows of a value of u once per 64 superblocks of the slice.

The home row equals {7'b111_1111, s[S-1:10]}, so the row number gives s[S-1:10].
Within a row number the 16 values of s[9:6] give 16 different banks, and
bank_of then gives s[9:6] back. The column gives s[5:1], and s[0] follows from
h.

4.9 Tag block layout
--------------------

A tag block is one 64-byte sector of 512 bits, written and read like any
sector with the near-data code of section 7.1 on each 64-bit word. Its fields
are listed below, with E = 73 + TAG_W the width of a tag entry's code word
(91 bits in the 4 GiB build, 97 in the small tag-cache build).

===================  =====================================================
Bits                 Content
===================  =====================================================
128w + E - 1 to      tag entry of way w (w = 0 to 3), its code word as
128w                 stored in the tag RAM: data bit i of the tag-entry
                     code (section 7.1) at 128w + i, then check bit j at
                     128w + 65 + TAG_W + j
122 to 120           pseudo-LRU bits b2, b1, b0 of the set (section 5.3),
                     b0 at bit 120
all others           zero
===================  =====================================================

Entry w lies in the 64-bit words 2w and 2w + 1, and the pseudo-LRU bits lie
in word 1 with entry 0. An invalid block, as written at initialization
(section 9.2), holds four invalid entries with the set's line tag, present
and dirty zero and good check bits, and pseudo-LRU bits of zero. The entry of
a way that is gated (section 8.5) is written to the block as an invalid entry
of that form.

4.10 Worked example in the 4 GiB build
--------------------------------------

The example takes the address of section 4.4, A = 0x9E4_B6D3_172C, in the
4 GiB build (S = 18, LINE_W = 14) and places its superblock in way 2. The
steps are shown below.

=========================  ==================================================
Step                       Value
=========================  ==================================================
SB = A[43:11]              0x1_3C96_DA62
sector = A[10:6]           28 (0x1C)
slice q                    1, because SB has 17 bits set
SB[18:1]                   0x3_6D31
SB[32:19]                  0x2792, and SB[36:33] reads as zero
set                        0x3_6D31 XOR 0x0_2792 = 0x3_4AA3 (215715)
tag = SB[32:19]            0x2792
line = set[13:0]           0x0AA3 (2723)
line tag = set[17:14]      0xD
stored tag field           {4'hD, 14'h2792} = 0x3_6792
reserved                   no, set[17:13] = 5'b11010
c                          set[0] = 1 and the odd bits 1 to 17 are 1, 0, 1,
                           1, 1, 1, 0, 0, 1, so c = 1
channel                    2 x 1 + 1 = 3
F                          set[8:5] = 0x5, set[12:9] = 0x5, set[16:13] =
                           0xA, set[17] = 1, so F = 0xB
bank of way 2              ((0x1 XOR 0xB) + 8) mod 16 = 2
row of way 2               {2'b10, 13'h1A55} = 0x5A55 (23125)
column                     28
h                          NOT c = 0
u = set[17:6]              0xD2A
r                          {5'b11111, 12'hD2A, r0} = 0x3_FA54 + r0, and
                           chan_of(0x3_FA55) = 0, so r0 = 1 and
                           r = 0x3_FA55
home channel               2 x 1 + 0 = 2
home bank                  r[4:1] = 0xA, F of r = 0x2 XOR 0xD XOR 0xF XOR
                           0x1 = 0x1, so ((0xA XOR 0x1) + 12) mod 16 = 7
home row                   {2'b11, 13'h1FD2} = 0x7FD2 (32722)
home column                set[5:1] = 17
=========================  ==================================================

5. Cache behaviour
==================

Each sector request is looked up in the tag entries of its set, and the
outcome depends on whether its superblock is resident and whether its sector
is present. Lookups of one slice are performed one per cycle in the order in
which the slice takes them.

5.1 Lookup outcomes
-------------------

The outcomes of a lookup are listed below. The strobes of a write cover a 64-bit
word fully when all eight strobes of the word are set, and partly when some
but not all are set.

====  ============================  ==========================================================
ID    Case                          Action
====  ============================  ==========================================================
L1    Read, sector present          column read, and the data is returned
L2    Write, sector present, no     masked column write of the covered words, and the sector
      word partly covered           becomes dirty
L3    Write, sector present, some   read-merge-write: the sector is read, merged with the
      word partly covered           write, and only the covered and partly covered words are
                                    written. The sector becomes dirty
L4    Write of an absent sector in  the whole sector is written without a far read, and it
      a resident superblock, all    becomes present and dirty
      64 strobes set
L5    Write of an absent sector in  the sector is read from far memory, merged with the write
      a resident superblock,        and written whole, and it becomes present and dirty
      partial strobes
L6    Read of an absent sector in   demand fill: the sector is read from far memory, returned
      a resident superblock         to the host, written to DRAM and marked present and clean
L7    Superblock miss, allocated    the victim is replaced (5.3), the new tag is written with
                                    no sector present, and the request continues as L4, L5 or
                                    L6
L8    Superblock miss, read, not    bypass: the sector is read from far memory and returned,
      allocated                     and nothing is installed
L9    Superblock miss, write, not   write-around: the data is written to far memory with its
      allocated                     strobes
====  ============================  ==========================================================

While a read-merge-write is in progress, its superblock is owned by the miss
tracker until the merged write is queued to the channel. Writes that meet an
owned superblock wait and are looked up again (replayed) in arrival order
when the owner is done. Two kinds of read do not wait: a read of a sector
that is present and has no fill or merge outstanding is served at once (L1),
and a read of an absent sector of a superblock whose owner is filling it
adds its sector to that owner's fills (L6). Every other read that meets an
owned superblock waits like a write. Each lookup that finds its superblock,
and each allocation, updates the pseudo-LRU state of the set for the way used. Maintenance lookups change no
pseudo-LRU state.

5.2 Allocation filter
---------------------

A superblock miss of a host request allocates when either condition below
holds, and is served without allocation otherwise.

- alloc_on_hint is 1 and the request's allocation hint is 1.
- alloc_on_touch is 1 and the superblock is recorded in the touch table of
  the slice.

The touch table is direct mapped with T = min(4096, NUM_SETS) entries per
slice. Entry SB[log2(T):1] holds a valid bit and SB[32:log2(T)+1]. A
superblock miss that does not allocate writes its superblock into the entry
while alloc_on_touch is 1, so the second miss to a superblock allocates unless
another superblock took the entry in between. Initialization clears the table.

5.3 Victim choice
-----------------

The allowed ways of an allocation are the ways set in the way mask of the
request's partition, less the ways not enabled for allocation (section 8.5),
less way 3 in a reserved set of a DRAM-tag build (section 5.10),
less any way whose superblock is owned by the miss tracker. A superblock is
owned while it is being allocated or filled, during a read-merge-write, while
it is a victim being written back, and while a maintenance walk cleans it.

A clean-invalidate of a superblock with dirty sectors leaves its way invalid
and owned until far memory has acknowledged all of its write-backs. Let b be
the cycle of the B handshake of the last of them. When no request waits for
the superblock, an allocation whose lookup enters the tag pipeline in cycle
b + 3 or later sees the way as allowed. The acknowledgements of a slice's
victims and cleaned superblocks are passed on one per cycle, so each other
victim or cleaned superblock of the slice whose ownership ends from cycle b
on can delay this by one cycle. Requests and maintenance lookups that met the
superblock while it was owned wait and are looked up again first (C14), and
the way stays owned until the last of them has been. The first of them that
allocates the superblock again therefore takes another way. A
clean-invalidate of a superblock with no dirty sector leaves its way allowed
at once, unless its lookup met an owner of the superblock, such as a fill in
progress (C10), and waited for it (C14). That owner keeps the way owned until
the requests that waited for it with the clean-invalidate have been looked up
again, so the first of them that allocates the superblock again takes
another way. A way invalidated by an uncorrectable tag error stays owned
while the fill or merge that owned it finishes (E2).

The victim is the lowest-numbered invalid allowed way. If all allowed ways
are valid, the pseudo-LRU state chooses among them. Each set has three bits.
b0 selects a pair (0 for ways 0 and 1, 1 for ways 2 and 3), b1 selects within
ways 0 and 1 (0 for way 0), and b2 within ways 2 and 3 (0 for way 2). The
choice follows b0, then the bit of the chosen pair. If the chosen pair has no
allowed way the other pair is taken, and if the chosen way of a pair is not
allowed the other way of the pair is taken. An access to way w sets b0 to 1
when w is 0 or 1 and to 0 otherwise, then sets b1 to 1 if w is 0 and to 0 if
w is 1, or sets b2 to 1 if w is 2 and to 0 if w is 3. Initialization sets all
three bits to zero.

If no way is allowed, the request is served as not allocated.

5.4 Prefetch
------------

Each demand fill also fetches one more sector of the same superblock when
pf_enable is 1. A demand fill is a far read that installs a sector for a host
request, either a read or the fetch of a partial write. The candidate sector
is chosen as follows.

- Stride. Each slice records the last three sectors accessed by host lookups
  (reads and writes, hits and misses) in each of 16 recent superblocks,
  replaced in the order in which they entered. If these sectors
  are s0, s1 and s2, in order, with s2 the demand sector and
  s2 - s1 = s1 - s0 = d not zero, and s2 + d lies in 0 to 31, the candidate
  is s2 + d.
- Next hole. Otherwise the candidate is the first absent sector after the
  demand sector, wrapping from 31 to 0. If all other sectors are present
  there is no candidate.

A candidate is dropped if it is present, already being fetched, or matches a
write held in the hazard table, because far memory may hold data older than
that write. A prefetched sector is installed present and clean, and it is
written to DRAM under the same rules as a demand fill.

A 64-entry table of recent prefetches per slice, replaced oldest first,
judges accuracy. A prefetch enters the table when it is sent to far memory,
so a dropped candidate is never judged. A prefetch is useful when a host
lookup hits its sector while it is in the table, and wasted when it leaves
the table unused. The slice
keeps the outcomes of the last 16 prefetches judged, all counted useful after
reset. While fewer than pf_threshold of them are useful, only the 16th, 32nd
and later candidates, counted from the start of throttling, are fetched, and
the others are dropped and counted in SL_PF_DROP. A candidate within a few
cycles of an outcome may meet the throttle as it was before that outcome.

5.5 Eviction
------------

When an allocation replaces a valid superblock, the dirty sectors of the
victim, as they stood at the allocation, are read from DRAM back to back under
one activate and written to far memory with all strobes set. Runs of
contiguous dirty sectors are written in the fewest bursts of up to four sectors. Clean
sectors are not written. Each write into the new superblock, whether a fill, a
full-sector write or a merged write, waits until all of the victim's dirty
sectors have been read out. The victim superblock stays owned until far memory
has acknowledged all of its write-backs, and requests to it wait and then
replay as misses.

5.6 Bypass and write-around
---------------------------

A bypass read fetches one sector from far memory and returns it to the host
without installing it, and it starts no prefetch. A write-around sends the
host's data and strobes to far memory. Contiguous write-around sectors of one
superblock from one host port are merged into bursts of up to four sectors.
While eight or more far write IDs are open, a write-around waits at most
eight cycles for a contiguous follower. A write-around is held in the hazard
table until far memory has acknowledged it.

5.7 Fill writes
---------------

A sector fetched for a fill (demand or prefetch) is written into its row once
its last R beat has arrived and the victim's dirty sectors, if any, have been
read out. The two channels of a slice read these sectors from one shared fill
buffer, whose read port also serves the demand responses of section 5.6 and
of demand fills. Demand responses go first. Fill writes of the two channels
are served in turn, so while one channel has a fill write waiting for the
fill buffer, the other channel is served at most one fill write before it,
however much fill traffic that other channel and far memory bring.

The rule is seen at the stacked-DRAM channel as a bound on the latency of a
fill. When the channel of the fill is powered up (pd_enable and sr_enable are
0), has no other request from its slice, and sees no REFPB or REFAB between
the two events, the WR of the fill is issued within 64 cycles of the last R
beat of its far read.

A refresh issued before the last R beat does not extend this bound, because
the channel issues no REFAB while it holds a bank for a fill and refreshes a
held bank only when its refresh is forced (i_row_hold, section 11.5). The
bound does not hold in the two cases below, in which the WR can be issued up
to T_REF cycles (section 10.2) later:

- a forced refresh of the fill's bank that starts before the WR, which
  precharges the held row first if it is open, so that the WR waits for
  tRFCpb and a new ACT,
- a REFPB of the fill's bank or a REFAB issued before i_row_hold of the
  fill's bank rose.

5.8 What software observes
--------------------------

The data seen at the host ports is the data that a plain memory would return,
except after the errors of section 7. The cache shows itself only through its
counters, its latency and its far-memory traffic.
In a DRAM-tag build the tag cache adds nothing that software can observe
besides latency, the slice counters of section 13.10 and the ACT, RD and WR
commands of tag blocks on the stacked-DRAM channels. Tag blocks never reach
the far-memory ports.

5.9 Tag cache
-------------

In a DRAM-tag build the tag RAMs and the pseudo-LRU array of a slice hold
TAG_CACHE_SETS lines, addressed by line (section 4.6). A line holds the four
tag entries and the pseudo-LRU bits of one set, and has a valid, a dirty and a
next bit beside them. A line is dirty when an entry of it has changed since it
was installed. A change of the pseudo-LRU bits alone does not make it dirty,
so a line that only served reads is dropped without a write-back. The next bit
marks a line installed by a next-line fetch (section 5.11) and not yet used.
All lines are invalid after reset.

A lookup is a line hit when its line is valid and the line tag read from an
entry that checks clean, among the ways read by lookups, equals set[S-1:L].
Every other lookup is a line miss. A line hit that meets no line owner is
performed as in sections 5.1 to 5.7.

Each slice keeps four of its 64 tracker entries for line fills (line
entries), and data misses use the other 60. A line miss takes a line entry as
the owner of the line and becomes the first waiter in its list. Every later
lookup of a line that has an owner joins the owner's list in arrival order,
whether it is a line hit or not. Only the replays and fix-up lookups of the
tracker entries that own a superblock, set or way of the set that the line
holds are performed on the line instead. A host lookup that needs a line
entry or a wait node when none is free is parked in the retry queue (C25),
and a maintenance lookup waits for a later turn (section 8.4).

A line entry fills its line in the steps below.

1. It waits until no tracker entry owns a superblock, set or way of the set
   that the line holds (the old set), because those owners still write the
   line. Meanwhile the replays and fix-ups that belong to those owners are
   performed on the line, and every other lookup of the line waits.
2. If the line is dirty, its block is read as lookups see it, tag changes not
   yet in the RAMs included, and written to the home of the old set as one WR.
3. The block of the new set is read from its home as one RD and checked with
   the near-data code. The RD is sent only after the data of the write-back
   has left the line entry's block buffer, and a WR and a later RD of one
   home keep their order (C21).
4. The block is installed in one lookup slot, which writes every way RAM
   except those of gated ways (section 8.5), the pseudo-LRU bits and the line
   state together. The line becomes valid, dirty
   only if a word of the block was corrected (E10), and next only for a
   next-line fetch. Tag changes of the old set that have not reached the RAMs
   are dropped, because the write-back of step 2 already holds them.
5. The waiters present at the install form a pass and are taken in arrival
   order. A waiter of the installed set is replayed and performed. A waiter of
   another set is replayed too, finds the line holding another set and is
   placed back in the list, behind the waiters of the pass placed back before
   it and ahead of every lookup that arrived during the pass. Lookups that
   arrive during the pass join at the tail. The list therefore stays in
   arrival order within each set. When the pass ends and the list is not
   empty, the entry starts again at step 1 for the set of the new head, with
   the installed set as the old set. When the list is empty, the entry is
   released.

Two sets that share a line therefore take turns once per batch of waiters,
and neither can starve the other. A line entry has its own 64-byte block
buffer and one place reserved for block commands in each channel queue of its
slice, so a fill never waits for a write-buffer slot or a queue place that
host requests hold. A fill waits only for owners of its old set, and those
never wait for a fill, so fills cannot deadlock.

5.10 Reserved sets and way masks
--------------------------------

Way 3 of a reserved set (section 4.7) is never an allowed way of section 5.3,
whatever the way mask, and a lookup never hits it. The victim choice of
section 5.3 treats it as any way that is not allowed. A partition whose mask allows only way 3 has no allowed way in
a reserved set, and its misses there are served as not allocated (section
8.6). Way 3 of a reserved set is not walked by maintenance, and its row is
never read or written by lookups.

5.11 Next-line fetch
--------------------

A stream that misses its line would make the later sectors of each superblock
wait for the fill, so a line fill also fetches the block that the stream needs
next. When a line entry is taken for a host lookup of superblock SB, and when
a host lookup of SB is the first to find its line with the next bit set, the
slice takes the next superblock of the same slice, SB' (the superblock of
pair SB[32:1] + 1 that the slice holds), and its set N. A stream that uses
the fetched lines therefore keeps one line ahead. A next-line fetch of N is
started when all of the following hold:

- the line of N is invalid or holds another set, and has no owner,
- at least two line entries are free, so a next-line fetch never takes the
  last one,
- the throttle below lets the candidate through.

The fetch takes a line entry with no waiter and fills the line of N by steps 1
to 4 of section 5.9, installing it with its next bit set. Its probe of the line
takes a lookup slot only when no other lookup, replay, retry or maintenance
lookup wants it, and a probe not served within 64 cycles is dropped. The home
function places the next block mostly in the tag row of the same value of u in
the other channel of the slice, which the stream opens anyway.

A next-line fill is used when a host lookup is a line hit on a line whose next
bit is set, which clears the bit. It is wasted when its line is replaced while
the bit is set. Each slice keeps the outcomes of the last 16 next-line fills
judged, all counted as used after reset. While fewer than pf_threshold
(CACHE_CTRL bits 11:8, the threshold of the sector prefetcher in section 5.4)
of them were used, candidates are fetched and dropped as in section 5.4. pf_enable does not affect next-line fetches. SL_LINE_NEXT counts the
next-line fills started.

6. Ordering and conflicts
=========================

The cache keeps the AXI4 ordering rules at each host port and makes the four
ports see one memory. Section 6.1 states the rules, and section 6.2 gives the
outcome of each case in which requests meet on one address or resource.

6.1 Ordering rules
------------------

The following rules hold at the host ports.

1. Read data of one ID on one port returns in AR order, and B of one ID in AW
   order. Responses of different IDs may be returned in any order.
2. A read whose AR handshake comes after the B handshake of a write to the
   same bytes returns that write's data or the data of a later write.
3. A read and a write to the same bytes that are not ordered by rule 2 may
   meet in either order. Each 64-byte sector of the read then returns either
   entirely the data before the write or entirely the data after it.
4. Writes of one port to the same sector take effect in AW order, whatever
   their IDs.
5. Two writes to the same sector from different ports that are not ordered by
   a B handshake take effect in one order or the other. The sector then holds
   the result of applying the two writes one after the other.

6.2 Conflict cases
------------------

The table below lists the cases in which requests meet on one address or
resource, and their outcomes. "Order is free" means that either order may be
seen, within the rules of section 6.1.

====  ============================  ==========================================================
ID    Case                          Outcome
====  ============================  ==========================================================
C1    Reads of one sector from two  order is free, and both return the data of the sector
      ports
C2    Writes to one sector from     order is free per sector (rule 5). The sectors of two
      two ports, partial or full    multi-sector bursts may be applied in different orders
      strobes
C3    Write after the B of another  the later write wins on the bytes that both write
      write to the same sector
C4    Read and write of one         each sector of the read is entirely old or entirely new
      sector, not ordered by B      (rule 3)
C5    Read whose AR follows the B   the read returns the new data, because it waits in the
      of a write to the same        hazard table behind the write until the WR is issued or
      sector                        far memory has acknowledged the write
C6    Sparse-strobe write to an     the read returns the far data or the merged data, whole
      absent sector while another   for the sector. After the write's B, reads return the far
      port reads that sector        data with the strobed bytes replaced
C7    Two same-ID reads that        the second never returns older data than the first,
      bypass the cache, with a      because a far write is held behind earlier far reads of
      write-around of the sector    the same sector (12.3)
      between them
C8    Request to a superblock that  the request waits until far memory has acknowledged the
      is being evicted              victim's write-backs, then replays and misses
C9    Write or fill into a new      the data reaches DRAM only after the victim's dirty
      superblock whose victim has   sectors have been read out
      dirty sectors
C10   Allocation in a set where a   that way is owned and not allowed. If no other way is
      way has a demand or prefetch  allowed, the request is served without allocation
      fill outstanding
C11   Allocation in a set where a   that way is owned and not allowed until the merged write
      way has a read-merge-write    is queued
      in progress
C12   Prefetch candidate with a     the candidate is dropped
      write to that sector in
      flight
C13   Clean or clean-invalidate     a write whose B came before the command is in far memory
      and host writes               at completion, and a later write may or may not be (8.3)
C14   Clean-invalidate and an       order is free. The access either hits before the walk
      access to a superblock in     reaches the superblock, or waits while it is cleaned and
      its scope                     then replays
C15   Clean or eviction of a        the walk waits for the owner, and an allocation does not
      superblock with a             choose the way (C11), so the merged data is written back
      read-merge-write in progress
C16   Way shrink and allocations    allocations in progress complete, and the walk then writes
      into the removed ways         back and invalidates those ways (8.5)
C17   Maintenance lookups and       maintenance takes at most one lookup slot in eight (8.4)
      waiting host requests
C18   Requests to one DRAM bank     row hits are served first, under the age cap (11.8)
C19   Refresh falling due during a  the refresh is postponed up to ref_postpone times, then
      long row-hit stream           forced. The row is closed, the bank refreshed, and the
                                    stream resumes (11.5)
C20   Read of a sector that other   requests to one sector are admitted in the order in which
      ports rewrite in a loop       they reached the router, whether or not they waited on a
                                    hazard entry, so the read completes within the bound of
                                    section 10
C21   Two DRAM commands to one      issued in the order in which the slice queued them
      column
C22   Port with 32 bursts of one    its AWREADY or ARREADY is low until one of them completes
      direction outstanding
C23   Host holding RREADY or        only that port's responses wait (3.5)
      BREADY low
C24   Far port holding a READY low  that slice's far requests wait, and when its far request
                                    queue is full the slice stops admitting requests. The
                                    other slice is not affected. A host port whose requests
                                    wait for the held slice stops sending to both slices
C25   Miss tracker, wait store or   the slice stops admitting new requests (only those of one
      queue places full (10.1)      channel when the places of that channel run out, though a
                                    port's later requests wait behind its head whatever their
                                    channel), and
                                    host lookups in flight that need an entry retry ahead of
                                    new input, in order per superblock. Maintenance lookups
                                    wait for a later turn (8.4). Waiting host requests keep
                                    their places, so the places run out before the wait
                                    store or the retry queue fills
C26   Requests to two sets that     each request waits on the line in arrival order and is
      share one tag-cache line      performed in the pass of its own set (5.9). The order
                                    between the two sets is free. After each install, every
                                    waiter of the installed set that was listed at the
                                    install is performed before the other set may start a
                                    fill. A request that arrives during the pass waits for
                                    a later pass of its own set
C27   Write to a set whose line is  the write waits on the line, whether its set is the old
      being filled                  set or the new one, and is performed in arrival order
                                    with the other waiters of its set. Its B waits for that
                                    lookup (3.4), and later requests to its sector wait
                                    behind it in the hazard table (C5)
C28   Maintenance lookup and a      the maintenance lookup waits on the line like a host
      line fill                     lookup. A walk lookup that misses its line fills it,
                                    and its install and replay take maintenance turns
                                    (8.4). Its order against host requests to the same
                                    superblock is free (C14)
C29   Line fill and a way power     a fill installs the entries of the ways read by lookups
      command                       at its install, and of the ways that a grow in progress
                                    adds. Entries of gated ways are not installed, and are
                                    written back as invalid entries (4.9). When a shrink or
                                    a grow completes, the removed or added ways are invalid
                                    in every set, whether its block is in the tag cache or
                                    in DRAM
C30   Lookup of a line that a       the lookup waits on the next-line entry and is performed
      next-line fetch is filling    after its install, as in C26
C31   Write-back of a tag block     the RD returns the written block (C21)
      and a later read of the same
      block
====  ============================  ==========================================================

The cases C26 to C31 arise only in a DRAM-tag build. Waiting on a tag-cache
line changes no outcome of the cases above, and the ordering rules of section
6.1 hold unchanged.

7. Errors
=========

Near data, tags and far-memory transfers are protected, and each error has a
defined response at the host port, a log entry and an interrupt.

7.1 Protection and poison
-------------------------

Each 64-bit word of near data carries 8 SECDED check bits, written with the
data and checked on each near read. Each tag entry carries 8 SECDED check
bits over its stored tag field, valid, present and dirty fields. In a
DRAM-tag build a tag block carries the near-data code on each of its words as
well (section 4.9). A correctable error is a
single-bit error, including one in a check bit, and an uncorrectable error is
a double-bit error.

Both codes are built in the same way. Data bit i has as its column the i-th
8-bit value of odd weight three or more, in order of weight and then of
value, so data bits 0 to 3 have the columns 0x07, 0x0B, 0x0D and 0x0E, and
data bit 56 has 0x1F. The column of check bit j is the single bit j, and
check bit j is written as the XOR of the data bits whose columns have bit j
set. A read forms the syndrome, the XOR of the stored check bits with the
check bits of the stored data. A zero syndrome is clean, a syndrome equal to
the column of one bit is a single-bit error in that bit and is corrected,
and any other syndrome is uncorrectable. The data bits of each code are
numbered as follows.

==========  =============  ===================================================
Code        Data bit       Content
==========  =============  ===================================================
near data   0 to 63        bit i of the word, data[64w+i] of a beat (11.2)
tag entry   0 to 31        dirty bit of sector i
tag entry   32 to 63       present bit of sector i - 32
tag entry   64             valid
tag entry   65 to          bit i - 65 of the stored tag field (4.6)
            64 + TAG_W
==========  =============  ===================================================

Poison marks data known to be bad. A near word is poisoned by writing its
correct check bits XOR 8'b0000_0011, which decodes as uncorrectable for any
data. In far memory, poison is carried per 256-bit beat in WUSER and RUSER,
and the far-memory counterpart must return the poison that it was written
with.

7.2 Error cases
---------------

The cases below list the response to each error. "Logged" means the first
error capture of section 13.8, and the interrupt bits are those of section 14.

====  ============================  ==========================================================
ID    Error                         Response
====  ============================  ==========================================================
E1    Correctable tag error         the lookup uses the corrected entry and is performed in
                                    the same pass. The corrected entry is written back unless
                                    the lookup writes another way of the set, in which case
                                    the next lookup of the set finds and counts the error
                                    again. The host sees no error. Counted in
                                    ERR_CNT_TAG_CE once per lookup that finds it, interrupt
                                    bit ce
E2    Uncorrectable tag error       the way with the error is invalidated without write-back,
                                    so its dirty data is lost, and the other ways of the set
                                    are untouched. The access whose lookup found it is not
                                    performed. A read gets SLVERR on the beats of that sector.
                                    A write sector is dropped, its hazard entry and write
                                    buffer slot are released, and the burst's B is SLVERR.
                                    If a fill or merge owns the way, it finishes, and its
                                    writes into the row are lost with the dirty data.
                                    Logged with slice, set and way. ERR_CNT_TAG_UE, tag_ue
E3    Correctable near-data error   the word is corrected for its user and left unchanged in
                                    DRAM. ERR_CNT_NEAR_CE once for each corrected word of each
                                    read, ce
E4    Uncorrectable near data on a  the beats of that sector get SLVERR, and the sector stays
      host read                     present and poisoned. Logged. ERR_CNT_NEAR_UE, near_ue
E5    Uncorrectable near data on    the write is performed and the host gets OKAY. A fully
      the read of a                 covered word is written with good check bits, a partly
      read-merge-write              covered word that read back uncorrectable is written
                                    poisoned, and untouched words are not written. Logged.
                                    ERR_CNT_NEAR_UE, near_ue
E6    Uncorrectable near data on    the sector is written to far memory with o_far_wuser high
      an eviction or clean read     on each beat that holds a bad word. Logged.
                                    ERR_CNT_NEAR_UE, near_ue
E7    Far read error or poison      a far read fails unless both beats are OKAY with RUSER
                                    low. The sector is not installed. The read that started
                                    the fetch, or a bypass read, gets SLVERR on its beats.
                                    Requests waiting on the superblock replay and fetch the
                                    sector again. A partial write
                                    waiting for it goes around to far memory with its strobes,
                                    and its B stays OKAY. A failed prefetch is dropped.
                                    Logged. ERR_CNT_FAR_RD, far_rd_err
E8    Far write error               BRESP other than OKAY. Nothing is retried, and the host
                                    has already had its B. Logged with the burst address.
                                    ERR_CNT_FAR_WR, far_wr_err
E9    Uncorrectable word in a       the block is installed. Every entry with a bit in that
      fetched tag block             word is installed as an entry with an uncorrectable
                                    error, and the first lookup that reads it handles it as
                                    E2, with the same count, log and interrupt. Pseudo-LRU
                                    bits in that word are installed as zero. The replays of
                                    the pass are performed on the line even if no entry
                                    checks clean. The word is not counted as a near-data
                                    error
E10   Correctable word in a         the word is corrected, and the line is installed dirty so
      fetched tag block             that the corrected block reaches DRAM when the line is
                                    replaced. The host sees no error. ERR_CNT_NEAR_CE, ce
E11   Entry error in a dirty line   the line is written back with the line tag that the
      at its write-back             line state keeps. A correctable entry is written
                                    corrected, ERR_CNT_TAG_CE, ce. An uncorrectable entry is
                                    handled as E2: it is written as an invalid entry, so its
                                    dirty data is lost. Logged with slice, set and way and
                                    address zero. ERR_CNT_TAG_UE, tag_ue
E12   Line tag of a dirty line      line lost. The line is dropped without a write-back, and
      unknown at its write-back     its home keeps an older block, so later lookups of its
      (parity error in the line     set may return stale data with OKAY. The error is fatal,
      state and every entry
      uncorrectable)
                                    and the cache must be reset before its data is trusted
                                    again. Logged as kind 6 with slice and line index.
                                    ERR_CNT_TAG_UE once, interrupt bit 7 line_lost
====  ============================  ==========================================================

The cases E9 to E12 arise only in a DRAM-tag build. The line state keeps the
line tag of each line with a parity bit, and the copies in the entries stand
in for it only when its parity fails, so a dirty line is never dropped while
its line tag is known, because its home block would then bring back
superblocks that the line has replaced. Every entry in E12 means every entry
of a way read by lookups. A double error in an entry is handled as E2 only by
a lookup of the set that the line holds. A lookup of another set that shares
the line fills the line as usual, and the entry is written back as an invalid
entry (E11). A clean line is dropped
without being read, so an error that arose in its RAM entries is not
reported, and its home still holds the block as it was installed.

A maintenance walk that finds an uncorrectable tag error handles the way as
above and continues. A near word written with good check bits stops being
poisoned.

7.3 Unusual AXI requests
------------------------

The host ports accept any value on the address channels and do not hang on
one. The table gives the outcome of requests that are unusual or outside the
AXI4 rules.

====  ============================  ==========================================================
ID    Request                       Outcome
====  ============================  ==========================================================
X1    Any AxCACHE value             accepted, and only the allocation hint bit is used
X2    AxLOCK = 1                    performed as a normal access and answered OKAY
X3    FIXED burst longer than 16    performed like a shorter FIXED burst, as one sector
      beats                         request (3.2)
X4    WRAP burst of a length other  performed as INCR
      than 2, 4, 8 or 16
X5    WRAP start not aligned to     the first beat is handled as an unaligned beat, and the
      the transfer size             later beats are aligned and wrap as usual
X6    AxSIZE above 5                treated as 5
X7    AxBURST = 3 (reserved)        performed as INCR
X8    Narrow or unaligned transfer  AXI address rules, and a write changes the bytes of the
                                    active lanes whose WSTRB bit is set
X9    WSTRB bits outside the        ignored, and those bytes are not written
      active byte lanes
X10   WSTRB all zero                the beat writes nothing. A sector request with no strobe
                                    set completes without a lookup
X11   WLAST on the wrong beat       ignored, and the port counts AWLEN + 1 beats
X12   INCR burst crossing a 4 KiB   the manager's fault. Addresses stay in the 4 KiB page of
      boundary                      the start address, and the beats past the boundary access
                                    the start of that page
====  ============================  ==========================================================

8. Maintenance and way power
============================

Maintenance commands write dirty data back to far memory while traffic
continues, and way power commands shrink or grow the cache. One command of
either kind runs at a time. The registers are described in sections 13.6 and
13.7.

8.1 Clean and clean-invalidate
------------------------------

A clean writes back the dirty sectors of each superblock in its scope and
leaves them present and clean. A clean-invalidate also invalidates each
superblock in its scope. There is no invalidate without a clean, because
software never sees the cache. A superblock being cleaned is owned by the miss
tracker like any other, so requests to it wait and then replay. Its dirty
sectors are read and written to far memory as for an eviction (5.5).

8.2 Scope
---------

A whole-cache command walks all sets and all ways read by lookups in both
slices. A range command looks up each superblock from MAINT_START to
MAINT_END, both included, in the slice that holds it, and cleans it if it is resident.
A range command takes one lookup per superblock, so a large range takes longer
than a whole-cache walk of the same slices, and software should prefer the
whole-cache form for ranges larger than the cache. The order of the walk is
free.

In a DRAM-tag build a whole-cache walk covers all NUM_SETS sets of each
slice, whether their blocks are in the tag cache or in DRAM. A walk or range
lookup whose set is not in its line fills the line as a host lookup does
(section 5.9), and waits on the line like one. Line fills of maintenance
lookups are counted in SL_LINE_MISS. Way 3 of a reserved set is not walked.

8.3 Completion
--------------

When a command is accepted, the slices record which of their hazard-table
entries are occupied. The walk starts only when each of those entries has been
released. The command completes when the walk has covered its scope and far
memory has acknowledged the following writes:

- the write-backs and write-arounds that were queued or outstanding at the
  command,
- the write-backs of every eviction in progress at the command or started
  while the walk runs, since the walk no longer finds an evicted superblock
  in the tags, and
- the write-backs started by the walk.

At completion MAINT_STATUS.busy clears, MAINT_STATUS.done sets and
IRQ_STATUS.maint_done sets. The command then guarantees that every write
whose B was sent before the command was accepted is in far memory. Writes
accepted later may or may not be, and a sector written while the walk runs
may still be dirty at completion.

8.4 Share of lookup slots
-------------------------

Maintenance lookups use the tag pipeline of the slice. Each slice gives
maintenance one turn in every eight cycles, and a turn is one lookup slot.
While a new host request or a replay is waiting for a lookup slot,
maintenance takes only its turns. When no host request waits, maintenance may
use all slots, and a slot that it takes this way stands for the turn of its
eight-cycle period. The initialization writes of a way grow follow the same
rules.

A turn that falls due while the slot goes to a replay, a retry or a stall is
kept and served in the next slot that none of them takes. While maintenance
has a lookup to issue, a kept turn closes the slice to new host requests from
the second cycle of the offer on. Up to two turns are kept. While two are
kept and neither can be served, the eight-cycle count stops, so every turn
that falls due is served. No turn falls due while maintenance has no lookup
to issue, and a kept turn then leaves the slice open. Kept turns are not
dropped when a command ends, and the first lookups of the next command serve
them. Maintenance therefore takes at most ceil(n / 8) + 2 turns in any n
consecutive cycles while host requests wait. A maintenance lookup that is
short of a tracker entry, a wait node, an eviction credit or a line entry is
kept by its slice and issued again in a later turn, so it takes no slot
outside the turns, and host requests are admitted while it waits. Its turns
are taken even while host lookups wait to be issued again, and the next unit
of each resource that it needs is kept for it when the slice gets it back.
It therefore passes in the first turn after those units have returned. A
maintenance lookup replayed from a wait list that is short of a resource
stays first in its list and waits in the same way.

Each entry of the tag update buffer that a maintenance lookup opens must later
be written to the tag RAM, and maintenance pays for that write with a turn
left without a lookup, in which the oldest entry of the buffer is written. A
maintenance lookup whose change merges into an entry already open, whether a
host lookup or an earlier maintenance lookup opened it, owes no write. A
write counts as paid only if the oldest entry leaves the buffer. When a host
lookup changes that entry in the same cycle, the entry stays, and a later
turn is left empty again. Writes in other cycles are not counted as paid,
but the number of writes owed never exceeds the number of entries held, so an
entry written in a cycle that no lookup wanted is not owed again. While host
requests wait, maintenance and the tag RAM writes that it owes therefore take
only its turns. A walk in which every lookup opens an entry of its own then
issues one lookup in 16 cycles, as long as no replay, retry or stall holds a
turn back and no host lookup changes the oldest entry as it is written. Where
maintenance changes merge into open entries, the walk issues more lookups in
its turns, up to one in eight cycles.

In a DRAM-tag build the read slot, the install and the replays of a line
fill whose first waiter is a maintenance lookup are served only in
maintenance turns, as owed drains are, so maintenance and its fills keep to
one lookup slot in eight while host requests wait. The read slots and
installs of fills started by host lookups and next-line fetches take ordinary
lookup slots, and T_SLOT counts them (section 10.6).

8.5 Way power
-------------

The cache can be shrunk from four ways to two or one, and grown back, while
traffic continues. The enabled ways are always the lowest ones, and after
reset all four are enabled.

A shrink first removes the ways above the target from allocation, so no
allocation starts in them after the command is accepted. Allocations already
in progress in those ways complete. The slices then walk all sets and
clean-invalidate the removed ways, waiting for any owner of a superblock in
them. When far memory has acknowledged the walk's write-backs, lookups stop
reading the removed ways, WAY_PWR_STATUS.ways takes the target value, busy
clears and IRQ_STATUS.pwr_done sets. Until then, lookups keep reading the
removed ways and hits in them are served.

A grow writes invalid entries with good check bits into all sets of the added
ways, one lookup for each set and added way, which takes the number of added
ways times NUM_SETS lookup slots per slice under the share of section 8.4. Lookups and allocations then use the added ways, and the status
is updated as for a shrink.

In a DRAM-tag build a shrink invalidates the removed ways of every set in the
stack, and a grow initializes the added ways of every set, so both walk all
NUM_SETS sets and fill lines as in section 8.2. A grow therefore takes the
number of added ways times NUM_SETS lookup slots per slice, plus the installs
of its line fills. The entries of gated ways in a fetched block are not
installed, and a write-back writes them as invalid entries (section 4.9). The
ways that a grow in progress adds are installed from the block, so their
initialization survives the replacement of the line.

A gated way is never read or written by lookups, maintenance or error
injection, and its entries are not kept. A shrink from four ways to one, or a
grow from one to four, is a single command.

8.6 No allowed way
------------------

The allowed ways of an allocation are defined in section 5.3. When none is
left, because the partition's way mask is zero, the mask names only removed
ways, the mask names only way 3 and the set is reserved (section 5.10), or
all allowed ways are owned, the request is served as not allocated.
A read bypasses the cache and a write goes around it. Hits are not affected,
so a request of any partition hits in any way that is read by lookups.

9. Reset and initialization
===========================

There is one clock domain and one reset. i_rst_n resets the block, its four
host interfaces, its two far-memory interfaces and its APB interface together,
and the counterparts on these interfaces must be reset with it. The channels
reset the DRAM stack. A reset of the block therefore has no partial form, and
any reset discards the cache contents.

9.1 During reset
----------------

From the first rising edge at which i_rst_n is sampled low until it is
sampled high again, the outputs below hold the values shown. Outputs not
listed are undefined during reset.

==============================================  ======  =====================
Outputs                                         Value   Note
==============================================  ======  =====================
o_host_awready, o_host_wready, o_host_arready   0       no host transfer
o_host_bvalid, o_host_rvalid                    0       no response
o_far_awvalid, o_far_wvalid, o_far_arvalid      0       no far request
o_far_bready, o_far_rready                      0       no far response taken
o_apb_pready                                    0       APB not answered
o_irq                                           0
o_dram_rst_n                                    0       DRAM held in reset
o_dram_cmd                                      NOP
o_dram_wvalid                                   0
==============================================  ======  =====================

Transactions outstanding when the reset is asserted are abandoned without
responses. Dirty data that was not yet in far memory is lost, so software that
needs it runs a whole-cache clean before the reset.

9.2 After reset
---------------

Cycle 0 below is the first cycle after the last rising edge at which i_rst_n
was sampled low. The block comes up in the following order.

=======================  ====================================================
From                     Behaviour
=======================  ====================================================
cycle 0                  the APB answers, and registers hold their reset
                         values, counters included
cycle 0                  the slices initialize. They write invalid entries
                         with good check bits into all sets and clear the
                         pseudo-LRU state and the touch table.
                         MAINT_STATUS.init is 1, the host ports accept no
                         transfer, and maintenance and way power commands
                         are rejected
cycle 1                  o_dram_rst_n rises. The channels then issue only
                         NOP for t_init cycles (the reset value of T_INIT)
                         before their first other command. Host requests
                         that reach a channel before then wait
after t_init             in a DRAM-tag build, each channel writes an invalid
                         block (section 4.9) into every home it holds, one
                         tag row at a time with an ACT and 32 WR, all four
                         channels at once. The slices clear the line state
                         of the tag cache instead of writing all sets
at most cycle            initialization is done. MAINT_STATUS.init clears,
NUM_SETS + 16, or T_TI   and the host ports accept transfers
in a DRAM-tag build
=======================  ====================================================

The host ports may accept a transfer one cycle before a read of MAINT_STATUS
returns init 0.

In a DRAM-tag build the writing of the homes sets the time of the
initialization. Each channel holds R = 2^(S-6) tag rows, and the rows of one
row number lie in 16 different banks (section 4.8), so each row is opened in
another bank while the WRs of the row before it are still issued. The data
bus then carries one row per 32 x t_ccd cycles. A refresh tick can delay the
ACT of the next row by at most t_rfcpb + t_rcd, when the per-bank refresh of
that bank falls just ahead of it. With the reset values of the timings, the
initialization ends within T_TI cycles, defined below. E_TI is the estimate,
from the rise of o_dram_rst_n and t_init to the precharge after the last WR,
and T_TI adds a margin of 15% to it.

=====  ==================================================================
Term   Formula
=====  ==================================================================
E_TI   1 + t_init + t_rcd + t_wl + 2 + t_wr + t_rp
       + ceil(32 x t_ccd x R x t_refi / (t_refi - t_rfcpb - t_rcd))
T_TI   ceil(1.15 x E_TI)
=====  ==================================================================

The figures of the DRAM-tag builds are listed below. The clearing of the
line state, the pseudo-LRU array and the touch table ends earlier, and the
default build keeps its bound of NUM_SETS + 16 cycles.

===============  =====  ===========  ===========  ===================
Build            R      Data bus     E_TI         T_TI
===============  =====  ===========  ===========  ===================
4 GiB            4096   262,144      274,592      315,781
small tag cache  64     4,096        4,381        5,039
===============  =====  ===========  ===========  ===================

Host managers may assert AWVALID, WVALID or ARVALID from cycle 0, and those
requests are accepted once initialization is done. The DRAM initialization
uses the reset values of the timing registers. Software should write other
timings only while the cache is idle (section 13).

10. Completion bound
====================

A host transaction completes within a bound that follows from the queue
sizes, the register settings and the far-memory latency. The watchdog of
the testbench uses it. The bound of sections 10.2 and 10.3 is conservative,
because it adds worst cases of several stages that cannot all occur together.
Section 10.4 gives a tighter bound, which every transaction must meet.

10.1 Assumptions
----------------

The bound holds under the assumptions below.

- Host managers hold i_host_rready and i_host_bready high. Each cycle in
  which they are low may add one cycle to the bound of that port's
  transactions.
- The far-memory counterpart holds its ready signals high, and returns the
  last R beat of each read within L_far cycles of its AR handshake, and the B
  of each write within L_far cycles of its last W beat.
- The registers keep their values while the transaction is outstanding.
  Maintenance and way power commands may run.
- The transaction is accepted after initialization, and t_init has passed.

The bound uses the following upper limits of the queues of the design. A design
with smaller queues meets the same bound. Q_CH and Q_F are limits of the bound,
not the 16 admission places of each channel and slice given below.

======  =====  ==============================================================
Symbol  Value  Queue
======  =====  ==============================================================
Q_PQ    4      sector requests per host port waiting for one slice
W_S     128    requests in the wait lists of one slice
R_Q     64     lookups in the retry queue of one slice
M       64     miss tracker entries per slice
Q_CH    64     requests queued in one channel
Q_F     64     far request queue places per slice
F_R     64     far reads outstanding per slice
F_W     32     far write bursts outstanding per slice
E       32     sectors in the eviction buffer of one slice
RB      128    sectors in the read return buffer of one port
L_E     4      line entries of one slice, DRAM-tag builds only (part of M)
======  =====  ==============================================================

A slice admits a host request only against a place in the queue of its
channel and a place in the slice's far request queue, and the design has 16
places in each of these queues. The request holds both places until its final
lookup, including any wait in a wait list or in the retry queue, so that its
replay or retry never waits for an output. The final lookup returns the places
that it does not use, and a used place is returned when its command leaves the
queue. A slice therefore holds at most 16 admitted host requests that are not
yet performed, and at most 16 of one channel, fewer by the places that queued
commands still hold. A request that finds no place waits at the head of its
port queue, and so do the requests of that port behind it, whatever their
channel and superblock. Host requests alone therefore never fill the wait
store or the retry queue.

A slice also stops admitting new requests while fewer than 10 of its tracker
entries for data misses (all M, or M - L_E in a DRAM-tag build) or fewer than
6 of its wait nodes are free. The lookups already admitted may take the rest.

The figures of sections 10.2 to 10.5 are those of a build with tags in SRAM.
Section 10.6 gives the terms that a DRAM-tag build adds.

10.2 Stage bounds
-----------------

The terms below bound each stage. Timings and register fields are written by
their field names, and P is min(ref_postpone, 8). After ref_postpone is
lowered, P is P_old of section 11.5 for the requests that arrive before the
first tick that leaves every debt within the new P + 1.

========  ================================================================  =========
Term      Formula                                                           Default
========  ================================================================  =========
C_ACT     max(t_rc, t_ras + t_rp, max(t_rcd, 3)                             26
          + max(t_wl + 2 + t_wr, t_rtp) + t_rp)
C_CMD     C_ACT + max(t_rtw, t_wl + 2 + t_wtr)                              35
T_REF     max(t_rfcab, 2 x 16 + C_ACT + max(t_rcd, 3) + t_rfcpb             160
          + t_rrd)
T_CH      ceil((age_cap + Q_CH x C_CMD + t_cke + t_xs) x t_refi             4377
          / (t_refi - T_REF)) + (P + 1) x T_REF
T_RO      ceil(32 x M / F_W) x (L_far + 8) + T_CH + 64                      17753
T_FR      T_RO + ceil((Q_F + 1) / F_R) x (L_far + 2)                        18157
T_FW      T_FR + ceil((Q_F + E) / F_W) x (L_far + 8) + 12                   18793
T_OWN     T_RO + T_FW                                                       36546
T_SLOT    ceil(8 x (2 x (W_S + R_Q + 4) + 3 x R_Q + M + 19) / 7)            763
T_REL     4 + 2 x T_OWN + T_FR + T_CH                                       95630
T_ADM     Q_PQ x T_SLOT + T_REL                                             98682
========  ================================================================  =========

The terms are derived as follows.

- C_CMD is the longest time one channel request can take when requests are
  served oldest first and each one conflicts with the open row. C_ACT covers
  the activate, the column command, its recovery and the precharge, and
  C_CMD adds one bus turnaround. The channel sees its own activate in the
  queue's row-hit flags a cycle after it is issued, or two cycles after for
  an activate sent from the empty-queue path, so the first column command to
  the new row can come up to three cycles after the activate even where
  t_rcd is shorter.
- T_REF bounds the time that the refresh of one tick takes from a queued
  request. REFAB is issued only with the queue empty, so a queued request
  meets at most the end of one REFAB. A tick that forces per-bank refreshes
  sends up to 16 PRE and 16 REFPB ahead of the request's activate and
  precharge, and holds every activate for t_rrd after the last REFPB. It may
  also close the request's own row. The bank then waits for its precharge
  and t_rp (within C_ACT), is refreshed and held for t_rfcpb, and opens the
  row again in max(t_rcd, 3). At small timings T_REF exceeds t_rfcab.
- T_CH bounds the time from a request entering its channel queue to the issue
  of its column command. The request waits at most age_cap cycles before it
  is served oldest first, behind at most Q_CH - 1 older requests, and may
  first need a self-refresh exit. Refresh takes at most T_REF of every
  t_refi cycles, plus a burst of P + 1 postponed refreshes. The bound is
  defined only where t_refi exceeds T_REF.
- T_RO bounds the read-out of the dirty sectors of a victim. At most M victims are
  ahead in the eviction engine, each with up to 32 dirty sectors that drain
  through F_W far writes of one sector in the worst case.
- T_FR bounds a far read from entering the far request queue to its last
  beat. The read may wait for a fill buffer slot held by a fill that waits for
  a victim read-out, and then for Q_F earlier reads.
- T_FW bounds a far write to its B. It may wait 12 cycles to gather a burst,
  may be held behind an earlier far read of the same sector, and waits for
  Q_F + E earlier write sectors.
- T_OWN bounds a wait for the owner of a superblock. The longest owner is a
  victim, which is released when its write-backs are acknowledged.
- T_SLOT bounds the wait for a lookup slot at the head of a port queue. Up to
  R_Q retries, W_S replays and four requests from the router (the one already
  taken from the port queues and the heads of the other three ports) go first,
  each waiting request and parked lookup counted once. W_S and R_Q are counted
  in full, although the queue places of section 10.1 keep host requests below
  them. Every lookup costs its slot and at most one cycle in which the slot is
  closed for the tag update buffer or the filter update queue: a drain of the
  buffer entry that it opens, a drain kept by its merge into the oldest entry,
  or the write of its filter update. The drain forced when the oldest entry
  has waited 63 cycles is one of these. Retries are re-issued one at a time,
  and a retry is known to pass only in S3, so retries come four cycles apart
  and each adds three cycles, in which neither new requests nor maintenance
  are served. A replay run holds the slot for one replay per cycle, one run
  for each of at most M tracker entries, and the cycle after a run is closed
  to new requests. The request's own slot, the entries and filter updates held
  or in flight when it reaches the head (at most 15 cycles), and the two kept
  maintenance turns with rounding add 19. Besides those two, maintenance and
  its owed drains take at most one cycle in eight of the wait (section 8.4),
  so under lookups that each need a drain, host lookups get seven slots in 16
  cycles. Retries are host lookups only, because maintenance keeps a lookup
  that is short of a resource for a later turn. T_SLOT does not count a retry
  re-issued while it waits for a resource, a replay cancelled behind another
  and replayed again, a fix-up lookup after a far-memory error, or the second
  cycle of a bypass that also writes back a corrected tag entry. A retry that
  waits for a resource can also lose one unit of it to each maintenance turn
  (section 8.4).
- T_REL bounds the release of an admitted write. The longest case is a
  partial write of an absent sector that waits for two owners, a far fetch and
  its WR.
- T_ADM bounds the admission of a request at the head of its port queue. It
  covers the Q_PQ requests ahead in that queue and the wait for its two queue
  places (section 10.1), a hazard entry and a write buffer slot, all of which
  are returned within T_REL of being taken, waits for owners included.

10.3 Transaction bound
----------------------

With h the number of writes to the same sector that are admitted to the slice
ahead of a sector request, at most 4 x Q_PQ = 16, a sector request completes
within T_S cycles of entering its port queue, with T_S as given below.

=========  ==============================================================  =========
Term       Formula                                                         Default
=========  ==============================================================  =========
T_0        T_ADM + 4 + 2 x T_OWN + T_FR + 2 x T_CH + t_rl + 12             198709
T_H        T_ADM + T_REL                                                   194312
T_S        T_0 + h x T_H                                                   3307701
=========  ==============================================================  =========

The default of T_S is for h = 16. T_0 covers admission, the lookup pipeline,
two owner waits, a far fetch, two channel commands, the DRAM read latency and
the return path. Each write to the same sector ahead adds one admission
and one release.

A read burst of n sectors, accepted when K earlier read sectors of the same
port are not yet returned, returns its last R beat within
ceil((K + n) / RB) x (T_S + 2 x RB) cycles of its AR handshake. A write burst
gets its B within h x T_H + T_ADM + 4 + 2 x T_OWN + 32 cycles of the W beat
that completes its last sector.

With the default registers, L_far = 200 and ready counterparts, the bounds
are as follows. A one-sector read on an otherwise idle port completes within
3,307,957 cycles, and within 198,965 cycles when no write to its sector is
ahead of it. A full port (K + n = 4096 sectors) has a bound of 105,854,624
cycles for its last burst. A write burst gets its B within 3,280,802 cycles
of its last W beat.

10.4 Joint bound
----------------

The bound of section 10.3 counts the far write backlog of a slice several
times within one wait. T_OWN holds T_RO twice, once directly and once through
T_FW and T_FR, although one backlog cannot drain twice before the same
acknowledge. It also counts h = 16 writes ahead whatever the traffic. The
joint bound drains the backlog once per wait and counts only the writes that
can be ahead of the request.

All far write work that a slice can hold at one time is at most 32 sectors
for each of its M tracker entries (victims and cleans), Q_F queued requests
and E buffered sectors. The eviction engine reads victims in order and the
far manager sends write sectors in order (section 5.5 and T_FW of 10.2), so
this backlog drains within D_W, at one sector per burst in the worst case.
A victim read-out waits for eviction buffer space, which frees at the same
rate, so the read-out and the write-backs of one owner share one D_W. The
terms are listed below, with the defaults for the default registers and
L_far = 200.

=========  ===============================================================  =========
Term       Formula                                                          Default
=========  ===============================================================  =========
D_W        ceil((32 x M + Q_F + E) / F_W) x (L_far + 8)                     13936
D_R        ceil((Q_F + 1) / F_R) x (L_far + 2)                              404
T_OWN*     T_CH + D_W + 12                                                  18325
T_FR*      D_W + T_CH + D_R                                                 18717
T_REL*     4 + 2 x T_OWN* + T_FR* + T_CH                                    59748
T_ADM*     Q_PQ x T_SLOT + T_REL*                                           62800
T_0*       T_ADM* + 4 + 2 x T_OWN* + T_FR* + 2 x T_CH + t_rl + 12           126945
T_H*       T_ADM* + T_REL*                                                  122548
=========  ===============================================================  =========

T_OWN* is an owner released when its write-backs are acknowledged: its
read-out behind the channel, then its write-backs behind the backlog, and
the 12 cycles a write-around may wait to gather a burst. T_FR* is a far read
that waits for a fill slot held by a fill whose victim is being read out, then
for Q_F earlier reads. T_REL*, T_ADM*, T_0* and T_H* keep the structure of
section 10.2 and 10.3 with these terms.

The number of writes ahead, h, is counted per request. For a sector request
it is the number of writes to the same sector whose AW handshake came before
the request's own address handshake and whose B had not been given by then,
plus the writes to that sector whose AW handshake comes later while the
request is open, at most 16. A burst takes the largest h of its sectors. With
K and n as in section 10.3 the bounds are:

- A read burst returns its last R beat within
  ceil((K + n) / RB) x (T_0* + h x T_H* + 2 x RB) cycles of its AR handshake.
- A write burst gets its B within h x T_H* + T_ADM* + 4 + 2 x T_OWN* + 32
  cycles of the W beat that completes its last sector.

With the default registers, L_far = 200 and ready counterparts, a one-sector
read with no write ahead completes within 127,201 cycles and one with 16
writes ahead within 2,087,969 cycles. A write burst with no write ahead gets
its B within 99,486 cycles of its last W beat.

A request to one DRAM bank behind a stream of row hits from other ports is
bounded by T_CH once it has reached its channel. The request waits at most
age_cap cycles and is then served oldest first. The default of T_CH (4,377
cycles) includes Q_CH conflicting commands and P + 1 forced refreshes.

10.5 Channel requests and read hits
-----------------------------------

T_CH applies to every channel request, as seen at the request interface of
its channel scheduler (architecture, section 3), which carries the direction,
bank, row and column of each request. A probe of that interface may rely on
the rules below and on nothing else.

- A request enters its channel queue at the clock edge at which the
  scheduler's request valid and ready are both high. Any earlier wait in the
  slice's output queue to the scheduler is not seen there, and T_HIT below
  covers it for read hits.
- The column command of a request is the RD (read) or WR (write) on
  o_dram_cmd of its channel with its bank and column, while the row of the
  last ACT to that bank is its row.
- Requests with the same direction, bank, row and column get their column
  commands in the order in which they entered (section 11.8). The oldest
  waiting request therefore owns each such command, and every RD and WR is
  the column command of exactly one request.
- A column command comes within T_CH of its request's entry. Each read beat
  that the slice refuses after the entry (beat valid with ready low) may add
  one cycle, as the host's RREADY does in section 10.1, and so may each read
  beat still owed to the slice at the entry. A request that enters before
  the DRAM initialization ends (section 11.7) may wait t_init + 2 cycles
  more. Where the registers change while a request waits, the larger T_CH
  applies.

A read burst that waits on no owner or far transfer has a much smaller
bound than that of section 10.4. The conditions below must hold from the AR
handshake of the burst to its last R beat.

- Every sector of the burst is present, in a superblock that was resident
  before the AR handshake and stays resident.
- No host write to a slice that the burst reads, and no write of its own
  port, is outstanding.
- Each slice that the burst reads has no far transfer, maintenance command
  or way power command outstanding, and none of its requests waits for a far
  transfer.
- Every earlier read of the port that is open at the AR handshake either
  meets the same conditions or completes after the burst.

The burst then returns its last R beat within
ceil((K + n) / RB) x (T_HIT + 2 x RB) cycles of its AR handshake, with K and
n as in section 10.3 and T_HIT as given below. Each cycle in which the host
holds i_host_rready low may add one cycle (section 10.1).

=========  ==============================================================  =========
Term       Formula                                                         Default
=========  ==============================================================  =========
T_HIT      Q_PQ x T_SLOT + 3 x T_CH + t_rl + 20                            16211
=========  ==============================================================  =========

T_HIT covers the Q_PQ lookup slots of the port queue, a hazard on a write to
one of the sectors whose B came before the AR handshake and whose WR is
still queued, the wait for a channel credit, which under these conditions
returns within T_CH + 4 cycles of being taken (the far credit is then never
short), the lookup, the read's own T_CH, the DRAM read latency
and the return path. With no far transfer and no host write in the slice, its
far request queue, miss tracker and wait store do not fill (C24 and C25 of
section 6.2), so no retry or replay holds the read back. A read hit in a
slice with far traffic can wait for any of these, and for earlier reads of
its port that miss, so only the bound of section 10.4 applies to it. With the
default registers a burst with K + n at most 128 returns within 16,467
cycles. In a DRAM-tag build the bound also needs the line of every set that
the burst reads to hold that set from before the AR handshake, with its next
bit clear, and no line fill in progress in the slices that the burst reads.
No read slot or install then takes a lookup slot, and T_HIT is unchanged. The
next bit must be clear because the first host use of a line with the bit set
starts a next-line fill (section 5.11).

10.6 Line-fill wait
-------------------

In a DRAM-tag build a lookup can wait on a tag-cache line once per request,
because the replays and fix-ups that follow are performed on the line
(section 5.9). The read slots and installs of host line fills also take
lookup slots.

T_SLOT of section 10.2 counts I_H read slots and installs besides the lookups
listed there. Each of them takes one slot and closes no other, because it
opens no update-buffer entry and sends no filter update. A host fill takes at
most two of them, the read slot of a dirty line and the install. The host
fills that can take slots while a request waits at the head of its port queue
are counted below.

- Every install of a fill with a host waiter is followed by the replay of at
  least one waiter of the installed set, which is a waiting request (W_S) or
  one of the four router requests. There are at most W_S + 4 such fills.
- A next-line fill has no waiter at its install. It is started by a host
  lookup that takes a line entry or by the first host lookup of a superblock
  that finds its line with the next bit set (section 5.11). A lookup does at
  most one of the two, so each of the W_S + R_Q + 4 lookups that T_SLOT
  counts starts at most one next-line fill.
- Up to L_E fills may already be in progress when the request reaches the
  head of its port queue.

The read slots, installs and replays of fills whose first waiter is a
maintenance lookup take maintenance turns (section 8.4), which T_SLOT already
counts, so I_H leaves them out.

A line fill first waits for the owners of its old set. These owners and the
ones that their waiters create serve requests that are already in the slice
and that never wait on a line, so each of those requests completes within
the bound of section 10.4 with h = 16, and its last owner is released within
T_OWN* after. The read slot of a dirty line and the install each wait at most
T_SLOT for a lookup slot, and so does the pass of replays that follows. The
write-back WR and the block RD each pass one channel within T_CH. K_F is the
sum of the fixed cycles of a fill's own pipeline, which are listed below
(architecture, section 4.7). They do not depend on the register values.

==================================================  ======
Step                                                Cycles
==================================================  ======
end of the wait to the read-slot request            2
read slot to the WR request at the scheduler        7
WR request to the RD request at the scheduler       1
first beat of the RD to the install request         5
install to the first replay request                 6
==================================================  ======

The RD is requested one cycle after the WR and does not wait for the WR's
column command, so counting T_CH for each of them is conservative. A lookup
waits for at most one fill for each set of the batches ahead of it in its
line's list and one for its own set, at most W_S fills in all. This also
holds for a lookup that arrives during a pass of its own set. It is not part
of that pass, and the waiters of other sets put back in the pass stay ahead
of it, so it can wait for the fill of each of their sets before its own set
is filled again.

The terms are listed below, with the defaults of the 4 GiB build for the
default registers and L_far = 200. The terms of section 10.4 are taken with
the T_SLOT of this section, which gives T_OWN* = 18,325, T_FR* = 18,717,
T_REL* = 59,748, T_ADM* = 65,836, T_0* = 129,981 and T_H* = 125,584.

=========  ===============================================================  ===========
Term       Formula                                                          4 GiB build
=========  ===============================================================  ===========
I_H        2 x (2 x W_S + R_Q + 8 + L_E)                                    664
T_SLOT     ceil(8 x (2 x (W_S + R_Q + 4) + 3 x R_Q + M + 19 + I_H) / 7)     1,522
K_F        2 + 7 + 1 + 5 + 6                                                21
T_OLD      T_0* + 16 x T_H* + T_OWN*                                        2,157,650
T_FILL     T_OLD + 3 x T_SLOT + 2 x T_CH + t_rl + K_F                       2,170,999
T_LINE     W_S x T_FILL                                                     277,887,872
T_REL^     T_REL* + T_LINE                                                  277,947,620
T_ADM^     Q_PQ x T_SLOT + T_REL^                                           277,953,708
T_0^       T_ADM^ + T_LINE + 4 + 2 x T_OWN* + T_FR* + 2 x T_CH + t_rl + 12  555,905,725
T_H^       T_ADM^ + T_REL^                                                  555,901,328
=========  ===============================================================  ===========

I_H holds two slots for each of the W_S + 4 fills with a waiter, the
W_S + R_Q + 4 next-line fills and the L_E fills in progress. T_REL^ adds one
line wait to the release of an admitted write, which may wait on its line
while it holds a hazard entry and a write-buffer slot. T_ADM^, T_0^ and T_H^
keep the structure of section 10.4 with T_REL^ and one line wait of the
request itself. The bounds of section 10.4 hold in a DRAM-tag build with
T_0^, T_H^ and T_ADM^ in place of T_0*, T_H* and T_ADM*. With the default
registers, L_far = 200 and ready counterparts, a one-sector read in the 4 GiB
build completes within 555,905,981 cycles with no write ahead, and within
9,450,327,229 cycles with 16 writes ahead. A write burst with no write ahead
gets its B within 277,990,394 cycles of its last W beat.

These bounds are far above what a fill costs in practice. A fill whose old
set has no owner and whose line is clean takes one block RD and one install,
and the latency target of section 15 bounds it for an unloaded read.

11. Stacked-DRAM channel interface
==================================

Each channel drives one stacked-DRAM channel of 16 banks through a command
and data interface. All signals are sampled at the rising edge of i_clk, and
one command is issued per cycle. The DRAM model of the testbench checks the
rules of this section and fails on any violation.

11.1 Commands
-------------

The command codes on o_dram_cmd are listed below. Fields that a command does
not use are don't-care.

=====  =====  ==========  =================================
Code   Name   Fields      Action
=====  =====  ==========  =================================
0      NOP    none        no operation
1      ACT    bank, row   open a row in a precharged bank
2      RD     bank, col   read one sector from the open row
3      WR     bank, col   write one sector to the open row
4      PRE    bank        precharge one bank
5      PREA   none        precharge all banks
6      REFAB  none        refresh all banks
7      REFPB  bank        refresh one bank
8      PDE    none        enter power-down
9      PDX    none        exit power-down
10     SRE    none        enter self-refresh
11     SRX    none        exit self-refresh
12-15  none   none        reserved, illegal
=====  =====  ==========  =================================

11.2 Data transfer
------------------

A RD or WR moves one sector as two beats of 256 bits. Word w of a beat
(w = 0 to 3) is data[64w+63:64w] with its check bits at check[8w+7:8w].
Beat 0 holds the lower 32 bytes of the sector.

For a WR sampled at edge t, o_dram_wvalid is high at edges t + t_wl (beat 0)
and t + t_wl + 1 (beat 1), and low at all other edges. When
o_dram_wmask[w] is 1, word w of that beat is not written and keeps its old
value and check bits. For a RD sampled at edge t, i_dram_rvalid is high at
edges t + t_rl (beat 0) and t + t_rl + 1 (beat 1). The DRAM stores the check
bits as written and computes nothing.

11.3 Timings
------------

Each timing is a register field, in cycles, shared by the four channels. The
defaults are the reset values and match the DRAM model's default timings. The
register fields start at bit 0, and the remaining bits are reserved.

======  ========  ====  =======  ==========================================
Offset  Field     Bits  Default  Rule
======  ========  ====  =======  ==========================================
0x100   t_rcd     5:0   7        ACT to RD or WR, same bank
0x104   t_rp      5:0   7        PRE to ACT same bank, PREA to ACT
0x108   t_ras     5:0   15       ACT to PRE, same bank
0x10C   t_rc      6:0   22       ACT to ACT, same bank
0x110   t_rl      4:0   8        RD to read beat 0
0x114   t_wl      4:0   3        WR to write beat 0
0x118   t_ccd     3:0   2        column command to column command
0x11C   t_rrd     3:0   2        ACT to ACT of another bank, REFPB to any ACT
0x120   t_faw     5:0   12       window that holds at most four ACT
0x124   t_wr      5:0   7        last write beat to PRE, same bank
0x128   t_rtp     4:0   3        RD to PRE, same bank
0x12C   t_wtr     4:0   4        last write beat to RD, any bank
0x130   t_rtw     4:0   8        RD to WR, any bank
0x134   t_refi    11:0  1755     refresh interval per bank
0x138   t_rfcab   8:0   160      REFAB to any command other than NOP
0x13C   t_rfcpb   7:0   72       REFPB to ACT, same bank
0x140   t_xp      4:0   4        PDX to any command other than NOP
0x144   t_xs      8:0   170      SRX to any command other than NOP
0x148   t_cke     3:0   3        PDE to PDX, SRE to SRX
0x14C   t_init    9:0   64       o_dram_rst_n rise to any command but NOP
======  ========  ====  =======  ==========================================

The register names are the field names in upper case (T_RCD to T_INIT).
Software must keep t_ccd and t_wl at least 2, t_rtw at least t_rl + 2 - t_wl
and the other timings at least 1. The scheduler spaces RD and WR by t_rtw
alone, so a smaller t_rtw would put a write beat on a read beat.

11.4 Rules
----------

The DRAM model enforces the rules below in addition to the spacings of section
11.3. A time such as t refers to the edge at which a command is sampled.

- ACT is issued only to a precharged bank, and RD and WR only to a bank with
  an open row, which is the row they use.
- PRE may be issued to any bank. It does nothing to a precharged bank but is
  still timed as a PRE.
- After a WR at t, a PRE of that bank comes no earlier than
  t + t_wl + 2 + t_wr, and a RD to any bank no earlier than
  t + t_wl + 2 + t_wtr.
- REFAB is issued only when all banks are precharged, and REFPB only to a
  precharged bank. Other banks keep working during a REFPB.
- PDE is issued only when no data beat is pending, no earlier than t_rfcab
  after a REFAB and t_rfcpb after a REFPB. In power-down only NOP and PDX are
  issued. Open rows stay open across power-down.
- SRE is issued only when all banks are precharged. In self-refresh only NOP
  and SRX are issued.
- While o_dram_rst_n is low only NOP is issued.
- Codes 12 to 15 are never issued, and o_dram_wvalid is high only for the two
  beats of a WR.
- No two data beats, read or write, fall in one cycle.

- The first command other than NOP comes no earlier than r + t_init, with r
  the first edge that samples o_dram_rst_n high.
- PDE comes after the last data beat of every RD and WR has been sampled, so
  no earlier than t + t_rl + 2 after a RD at t and t + t_wl + 2 after a WR.
- t_ccd is at least 2 and t_rl at least 1. Smaller register values are not
  supported.

A refresh tick and a refresh on the same edge are applied together before the
debt limits are checked. Ticks that fall between SRE and SRX are skipped, and
the tick phase is kept. The channel also waits t_rp after a PRE or PREA before
it refreshes the bank or enters self-refresh, does not issue a second REFPB to
a bank within t_rfcpb, does not issue REFAB or SRE during another bank's
t_rfcpb, and does not enter self-refresh while a read beat is due. The model
does not check these five spacings.

11.5 Refresh
------------

Each bank owes one refresh per t_refi cycles. The model keeps a debt per bank.
It adds one to each bank at each refresh tick, the first t_refi cycles after
t_init ends and then every t_refi cycles. REFPB takes one from its bank and
REFAB one from each bank. A debt above 9 or below -8 is a violation. SRX
clears all debts to zero, and ticks that fall in self-refresh add nothing.

The channel refreshes as follows.

- When no request is queued for the channel, every bank is precharged, no
  bank is held (i_row_hold), no bank owes less than zero and one bank owes at
  least one refresh, it issues REFAB. A bank that owed nothing then owes -1.
- Otherwise it issues REFPB to the next bank in rotation order (bank 0 to
  bank 15) that owes a refresh, is precharged, is not held and has no queued
  request. An idle channel (section 11.6) does so only while every bank is
  precharged or a held bank has its row open, and otherwise issues no
  refresh until its open rows close or a refresh is forced.
- A refresh that may still be postponed is not started while it would delay
  a command of a request that is queued for the channel. While no request is
  queued, no such refresh is started within 64 cycles of the slice announcing
  a request to the channel, as it does for each request that it admits for
  the channel and for each tag-block read of a line fill. A refresh already
  started runs to its end, so a request that arrives during it waits.
- A bank may postpone up to P = min(ref_postpone, 8) refreshes. Before a tick
  would take a bank's debt above P + 1, the channel closes the bank's row and
  refreshes it ahead of any request. No other refresh closes a row, so a bank
  with an open row postpones until the row is closed as section 11.8 allows.
  After ref_postpone is lowered, debts above the new P + 1 are repaid by REFPB
  ahead of requests. They may stay above it for the next three ticks where
  t_refi is at least 4 x t_rfcpb + 256, and otherwise until repaid. Until
  then no debt exceeds P_old + 1, where P_old is the largest P in force since
  the last tick that left every debt within P + 1, and from the second of
  those ticks on, a debt that a tick leaves above the new P + 1 is no higher
  than after the tick before. A later lowering restarts the three ticks.
- The channel's count of each bank follows the DRAM's debt one cycle ahead,
  with the lag of any command. A held bank keeps postponing until it is
  forced, whether its row is open or closed, and while the hold lasts each
  later refresh of it is forced too. The other banks are refreshed as above,
  so after a long hold the debts of the banks differ. Every debt stays within
  the DRAM's limits of -8 and 9.

CH_POSTPONE counts the ticks at which at least one bank already owed a
refresh. Ticks in self-refresh are not counted.

11.6 Power-down and self-refresh
--------------------------------

A channel is idle when no request is queued for it and no command is in
flight. Each request that the slice announces to the channel (section 11.5)
restarts the idle count, as a request does, even where its lookup then sends
nothing to the channel. A refresh does not restart the idle count, so
power-down can follow a forced refresh sooner than pd_idle cycles after it.
After pd_idle consecutive idle cycles, with pd_enable set, it issues PDE and
leaves its rows open. Refreshes that section 11.5 lets an idle channel issue
come first, each after the waits of section 11.4, and so does the close of a
row whose idle time (section 11.8) runs out by the cycle of PDE. PDE follows
the last of them. A refresh that may still be postponed but may not be issued,
because a row that is not held is open or a request was announced within 64
cycles, does not delay PDE. An idle channel therefore stays powered up past
pd_idle only to send those refreshes and closes. The channel issues PDX when
the slice admits a request for the channel, before the lookup of the request
ends, when a request reaches the channel, or when a refresh is forced. Refresh
ticks keep adding debt during power-down.

After sr_idle consecutive idle cycles, counted through power-down, with
sr_enable set, the channel enters self-refresh. It leaves power-down if
needed, precharges all banks, and issues SRE. It issues SRX when the slice
admits a request for the channel or a request reaches it. Leaving
self-refresh is not hidden by the lookup, so the first request after it waits
for t_xs.

While any bank is held (i_row_hold), the channel does not enter self-refresh,
and it issues SRX if it is in self-refresh. PREA and SRE are seen on
o_dram_cmd only when i_row_hold was zero in each of the two cycles before
them. Power-down is entered as usual, so a held row stays open. The idle
count runs on during the hold, so a channel that has been idle for sr_idle
cycles enters self-refresh as soon as the hold ends.

11.7 DRAM reset and initialization
----------------------------------

o_dram_rst_n is low while i_rst_n is low and rises in cycle 1 of section
9.2. The channel then issues only NOP for t_init cycles, with the reset value
of T_INIT. The first refresh tick comes t_refi cycles after
that. In a DRAM-tag build the first commands after t_init write the homes
of the tag blocks (section 9.2).

11.8 Scheduling
---------------

Each channel keeps per-bank queues and chooses one command per cycle under
the rules below.

- Row hits are served before requests that need another row.
- Reads are served before writes until the write queue holds wr_hi writes.
  Writes are then served until it holds wr_lo writes or fewer. The write
  queue counts the writes that the channel has accepted and not yet issued,
  from one or two cycles after acceptance. Writes are also served when no
  read can be served. The preference applies to column commands. Activates
  and precharges for either kind may be issued while the other kind streams.
  Within one bank, the order of a row hit of one kind and a conflict of the
  other kind is free.
- A request that has waited age_cap cycles or more makes the channel serve
  the requests over the cap oldest first, ahead of row hits and of the read
  and write preference.
- Two commands to the same column of a bank are issued in the order in which
  they were queued.
- A row is closed after row_idle cycles with no request for it, when a
  request to another row of the bank is to be served, when the bank's refresh
  is forced (section 11.5) or by the PREA ahead of self-refresh (section
  11.6), and at no other time. A request counts for its row from the cycle in
  which it reaches the channel, and o_dram_cmd shows the choice of each cycle
  in the next, so no PRE for idleness of its row follows that cycle. While no
  request is queued, no PRE for idleness comes in the 8 cycles after one in
  which the slice announces a request to the channel (section 11.5). A row
  whose superblock has fills outstanding stays open past row_idle, but not
  against a conflict. The hold is per bank (i_row_hold), so it keeps
  whichever row of the bank is open. It is also raised for pending
  read-merge-writes and for full-sector writes into new rows.

12. Far-memory interface
========================

Each slice has one AXI4 manager to far memory. Far addresses equal host
addresses, and manager m carries only superblocks of slice m.

12.1 Reads
----------

Each far read is one sector, with ARLEN 1, ARSIZE 5, ARBURST INCR and a
64-byte aligned address. Outstanding reads have distinct IDs, and up to 64
are outstanding per manager. R beats of different IDs may arrive in any order
and interleaved. A read succeeds only if both beats have RRESP OKAY and RUSER
low. o_far_rready is high outside reset.

12.2 Writes
-----------

Each far write burst holds one to four contiguous sectors of one superblock,
so AWLEN is 1, 3, 5 or 7, with AWSIZE 5, AWBURST INCR and a 64-byte aligned
address. Up to 32 bursts are outstanding per manager, each with an ID not used
by another outstanding write. W beats follow in AW order and may start in the
cycle of their AW handshake. Write-backs have all strobes set, and
write-arounds carry the host's strobes. o_far_wuser is high on a beat that
holds a poisoned word. o_far_bready is high outside reset.

12.3 Ordering
-------------

The manager does not issue the AW of a write to a sector while a far read of
that sector that entered the far request queue earlier is queued or
outstanding. A read of a sector is not issued while a write to it is in
flight, because the hazard table and superblock ownership hold the request
until the write is acknowledged. As a result, a manager does not have a read and
a write of the same sector outstanding together, and a read cannot return a
mix of old and new data.

13. Registers
=============

The registers are 32 bits wide and are reached through the APB4 interface.
Offsets are byte addresses in a 4 KiB space. Several DRAM channels or slices
share one register layout, repeated at a fixed stride.

13.1 APB behaviour
------------------

Each transfer takes one wait state. In the first cycle of the access
phase (i_apb_psel and i_apb_penable high) o_apb_pready is low, and in the
second cycle it is high with o_apb_prdata and o_apb_pslverr valid. The APB
answers from the first cycle after reset, including during the cache
initialization (section 9). While i_rst_n is low, o_apb_pready is low.

Bits 1:0 of i_apb_paddr are ignored. A write changes only the bytes whose
i_apb_pstrb bit is set, and i_apb_pstrb is ignored on reads. Reserved bits
read as zero and ignore writes. A write to a read-only register is ignored and
answered without error.

o_apb_pslverr is asserted in two cases: an access to an offset that the map
below does not list, and a rejected command (sections 13.6 and 13.7). A read
answered with an error returns zero, and a write answered with an error has no
effect.

13.2 Access types
-----------------

The access column of the tables uses the following codes.

======  ===================================================================
Code    Meaning
======  ===================================================================
RW      read and write
RO      read only
W1C     reads the bit, and writing 1 clears it
CMD     writing 1 issues a command, and the bit reads as 0
RWH     read and write, and hardware clears the bit when the action is done
CNT     32-bit counter that wraps, and any write with i_apb_pstrb not zero
        clears all 32 bits to zero
======  ===================================================================

A counter that is cleared in the same cycle as it would count reads zero
afterwards, and that event is not counted. A channel counter counts a command
one or two cycles after it is on o_dram_cmd, and a clear in that time may or
may not remove it. Counters are read as one 32-bit value and need no
snapshot.

13.3 Register map
-----------------

The table below lists all registers. Channel registers are repeated for
channel c at 0x200 + 0x40 x c, and slice registers for slice s at
0x300 + 0x40 x s. Offsets that the table does not list are unmapped.

============  ==================  ======  ============  ===============================
Offset        Name                Access  Reset         Description
============  ==================  ======  ============  ===============================
0x000         ID                  RO      0x4244_5A10   block identity and release
0x004         CONFIG              RO      see 13.4      build parameters
0x010         CACHE_CTRL          RW      0x0000_0413   allocation and prefetch
0x018         WAY_MASK0           RW      0xFFFF_FFFF   way masks, partitions 0 to 7
0x01C         WAY_MASK1           RW      0xFFFF_FFFF   way masks, partitions 8 to 15
0x020         SCHED_CTRL          RW      0x0020_0100   age cap and row idle time
0x024         WR_WATERMARK        RW      0x0000_1808   write queue watermarks
0x028         REF_CTRL            RW      0x0000_0008   refresh postponement
0x02C         PD_CTRL             RW      0x0040_0001   power-down
0x030         SR_CTRL             RW      0x1000_0001   self-refresh
0x040         MAINT_CMD           mixed   0x0000_0000   maintenance command
0x044         MAINT_STATUS        RO      0x0000_0004   maintenance status
0x048         MAINT_START_LO      RW      0x0000_0000   range start, SB[31:0]
0x04C         MAINT_START_HI      RW      0x0000_0000   range start, SB[32]
0x050         MAINT_END_LO        RW      0x0000_0000   range end, SB[31:0]
0x054         MAINT_END_HI        RW      0x0000_0000   range end, SB[32]
0x060         WAY_PWR_CMD         RW      0x0000_0004   way power command
0x064         WAY_PWR_STATUS      RO      0x0000_0004   way power status
0x080         IRQ_STATUS          W1C     0x0000_0000   interrupt status
0x084         IRQ_ENABLE          RW      see 14        interrupt enable
0x0A0         ERR_INJ_TAG         RWH     0x0000_0000   tag error injection
0x0A4         ERR_INJ_NEAR        RWH     0x0000_0000   near-data error injection
0x0C0         ERR_LOG_INFO        mixed   0x0000_0000   first error, kind and place
0x0C4         ERR_LOG_SET         RO      0x0000_0000   first error, set
0x0C8         ERR_LOG_ADDR_LO     RO      0x0000_0000   first error, address 31:0
0x0CC         ERR_LOG_ADDR_HI     RO      0x0000_0000   first error, address 43:32
0x0E0         ERR_CNT_TAG_CE      CNT     0x0000_0000   correctable tag errors
0x0E4         ERR_CNT_TAG_UE      CNT     0x0000_0000   uncorrectable tag errors
0x0E8         ERR_CNT_NEAR_CE     CNT     0x0000_0000   correctable near-data errors
0x0EC         ERR_CNT_NEAR_UE     CNT     0x0000_0000   uncorrectable near-data errors
0x0F0         ERR_CNT_FAR_RD      CNT     0x0000_0000   far read errors and poison
0x0F4         ERR_CNT_FAR_WR      CNT     0x0000_0000   far write errors
0x100-0x14C   T_RCD to T_INIT     RW      section 11.3  DRAM timings, one per register
0x200+0x40c   CH_* (nine)         CNT     0x0000_0000   channel counters, section 13.9
0x300+0x40s   SL_* (fourteen)     CNT     0x0000_0000   slice counters, section 13.10
============  ==================  ======  ============  ===============================

13.4 Identity and build
-----------------------

The two read-only registers at the start of the map identify the block and
its build. The release is given as a major and a minor number. ID reads
0x4244_5A10 (release 1.0) in every build, and CONFIG tells the builds apart.

========  ==========  =========  ========  ===================================
Register  Bits        Field      Reset     Description
========  ==========  =========  ========  ===================================
ID        31:8        ident      0x42445A  the letters BDZ in ASCII
ID        7:4         major      0x1       major release number
ID        3:0         minor      0x0       minor release number
CONFIG    4:0         set_w      SET_W     log2(NUM_SETS) of the build
CONFIG    12:8        line_w     see text  log2(TAG_CACHE_SETS) in a DRAM-tag
                                           build, 0 in a build with tags in
                                           SRAM
CONFIG    16          dram_tags  0 or 1    1 in a DRAM-tag build
========  ==========  =========  ========  ===================================

CONFIG reads 0x0000_000E in the default build, as in release 1.0,
0x0001_0E12 in the 4 GiB build and 0x0001_080C in the small tag-cache
build.

13.5 Cache and channel settings
-------------------------------

The settings below take effect for lookups and DRAM commands that begin after
the write completes. Software should change the DRAM timings, the scheduler
settings and the power settings only while the cache is idle, because a change
in mid-traffic applies to the next command and the commands already issued
were timed with the old values.

=============  =======  ==============  =====  ====================================================
Register       Bits     Field           Reset  Description
=============  =======  ==============  =====  ====================================================
CACHE_CTRL     0        alloc_on_hint   1      allocate on the AxCACHE hint (5.2)
CACHE_CTRL     1        alloc_on_touch  1      allocate on a second touch (5.2)
CACHE_CTRL     4        pf_enable       1      prefetch one sector per demand fill (5.4)
CACHE_CTRL     11:8     pf_threshold    4      throttle below this many useful prefetches in the
                                               last 16 (5.4), and the same for next-line
                                               fetches in DRAM-tag builds (5.11)
WAY_MASK0      4i+3:4i  part_mask[i]    0xF    ways that partition i (0 to 7) may allocate into,
                                               bit w for way w
WAY_MASK1      4i+3:4i  part_mask[8+i]  0xF    the same for partitions 8 to 15
SCHED_CTRL     9:0      age_cap         256    cycles after which a queued DRAM request is served
                                               oldest first (11.8)
SCHED_CTRL     23:16    row_idle        32     cycles an open row stays open with no request for it
                                               (11.8)
WR_WATERMARK   5:0      wr_lo           8      write queue level that ends a write batch (11.8)
WR_WATERMARK   13:8     wr_hi           24     write queue level that starts a write batch (11.8)
REF_CTRL       3:0      ref_postpone    8      refreshes a bank may postpone, values above 8 act as
                                               8 (11.5)
PD_CTRL        0        pd_enable       1      allow power-down (11.6)
PD_CTRL        25:16    pd_idle         64     idle cycles before power-down
SR_CTRL        0        sr_enable       1      allow self-refresh (11.6)
SR_CTRL        31:16    sr_idle         4096   idle cycles before self-refresh
=============  =======  ==============  =====  ====================================================

The write watermarks must satisfy wr_lo < wr_hi <= 32. The way mask limits
allocation only. A lookup compares all enabled ways whatever the partition.

13.6 Maintenance
----------------

A maintenance command is issued by writing MAINT_CMD with start set (section
8). The range registers give superblock numbers (address bits 43:11), and
both ends are included. The values of op, range and the range registers are
taken when the command is accepted, so they can be rewritten while a command
runs without effect on it.

==============  =====  =======  ======  =====================================
Register        Bits   Field    Access  Description
==============  =====  =======  ======  =====================================
MAINT_CMD       0      start    CMD     issue the command
MAINT_CMD       1      op       RW      0 clean, 1 clean-invalidate
MAINT_CMD       2      range    RW      0 whole cache, 1 the range below
MAINT_STATUS    0      busy     RO      a command is running
MAINT_STATUS    1      done     RO      the last command has completed
MAINT_STATUS    2      init     RO      the initialization after reset is
                                        still running (section 9)
MAINT_START_LO  31:0   start    RW      first superblock, bits 31:0
MAINT_START_HI  0      start    RW      first superblock, bit 32
MAINT_END_LO    31:0   end      RW      last superblock, bits 31:0
MAINT_END_HI    0      end      RW      last superblock, bit 32
==============  =====  =======  ======  =====================================

A write with start set is rejected with o_apb_pslverr, and has no effect on
any field of MAINT_CMD, while MAINT_STATUS.busy, MAINT_STATUS.init or
WAY_PWR_STATUS.busy is set. A command is issued only by a write whose
i_apb_pstrb[0] is set. An accepted command sets busy and clears done in the
next cycle. At completion busy clears, done sets and IRQ_STATUS.maint_done
sets. A range whose start is above its end covers no superblock, and the
command completes as soon as the waits of section 8.3 are over.

13.7 Way power
--------------

A way power command is issued by writing the target number of ways to
WAY_PWR_CMD (section 8.5). The enabled ways are always the lowest ones, so 2
ways means ways 0 and 1 and 1 way means way 0.

==============  =====  =====  ======  =====================================
Register        Bits   Field  Access  Description
==============  =====  =====  ======  =====================================
WAY_PWR_CMD     2:0    ways   RW      target ways, 1, 2 or 4
WAY_PWR_STATUS  2:0    ways   RO      ways read by lookups, 1, 2 or 4
WAY_PWR_STATUS  8      busy   RO      a way power command is running
==============  =====  =====  ======  =====================================

A write of WAY_PWR_CMD with i_apb_pstrb[0] set is a command. It is rejected
with o_apb_pslverr, and WAY_PWR_CMD keeps its value, if ways is not 1, 2 or
4, or while WAY_PWR_STATUS.busy, MAINT_STATUS.busy or MAINT_STATUS.init is
set. An accepted command sets busy in the next cycle. At completion
WAY_PWR_STATUS.ways takes the target value, busy clears and
IRQ_STATUS.pwr_done sets. A command whose target equals the current ways
completes in a few cycles and changes nothing else.

13.8 Interrupt, error injection and error log
---------------------------------------------

The interrupt registers are described in section 14. The error injection
registers corrupt the next write of a tag entry or of near data, as follows.

=============  =====  =======  ======  =======================================
Register       Bits   Field    Access  Description
=============  =====  =======  ======  =======================================
ERR_INJ_TAG    0      arm      RWH     1 arms one injection into the next
                                       tag entry write of the slice, 0
                                       cancels it, cleared when the
                                       corrupted entry is written
ERR_INJ_TAG    4      slice    RW      slice 0 or 1
ERR_INJ_TAG    8      double   RW      0 flip one bit, 1 flip two bits
ERR_INJ_NEAR   0      arm      RWH     corrupt the next WR of the channel,
                                       cleared when done
ERR_INJ_NEAR   5:4    channel  RW      channel 0 to 3
ERR_INJ_NEAR   8      double   RW      0 flip one bit, 1 flip two bits
=============  =====  =======  ======  =======================================

A tag injection flips bit 0 of the stored tag field, and bit 1 as well for a
double flip, in the next tag entry written by the slice after arm is set. The
writes that initialize the tags after reset or after a way grow do not count,
and neither do the installs of tag blocks in a DRAM-tag build.
A near injection flips data bit 0, and bit 1 as well for a double flip, of the
first 64-bit word written by the next WR command of the channel, which is the
lowest unmasked word of beat 0, or of beat 1 if beat 0 is wholly masked. The
check bits are written unchanged. The WR of a tag block, at a line
write-back or at initialization, counts like any other WR, so a near
injection can corrupt a block in DRAM (E9, E10). Writing arm again while it
is set replaces the pending injection.

At most one tag injection is armed at a time. Every write to ERR_INJ_TAG
replaces the earlier setting in both slices, so arming one slice disarms the
other and writing arm as 0 cancels an armed injection before it is applied.
The new setting applies to tag entries written from the second cycle after
the one in which PREADY completes the write. An entry written in the PREADY
cycle may still be corrupted under the earlier setting, and none is
corrupted in the cycle after it. A write to ERR_INJ_NEAR applies to the WR
commands of its channel in the same way from the second cycle after PREADY,
and a WR issued in the cycle after PREADY may take the earlier setting, the
new one or neither.

The error log holds the first uncorrectable or far-memory error after it was
last cleared. Every later logged error, including one reported in the same
cycle as the first, sets overflow and changes nothing else. When several
errors are reported in one cycle, the one logged is that of the lowest
source in this order: slice 0 before slice 1, and within a slice the tag
pipeline, near data of the slice's first and second channel, the eviction
read, the far read and the far write. Correctable errors are counted but not
logged.

===============  =====  ========  ======  ===================================
Register         Bits   Field     Access  Description
===============  =====  ========  ======  ===================================
ERR_LOG_INFO     0      valid     W1C     an error is held, and writing 1
                                          clears the whole log
ERR_LOG_INFO     1      overflow  RO      another logged error came after or
                                          with the held one, cleared with valid
ERR_LOG_INFO     6:4    kind      RO      1 tag, 2 near data, 3 far read,
                                          4 far write, 6 line lost (E12)
ERR_LOG_INFO     9:8    unit      RO      slice for kinds 1, 3, 4 and 6,
                                          channel for kind 2
ERR_LOG_INFO     13:12  way       RO      way for kinds 1 and 2, else 0
ERR_LOG_SET      17:0   set       RO      set where the error was found,
                                          line index for kind 6
ERR_LOG_ADDR_LO  31:0   addr      RO      address bits 31:0
ERR_LOG_ADDR_HI  11:0   addr      RO      address bits 43:32
===============  =====  ========  ======  ===================================

For a far error the set is that of the logged address. ERR_LOG_SET holds
SET_W bits, and its upper bits read zero, so the default build uses bits
13:0 as in release 1.0. The logged address is 64-byte aligned. It is zero
for kind 6 and for a tag error found at the write-back of a line (E11). For a tag error it is the sector
address of the access whose lookup found the error, or zero for a
maintenance lookup. For a near-data error it is the address of the sector that
was read, rebuilt from its tag. For a far read error it is the address of the
sector that was read, and for a far write error the start address of the
burst. The six error counters at 0x0E0 to 0x0F4 count every event of their
kind, including events of several sources in one cycle, events of one source
in consecutive cycles and those that found the log full.

13.9 Channel counters
---------------------

Each channel has the nine counters below, at 0x200 + 0x40 x c plus the
offset shown. All are of type CNT with reset value zero.

======  ===========  ======================================================
Offset  Name         Counts
======  ===========  ======================================================
0x00    CH_ACT       ACT commands
0x04    CH_RD        RD commands
0x08    CH_WR        WR commands
0x0C    CH_REFAB     REFAB commands
0x10    CH_REFPB     REFPB commands
0x14    CH_POSTPONE  refresh ticks at which at least one bank already
                     owed a refresh (section 11.5). A tick within two
                     cycles of a REFAB, REFPB or SRE may be judged by the
                     debts before or after it
0x18    CH_IDLE      cycles powered up with no request for the channel
                     queued and no command in flight
0x1C    CH_PD        cycles in power-down, from the cycle after PDE to the
                     cycle of PDX
0x20    CH_SR        cycles in self-refresh, from the cycle after SRE to
                     the cycle of SRX
======  ===========  ======================================================

CH_IDLE does not count while o_dram_rst_n is low, during the initialization
time t_init, or in power-down or self-refresh.

13.10 Slice counters
--------------------

Each slice has the fourteen counters below, at 0x300 + 0x40 x s plus the
offset shown. All are of type CNT with reset value zero. The four line
counters count only in a DRAM-tag build and read zero in the default build.

======  ============  =====================================================
Offset  Name          Counts
======  ============  =====================================================
0x00    SL_LOOKUP     lookups of host sector requests, replays included,
                      maintenance lookups excluded
0x04    SL_HIT        those lookups that found the sector present
0x08    SL_ROW_HIT    hits whose column command found its row open
0x0C    SL_MISS       those lookups that found the sector absent,
                      superblock and line misses included
0x10    SL_ALLOC      superblocks allocated
0x14    SL_EVICT      allocations that replaced a valid superblock
0x18    SL_FAR_DMD    far sectors read for demand (fills, bypass reads,
                      fetches for partial writes)
0x1C    SL_FAR_PF     far sectors read by prefetch
0x20    SL_FAR_WR     far sectors written (write-backs and write-arounds)
0x24    SL_PF_DROP    prefetch candidates dropped by the throttle
0x28    SL_LINE_HIT   host lookups, replays included, that found their set
                      in the tag cache (line hits)
0x2C    SL_LINE_MISS  line fills started for host or maintenance lookups,
                      re-armed fills of a pass included, next-line fills
                      excluded
0x30    SL_LINE_WB    line write-backs (tag block WRs of dirty lines)
0x34    SL_LINE_NEXT  next-line fills started (5.11)
======  ============  =====================================================

A lookup that is cancelled and replayed because of a correctable tag error is
counted once, when it replays.

14. Interrupt
=============

o_irq is high while any bit of IRQ_STATUS is set together with the same bit
of IRQ_ENABLE. A status bit is set by its event whatever the enable, and it
stays set until software writes 1 to it. If an event and the clearing write
fall in the same cycle, the bit stays set. The sources are listed below.

=====  ============  ==================  ==============================================
Bit    Field         Enable after reset  Set when
=====  ============  ==================  ==============================================
0      maint_done    1                   a maintenance command completes (8.3)
1      pwr_done      1                   a way power command completes (8.5)
2      tag_ue        1                   a lookup finds an uncorrectable tag error
3      near_ue       1                   a near read finds an uncorrectable word
4      far_rd_err    1                   a far read returns an error or poison
5      far_wr_err    1                   a far write returns an error
6      ce            0                   a correctable tag or near-data error is
                                         corrected
7      line_lost     1 (DRAM-tag builds  a dirty line is lost (E12), DRAM-tag builds
                     only)               only
=====  ============  ==================  ==============================================

IRQ_STATUS (offset 0x080) holds these bits as W1C, and IRQ_ENABLE (offset
0x084) holds the matching enables as RW. Bits 31:8 of both are reserved. In
a build with tags in SRAM bit 7 of both is reserved too, so the default
build keeps the release 1.0 reset values (IRQ_ENABLE 0x0000_003F). A
DRAM-tag build resets IRQ_ENABLE to 0x0000_00BF.

15. Performance targets
=======================

The block is designed to the targets below, measured with the DRAM model's
default timings (section 11.3) and the default register values. They are
targets of the design, not measured results. A read is unloaded when no other
request is in the block. Refreshes that may still be postponed are not load,
but a refresh already issued before the AR handshake is, and so is a
precharge of the read's bank issued by the cycle after it.
The small tag-cache build is for tests and has no performance target.

====================================  =========================================
Case                                  Target
====================================  =========================================
Unloaded read hit to an open row      first R beat within 10 cycles plus t_rl
                                      of the AR handshake
Unloaded read hit to a closed bank    the open-row figure plus t_rcd
Four ports streaming over resident    85% of the peak bandwidth of the four
data, refresh running                 channels (one beat per cycle each)
Unit-stride miss stream               at most one ACT per eight sector
                                      transfers
Random pointer chase over 1 GiB       far bytes read at most 1.15 times the
                                      demand-miss bytes
====================================  =========================================

Energy is measured by the count of activates, the far bytes read beyond
demand, and the powered-up idle cycles of the channels, which CH_ACT,
SL_FAR_PF and CH_IDLE report. The design keeps each of them as low as the
targets above allow.

The 4 GiB build is designed to the targets below, under the same conditions.
make test measures the first four, and make synth the last. Activates of tag rows are counted with those of data
rows.

====================================  =========================================
Case                                  Target
====================================  =========================================
The cases of the table above, with    the targets of the table above
the tag block of each set in the tag
cache
Unloaded read hit whose tag block     first R beat within 60 cycles of the AR
must be fetched from a closed bank    handshake
Four ports streaming reads over       85% of the peak bandwidth of the four
resident data spread over the whole   channels, with one line miss per
stack, refresh running                superblock
Unit-stride miss stream over the      at most one ACT per eight sector
whole stack                           transfers, tag-row ACTs included
Synthesis of the 4 GiB build at the   worst setup slack of at least 0 ps at a
slow corner                           clock period of 2222 ps
====================================  =========================================
