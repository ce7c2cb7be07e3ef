=====================================
muleshoe-lsd Interface Specification
=====================================

1 Overview
==========

muleshoe-lsd is a soft-output MIMO list detector for the 5G NR uplink. Software
posts jobs as 64-byte descriptors on four rings in memory. The block reads the
channel estimates H, the received vectors y and the noise table over a 256-bit
AXI4 master, detects 1 to 8 layers over N to 16 receive ports with QPSK, 16-,
64- or 256-QAM, writes 8-bit max-log LLRs back in codeword order and writes a
32-byte completion record per job. It is configured over APB4 and has one
interrupt. The iterative build adds a 64-bit a-priori LLR stream input, an
extrinsic LLR stream output and spill and reload of each tile's R and y'.
Both builds have a layer-permutation mode, chosen per job, in which every
layer is searched once at the root of the tree so that every bit has a
counter-hypothesis (section 8.4).

The arithmetic that defines every LLR bit is given in the microarchitecture
document (muleshoe-lsd Microarchitecture, section 5).

2 Ports
=======

2.1 Common Ports
----------------

Both builds have the ports in the following table. All are synchronous to clk.

=================  =====  =====  ===============================================
Port               Dir    Width  Description
=================  =====  =====  ===============================================
clk                in     1      Clock, 480 MHz in the reference flow
rst_n              in     1      Asynchronous reset, active low
apb_psel           in     1      APB4 select
apb_penable        in     1      APB4 enable
apb_pwrite         in     1      APB4 write
apb_paddr          in     12     Byte address
apb_pwdata         in     32     Write data
apb_pstrb          in     4      Write strobes
apb_pprot          in     3      Protection (ignored)
apb_prdata         out    32     Read data
apb_pready         out    1      Ready
apb_pslverr        out    1      Error response
axi_awid           out    5      Write ID, always 0
axi_awaddr         out    40     Write address
axi_awlen          out    8      Beats minus one
axi_awsize         out    3      Always 5 (32 bytes)
axi_awburst        out    2      Always INCR
axi_awcache        out    4      Always 0011
axi_awprot         out    3      Always 000
axi_awvalid        out    1
axi_awready        in     1
axi_wdata          out    256
axi_wstrb          out    32
axi_wlast          out    1
axi_wvalid         out    1
axi_wready         in     1
axi_bid            in     5
axi_bresp          in     2
axi_bvalid         in     1
axi_bready         out    1
axi_arid           out    5      Read tag
axi_araddr         out    40     32-byte aligned
axi_arlen          out    8      Beats minus one
axi_arsize         out    3      Always 5
axi_arburst        out    2      Always INCR
axi_arcache        out    4      Always 0011
axi_arprot         out    3      Always 000
axi_arvalid        out    1
axi_arready        in     1
axi_rid            in     5
axi_rdata          in     256
axi_rresp          in     2
axi_rlast          in     1
axi_rvalid         in     1
axi_rready         out    1
irq                out    1      Interrupt, active high, level
=================  =====  =====  ===============================================

2.2 Stream Ports of the Iterative Build
---------------------------------------

The iterative build (ms_top_iterative) adds two AXI4-Streams. The uplink build
(ms_top_uplink) has neither.

=================  =====  =====  ===============================================
Port               Dir    Width  Description
=================  =====  =====  ===============================================
apri_tvalid        in     1      A-priori LLR stream from the decoder
apri_tready        out    1
apri_tdata         in     64     Eight LLRs, first in bits 7:0
apri_tlast         in     1      Last beat of a frame
extr_tvalid        out    1      Extrinsic LLR stream to the decoder
extr_tready        in     1
extr_tdata         out    64     Eight LLRs, first in bits 7:0
extr_tlast         out    1      Last beat of a frame
=================  =====  =====  ===============================================

3 Clock and Reset
=================

The block has one clock and one reset. Asserting rst_n low clears every
register to the reset value given in section 4, drops every job, read tag and
buffered LLR, and returns every ring to disabled with its indices at zero. The
release of rst_n is synchronized inside the block over two clock edges.
apb_pready and axi_rready can first be high after the third rising edge of clk
after rst_n rises.

While the reset is asserted, and until the synchronized release, apb_pready,
axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready, apri_tready and
extr_tvalid are low and irq is low. No port accepts a transfer during that time.
An APB access that starts in the first cycle after rst_n rises is held with
apb_pready low until the internal release and then completes normally, reading
reset values. The AXI interconnect must be reset together with the block,
because AXI gives no way to retire a transaction whose master has lost its
state. The decoder is normally reset with the block as well, and section 9.4
states what the streams do when it is not.

4 Registers
===========

4.1 Access Rules
----------------

Registers are 32 bits wide at word-aligned offsets. Every access completes with
apb_pready high in the cycle after the setup cycle (no wait states) once reset
has been released. apb_pslverr is asserted, and a write has no effect, for an
address with no register, a write to a read-only register, a write with
apb_pstrb other than 1111, and a write to a locked ring register (section 4.3).
Reads of write-only registers return zero without an error. Bits that a
table does not list read as zero.

4.2 Global Registers
--------------------

The global registers are listed in the following table.

=======  ===============  ======  ==========  ==================================
Offset   Name             Access  Reset       Description
=======  ===============  ======  ==========  ==================================
0x000    ID               RO      0x4D534C44  Block identifier
0x004    BUILD            RO      see text    15:0 version 0x0104, 16 iterative
0x010    IRQ_STATUS       W1C     0           Interrupt status, section 4.5
0x014    IRQ_ENABLE       RW      0           Enable per status bit
0x020    ERR_INFO         RO      0           Error log, section 4.6
0x024    ERR_ADDR_LO      RO      0           Address of the logged error 31:0
0x028    ERR_ADDR_HI      RO      0           7:0 address 39:32
0x02C    ERR_CLEAR        WO      0           0 clear, 31:16 count read, section 4.6
=======  ===============  ======  ==========  ==================================

4.3 Ring Registers
------------------

Ring r (0 to 3) has the registers in the following table at 0x100 + 0x40 r.

=======  ===============  ======  ======  ======================================
Offset   Name             Access  Reset   Description
=======  ===============  ======  ======  ======================================
0x00     BASE_LO          RW/L    0       Descriptor ring base 31:0, 64-byte
                                          aligned (bits 5:0 read as zero)
0x04     BASE_HI          RW/L    0       7:0 base 39:32
0x08     SIZE             RW/L    0       3:0 log2 of the ring entries, 1 to 12
0x0C     CMPL_LO          RW/L    0       Completion area base 31:0, 32-byte
                                          aligned (bits 4:0 read as zero)
0x10     CMPL_HI          RW/L    0       7:0 completion base 39:32
0x14     PROD             RW      0       15:0 producer index (doorbell)
0x18     FETCH            RO      0       15:0 index of the next descriptor to
                                          fetch
0x1C     DONE             RO      0       15:0 completion index
0x20     CTRL             RW      0       0 enable, 1 abort (write 1), 11:8
                                          weight. Bit 0 reads as STATUS bit
                                          0, bit 1 reads as zero
0x24     STATUS           RO      0       0 enabled, 1 aborting, 2 halted,
                                          3 busy
=======  ===============  ======  ======  ======================================

Indices are free-running 16-bit counters. Descriptor i of the ring lives at
BASE + 64 (i mod 2^SIZE) and its completion record at CMPL + 32 (i mod 2^SIZE).
The ring has work while FETCH differs from PROD. Software must keep PROD - DONE
(mod 2^16) at or below 2^SIZE.

Writing PROD is the doorbell. The new value is used from the next grant of the
ring. Writing CTRL with bit 0 set enables the ring, except while the ring is
aborting (section 8.2), and clears its halted state. Writing 0 to bit 0
disables it. No further descriptor is granted, and jobs already granted run to
completion. Writing 1 to bit 1 aborts the ring (section 8.2). The weight sets
how many consecutive grants the ring may take in round robin, and 0 counts
as 1. A weight change takes effect at the next grant.

RW/L registers are locked while the ring is enabled or busy (STATUS bit 3: a
fetched, started or completing job of the ring exists).

4.4 Job Slot Registers
----------------------

The four job context slots can be read at 0x400 + 0x80 s for debug. Offsets 0x00
to 0x3C hold the 16 descriptor words of the job, 0x40 holds the status (7:0
status code so far, 8 valid, 9 killed, 11:10 ring) and 0x44 the descriptor
index. All slot registers are read-only and reset to zero.

4.5 Interrupts
--------------

IRQ_STATUS has the bits in the following table. A bit is set by its event and
cleared by writing 1 to it. irq is high while any bit of IRQ_STATUS AND
IRQ_ENABLE is set.

=====  ==================  ====================================================
Bit    Name                Event
=====  ==================  ====================================================
3:0    DONE[r]             Ring r wrote a completion of a descriptor with IRQ
7:4    ABORT_DONE[r]       Ring r finished an abort
11:8   HALTED[r]           Ring r halted on a descriptor fetch or completion
                           write error
12     ERROR               The error log recorded an error
=====  ==================  ====================================================

4.6 Error Log
-------------

The log holds the error that first reached it while it was empty (the logged
error) and counts every error that reaches it. An error response that section
8.1 ignores does not reach it. ERR_INFO holds the fields in the following
table.

=====  ============  ==========================================================
Bits   Field         Meaning
=====  ============  ==========================================================
2:0    CODE          0 none, 1 read, 2 write, 3 framing, 4 descriptor fetch,
                     5 completion write
5:4    RING          Ring of the error
7:6    SLOT          Job slot (zero for a descriptor fetch error)
9:8    RESP          AXI response (zero for framing)
31:16  COUNT         Errors since the last clear, saturating at 65535
=====  ============  ==========================================================

ERROR in IRQ_STATUS is set in the cycle in which the log counts the error, and
ERR_CLEAR leaves IRQ_STATUS unchanged. When several errors reach the log in one
cycle, all are counted, and the first in the order read, write, framing,
descriptor fetch, completion write is the one that can be logged and the one
kept as the most recent error.

Besides the logged error the log keeps the fields of the most recent error,
which are not visible. A write of ERR_CLEAR with bit 0 set removes errors from
the log, and a write with bit 0 clear has no effect. Bits 31:16 of the write
give the COUNT that software read with the logged error (the named count). The
outcome is listed in the following table, where COUNT is the value before the
write.

=======================  ======================================================
Case                     Outcome
=======================  ======================================================
Named count 0            The log is emptied (ERR_INFO, ERR_ADDR_LO and
                         ERR_ADDR_HI read zero)
Named count >= COUNT     The log is emptied
Named count < COUNT      COUNT becomes COUNT minus the named count, and the
                         most recent error becomes the logged error
=======================  ======================================================

So software that reads ERR_INFO, ERR_ADDR_LO and ERR_ADDR_HI and then writes
the COUNT it read never loses an error that lands between the read and the
clear. The most recent of those errors is logged, and COUNT gives how many
there were. Software should clear only after reading a COUNT above 0, because a
named count of 0 empties the log unconditionally, as a write of 1 did in
release 1.1. A COUNT that saturated at 65535 is emptied by a named count of
65535 even if later errors arrived. An error that reaches the log in the same
cycle as a clear is applied after the clear: it is counted, and it becomes the
logged error if the clear emptied the log.

5 Descriptors and Completions
=============================

5.1 Descriptor
--------------

A descriptor is 16 little-endian 32-bit words, 64-byte aligned. Its fields are
listed in the following table.

=====  ======  ================================================================
Word   Bits    Field
=====  ======  ================================================================
0      8:0     RB_START, first RB of the job in the carrier
0      24:16   RB_COUNT, RBs in the job
1      3:0     N, layers
1      7:4     M, receive ports, bits 3:0
1      9:8     MOD, 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
1      10      M bit 4, so M = 16 has bit 10 set and bits 7:4 zero
1      23:16   CLIP, extrinsic clip level in LLR units (1 to 127)
1      24      IRQ, raise DONE on completion
1      25      FENCE, wait for every earlier job to complete before reading
1      26      SPILL, write the tile's R and y' records to the context area
1      27      RELOAD, read R and y' records instead of H, y and noise
1      28      APRIORI, take a-priori LLRs from the stream
1      29      STREAM_OUT, send extrinsic LLRs on the stream instead of
               writing them to memory
1      30      PERMUTE, search each vector once per root layer
               (section 8.4)
2      31:0    SPAN[0] to SPAN[3], one byte per real level, level 0 in 7:0
3      31:0    SPAN[4] to SPAN[7]
4      31:0    COOKIE, copied into the completion
5      31:0    Y_BASE 31:0
6      31:0    LLR_BASE 31:0
7      31:0    H_BASE 31:0
8      31:0    NOISE_BASE 31:0
9      31:0    CTX_BASE 31:0
10     7:0     Y_BASE 39:32
10     15:8    LLR_BASE 39:32
10     23:16   H_BASE 39:32
10     31:24   NOISE_BASE 39:32
11     7:0     CTX_BASE 39:32
12     31:0    Y_PITCH, bytes between the y rows of two symbols
13     31:0    LLR_PITCH, bytes between the LLR rows of two symbols
14     31:0    SPAN[8] to SPAN[11]
15     31:0    SPAN[12] to SPAN[15]
=====  ======  ================================================================

Bits not listed are reserved, and software must write them as zero. Release
1.1 ignored reserved bits. Word 1 bit 3 (now N bit 3), word 1 bit 10 (now M
bit 4) and words 14 and 15 (now SPAN[8] to SPAN[15]) were reserved in release
1.1 and have a meaning now, so a release 1.1 descriptor whose reserved bits are
zero keeps its meaning. The descriptor format has room for 8 layers over 16
ports, and the validity rules of section 5.2 give the range that this release
accepts.

5.2 Validity
------------

A descriptor is checked when its job starts. It is INVALID if any of the
following holds:

* N is 0 or above 8, M is below N or above 16, with N from word 1 bits 3:0
  and M from word 1 bit 10 and bits 7:4;
* RB_COUNT is 0, or RB_START + RB_COUNT is above 273;
* CLIP is 0 or above 127;
* SPAN[l] for a level l below 2N is 0 or above the PAM size P (2, 4, 8, 16
  for MOD 0 to 3), or the product of SPAN[l] over l below 2N is above 64,
  with SPAN[8] to SPAN[15] from words 14 and 15;
* Y_BASE, H_BASE, LLR_BASE, NOISE_BASE, Y_PITCH or LLR_PITCH is not a multiple
  of 4, or CTX_BASE is not a multiple of 64 while SPILL or RELOAD is set;
* SPILL and RELOAD are both set;
* any of SPILL, RELOAD, APRIORI and STREAM_OUT is set in the uplink build;
* APRIORI or STREAM_OUT is set on a ring other than ring 0;
* PERMUTE is set together with SPILL or RELOAD;
* PERMUTE is set with N above 4 or M above 8;
* PERMUTE is set and SPAN[2N - 1] or SPAN[2N - 2] is not 1, or (P + 1) times
  the product of SPAN[l] over l below 2N - 2 is above 64.

A PERMUTE tile takes N parts of the decomposition store, one per root layer,
and keeps each to the size of one part (4 layers over 8 ports). A PERMUTE tile
of 4 layers over 16 ports would take 8 parts and two tiles in flight 16, more
than the store holds, so PERMUTE is limited to N up to 4 and M up to 8. The
SPAN checks of the first list apply to a PERMUTE job as well, so each
SPAN[l] below 2N is between 1 and P and their product is at most 64.

SPAN bytes of levels 2N and above are ignored, so words 14 and 15 matter only
for N above 4. An INVALID job reads nothing, writes no LLR and completes in its
turn with status INVALID.

5.3 Completion Record
---------------------

The completion record is 8 words, 32-byte aligned, written in one beat. Its
fields are listed in the following table.

=====  ======  ================================================================
Word   Bits    Field
=====  ======  ================================================================
0      31:0    COOKIE from the descriptor
1      7:0     STATUS
1      9:8     RING
1      11:10   SLOT
1      31:16   INDEX, descriptor index in the ring
2      31:0    VECTORS, vectors whose LLRs were written or sent
3      31:0    CLIPPED, LLRs limited by the clip level
4      31:0    MISSING, LLRs of bits with no counter-hypothesis
5      31:0    ERR_ADDR 31:0 of the first error
6      7:0     ERR_ADDR 39:32
6      9:8     ERR_RESP, AXI response of the first error
7      31:0    Zero
=====  ======  ================================================================

The status codes are listed in the following table.

=====  ==============  ========================================================
Code   Name            Meaning
=====  ==============  ========================================================
0      OK              Every LLR of the job was written
1      INVALID         Descriptor failed the checks of section 5.2
2      ABORTED         The ring was aborted before the job completed
3      READ_ERROR      A read of the job returned SLVERR or DECERR
4      WRITE_ERROR     An LLR or spill write of the job returned an error
5      FRAMING_ERROR   An a-priori frame had TLAST on the wrong beat
=====  ==============  ========================================================

For codes 3 to 5 the record holds the first error's burst address and
response (zero for framing). For every other code those words are zero.

6 Memory Layouts
================

6.1 Samples and Channels
------------------------

A sample word is 32 bits with I in bits 15:0 and Q in bits 31:16, both signed.
The job's RBs are numbered j = 0 to RB_COUNT - 1 and its subcarriers
f = 12 j + sc. The layouts are given in the following table (offsets in bytes).

===========  ===================================================================
Data         Location
===========  ===================================================================
y            Symbol t, subcarrier f, port m at Y_BASE + t Y_PITCH + 4 (f M + m)
H            RB j, subcarrier sc, port m, layer n at
             H_BASE + 4 ((12 j + sc) M N + m N + n)
Noise        RB j at NOISE_BASE + 4 j
LLR          Symbol t, subcarrier f, layer n, bit b at
             LLR_BASE + t LLR_PITCH + (f N + n) Q + b, one signed byte
Context      N up to 4: tile j at CTX_BASE + 6144 j, 12 R records of 64
             bytes at 64 sc, then 168 y' records of 32 bytes at
             768 + 32 (12 t + sc). N above 4: tile j at CTX_BASE + 13824 j,
             12 R records of 256 bytes at 256 sc, then 168 y' records of 64
             bytes at 3072 + 64 (12 t + sc)
===========  ===================================================================

Q is the bits per symbol (2, 4, 6, 8). The noise word has sigma in bits 15:0
(unsigned, 4 fraction bits, in sample units, with sigma^2 the complex noise
variance per receive sample) and 1/sigma^2 in bits 31:16 as an 11-bit mantissa
field mf in 26:16 and a 5-bit exponent field ef in 31:27, meaning
(2048 + mf) 2^-(ef + 8). The H and noise values are those of the job's RB,
including the unit-energy normalization of the constellation in H.

6.2 Context Records
-------------------

An R record is the 512-bit record of the microarchitecture (section 5.5) in 16
little-endian words for N up to 4, and its 2,048-bit 8-layer record in 64
words for N above 4. A y' record holds the 2N 20-bit y' levels, level l
sign-extended in word l, in 8 words for N up to 4 and 16 words for N above 4,
with zero in the words of levels 2N and above. A spilled tile is reloaded by a job with the same N,
M, MOD and RB_COUNT, which software must ensure.

6.3 LLR Sign and Scale
----------------------

An LLR is log(P(b = 0) / P(b = 1)) in units of 1/4, limited to the job's clip
level. A positive value favours bit 0.

7 AXI4 Usage
============

Reads are whole beats: a run that starts
or ends inside a beat reads the whole beat. A burst never exceeds 16 beats and
never crosses a 4 KB boundary, so a run or context block that crosses a page
is split there. Descriptor fetches are single bursts of 2 beats.

Reads use ARID 0 to 31, one per burst in flight, so at most 32 read bursts are
in flight. Read data may return in any order across IDs and interleaved beat by
beat. rready is high whenever the block is out of reset. Writes all use one ID,
so their responses return in issue order. At most 16 write bursts await a
response. Write strobes are set for exactly the bytes of the run, so the first
and last beats of an LLR run can be partial. Completion records are full beats.
The block issues the write data of a burst after its address and in order.

An error response (SLVERR or DECERR) on any beat of a read, or on a write
response, is an error of the burst (section 8.1). The block issues no
exclusive access, so EXOKAY can only come from a faulty interconnect. It is
treated as OKAY on every read beat and write response, descriptor fetches and
completion records included: the data is used or was written, nothing is
logged, and no job or ring is affected.

8 Operation
===========

8.1 Normal Flow and Errors
--------------------------

Software fills descriptors, sets BASE, SIZE and CMPL, enables the ring and
writes PROD. The block fetches descriptors by weighted round robin over the
enabled rings that have work, one descriptor per grant, into a four-entry
prefetch queue shared by all rings. Descriptor reads leave the AXI port in
grant order. The head of the queue starts when one of
the four job slots is free. Jobs take the slots in rotation (0, 1, 2, 3, 0 and
so on) in start order, and complete in the order they started. A ring's
DONE advances after the write response of its completion record, and at the
same time DONE[r] is set in IRQ_STATUS if the descriptor has IRQ set.

A read error on a job's tile, or a write error on its LLR or spill write, kills
the job. A read error of a tile takes effect when the last beat of its burst
has returned, and the job can issue further reads until then. Once the error
has taken effect no further read of the job is issued and no further LLR run of
it is queued for writing, and the job completes in its turn with READ_ERROR or
WRITE_ERROR and the address of the first error to take effect. An LLR run (one
symbol of one RB) is written whole or not at all, and VECTORS, CLIPPED and
MISSING count exactly the vectors of the runs written. A run whose write got an
error response counts as written. The error log records the error. Jobs that
started after the killed job are not affected.

A descriptor fetch error (or a completion write error) cannot be reported in a
completion. The ring halts: it is disabled, HALTED[r] and the error log are
set, and the prefetched descriptors of that ring that are younger than the
failed one are dropped without starting. Jobs that started earlier run to
completion. FETCH is set back to the index of the failed descriptor, so
software can repair it and re-enable the ring to resume there. A descriptor
fetch error takes effect at its failing beat. An error response to the fetch of
a descriptor that a halt has already dropped is ignored, because that
descriptor is fetched again after the ring is enabled. After a completion write
error, no descriptor is dropped, the job's slot is freed and DONE does not
advance for that record. Jobs of the ring that were already fetched still run,
and DONE moves past the failed record when the next record is written.

8.2 Abort
---------

Writing 1 to CTRL bit 1 aborts a ring and disables it, whatever the same write
puts in bit 0. From that cycle the ring gets no grant. A CTRL write before the
abort has finished does not enable the ring, and software enables it again
after ABORT_DONE. Every job of the ring that is running, waiting in the
prefetch queue or still being fetched is killed, except a descriptor whose
fetch fails (section 8.3). Each completes in its turn with ABORTED, after its
outstanding reads and writes have drained and its stream frames have been
passed (section 9.1). Then ABORT_DONE[r] is set and STATUS bit 1 drops. An
abort of a ring with no job in flight sets ABORT_DONE[r] at once.

8.3 Concurrent Requests
-----------------------

The outcome where requests meet on one address or resource is given in the
following table.

=========================================  =====================================
Case                                       Outcome
=========================================  =====================================
PROD write while the ring is fetched       The fetch in flight is unaffected.
                                           Later grants see the new PROD.
Abort during a record write of the ring    A record already handed to the write
                                           engine completes with its status.
                                           ABORT_DONE waits for its response.
Write to a locked ring register            Refused as given in section 4.1.
CTRL write setting bit 0 and a ring halt   The later one decides. The halt
                                           disables the ring and sets HALTED,
                                           the write enables it and clears
                                           HALTED. In the same cycle the halt
                                           wins.
Jobs of different rings in the pipeline    Each unit takes them in start order.
FENCE job                                  Starts in its turn, holds its slot
                                           and issues its first read only after
                                           the write response of every earlier
                                           job's record has returned. Later
                                           jobs wait behind it. A FENCE job
                                           killed before its first read holds
                                           no later job.
Error and abort on the same job            The event that reaches the slot
                                           status first gives the status. In
                                           the same cycle the error wins. At
                                           the ports the order is free when the
                                           abort's APB write and the error
                                           response lie within 8 cycles of each
                                           other. For a read error that is the
                                           last beat of the failing burst
                                           (section 8.1).
Abort and a descriptor fetch error of      The failed descriptor is handled as
the ring                                   in section 8.1 and writes no record,
                                           and the abort then finishes.
Several errors in one job                  The first to take effect gives the
                                           status and address.
Two rings granted in round robin           Weighted round robin in ring order
                                           0, 1, 2, 3 over enabled rings with
                                           work and a free prefetch entry.
Event and W1C clear on one status bit      The bit stays set.
=========================================  =====================================

8.4 Layer-Permutation Mode
--------------------------

A job with PERMUTE set searches every vector N times. For every subcarrier the
block computes N sorted QR decompositions, one per root layer rho = 0 to
N - 1. Decomposition rho orders the columns by remaining norm as in the normal
mode, except that layer rho is kept for the last step, so that it sits at the
root of the search tree. Pass rho of a vector searches with decomposition
rho. Its two root levels take P + 1 candidates, the nearest point and the next
P/2 points along each axis, and its lower levels take the job's spanning
vector. The LLRs are formed once per vector from the minima over the leaves of
all N passes. The exact arithmetic is given in the microarchitecture document
(muleshoe-lsd Microarchitecture, sections 5.3, 5.7 and 5.8).

Both values of every bit of the root layer occur among the root candidates of
its pass, so every bit of every layer has a counter-hypothesis and MISSING is
zero for every PERMUTE job. The LLRs, the completion record and the stream
frames have the same layout as in the normal mode. VECTORS, CLIPPED and
MISSING count vectors and their LLRs, never passes.

The mode searches one vector every 4 N cycles, against one every 4 cycles in
the normal mode. At N = 4 and 480 MHz that is 30 million vectors a second, so
a carrier that needs the full rate runs in the normal mode. The first tile of
a PERMUTE job waits for its 12 N decompositions, about 2,800 cycles at N = 4,
unless a normal job ahead of it has let the decompositions run ahead. Jobs of
either mode, and of any N, M and modulation, follow each other back to back.

A-priori input and the extrinsic stream work with PERMUTE. Spill and reload
do not, and a PERMUTE descriptor with SPILL or RELOAD is INVALID
(section 5.2). The context of a PERMUTE tile would hold N R records for each
subcarrier and N y' records for each vector, 768 and 5,376 words per tile at
N = 4, which exceeds what a reload can place in the block's channel and
vector stores (392 and 1,344 words). A second PERMUTE pass over the same slot
therefore reads H, y and the noise table again and repeats the
decompositions, for which the decomposition unit has time at the mode's
rate.

8.5 Rates and Mode Changes
--------------------------

A normal job takes one vector every 4 cycles for N up to 4 and one every 8
cycles for N from 5 to 8, at every M and modulation. A PERMUTE job takes one
every 4 N cycles (section 8.4). Jobs follow each other back to back, and a
change from one job to the next costs no cycle except in the cases listed in
the following table. Each cost is paid once per change, at the first tile of
the later job, and changes no LLR and no count.

=====================================  ========================================
Change                                 Cost
=====================================  ========================================
A job of up to 4 layers, normal or     Its first vector enters the search 39
PERMUTE, after a job of more than 4    cycles after the last vector of the
layers                                 earlier job, 35 cycles later than at
                                       full rate
A job of more than 4 layers after a    Its first vector enters the search up
job of up to 4 layers                  to about 1,060 cycles after the last
                                       vector of the earlier job (1,029
                                       behind a job of 1 RB, 443 behind 8 RBs
                                       of 4 layers over 8 ports)
The first PERMUTE job after a job of   Its first vector enters the search up
more than 4 layers                     to about 1,000 cycles after the last
                                       vector of the earlier job (974 behind
                                       1 RB of 7 layers, 769 behind 6 RBs
                                       and 817 behind 24 RBs of 8 layers
                                       over 16 ports)
A job behind one or more INVALID jobs  Its first LLR run is written later than
                                       behind the earlier valid job alone, by
                                       180 to 232 cycles behind one or two
                                       INVALID jobs and by 1,727 to 1,824
                                       cycles behind three to five
A job behind jobs killed by an abort   As behind the same number of INVALID
before their first read                jobs when the abort reaches them soon
                                       after they start. When it reaches them
                                       later, up to 384 cycles behind one such
                                       job and 1,584 behind two. Three cost
                                       as three INVALID jobs
=====================================  ========================================

The first case arises because a vector of more than 4 layers passes both
halves of the search one after the other, while a vector of up to 4 layers
uses the lower half from its start. The second arises because the first tile
of more than 4 layers needs 12 decompositions of 96 cycles and a decomposition
latency of 1,411 cycles (2,467 cycles in all), which start after the
decompositions of the earlier job. Behind a job of one tile they start about
one decomposition latency (739 cycles) before its search, and behind a long
job they run ahead of its search by about two tiles. The third arises because
tiles of more than 4 layers take all 12 parts of the decomposition store, so
the 12 N decompositions of the PERMUTE tile cannot run ahead, and because a
decomposition of up to 4 layers waits once for the output of the last
decomposition of more than 4 layers.

A job with no tile to run, INVALID or killed before its first read, still
takes a job slot in its turn and holds it until its record has been written.
On an idle block the record of an INVALID job is written about 1,100 cycles
after its descriptor fetch. Three such jobs behind a valid job take the other
three slots, so the next job waits for a slot until the valid job's record has
been written. The costs of these jobs in the table above were measured with
jobs of 4 layers over 8 ports, 256-QAM and 64 leaves, 200 cycles of read
latency and write responses up to 40 cycles late, behind a valid job of 1 to
12 RBs (muleshoe-lsd Verification, section 2.11).

9 Streams of the Iterative Build
================================

9.1 Frames
----------

Both streams carry LLRs in processing order, one frame per tile closed by
TLAST. A frame holds the tile's 168 vectors symbol by symbol and subcarrier by
subcarrier, and each vector's N·Q LLRs in layer and bit order as in memory. The
LLRs are packed eight to a beat, first in bits 7:0. A frame therefore has
168 N Q / 8 = 21 N Q beats.

Only ring 0 may carry jobs with APRIORI or STREAM_OUT, so the frame order is
the order in which software posted those jobs. A job that starts valid owns
exactly one frame per RB on each stream it uses, whatever happens to it:

* the frames of a killed tile are taken from the a-priori stream and dropped,
  and sent on the extrinsic stream with zero LLRs;
* a valid stream job that is aborted before its first read still passes one
  killed tile per RB.

A tile of a job without APRIORI takes no frame, and apri_tready stays low
while no started job owes an a-priori frame. The block never needs an
a-priori frame before it has sent the extrinsic frame of the tile before, so
the decoder may work in lock step.

9.2 Stream Jobs and Their Counts
--------------------------------

A STREAM_OUT job writes no LLR to memory. LLR_BASE and LLR_PITCH are still
checked (section 5.2) but not used. A job with APRIORI alone writes its LLRs
to memory as in the uplink build.

The VECTORS, CLIPPED and MISSING of a STREAM_OUT job count the vectors sent
on the extrinsic stream with their own LLRs. When such a job is killed, the
vectors that entered the search before the kill are sent with their own LLRs
and every later vector of the job is sent with zero LLRs, the rest of a tile
killed part way included. The vectors sent with their own LLRs are therefore
the first K vectors of the job in stream order, and the record counts exactly
those K vectors and their clipped and missing LLRs. K depends on when the
kill reaches the search and is left free. The vectors of a tile with a read
error, and those of a frame cut short by TLAST whose LLRs did not arrive, are
never among the K.

9.3 A-Priori Framing
--------------------

A-priori framing is checked on every beat. If TLAST comes before the expected
last beat, the job fails with FRAMING_ERROR, that beat ends the tile's frame,
and the next beat starts the next tile's frame. If TLAST is missing on the
expected last beat, the job fails with FRAMING_ERROR and the input drops beats
up to and including the next TLAST.

9.4 Reset
---------

A reset ends both streams at once. The a-priori input drops the beats of a
frame it has taken and takes no further beat until the internal release. The
extrinsic output drops a frame in progress, so the decoder has received that
frame's beats up to the reset and never its TLAST. After the release the
extrinsic output sends nothing until a STREAM_OUT job started after the reset
sends its first frame, which starts with its first beat. The a-priori input
takes no beat until an APRIORI job started after the reset owes a frame, and
then takes the next beat offered as the first beat of that frame.

If only the block is reset and the decoder is not, the block treats the
decoder's beats as follows:

* the rest of an a-priori frame that the decoder goes on offering waits at
  the port, also while jobs without APRIORI run;
* the first APRIORI job after the reset takes that rest as its first frame.
  If the rest is shorter or longer than the job's frame, the job fails with
  FRAMING_ERROR by the rules of section 9.3, and the frames after the rest
  are in step again. If the rest has exactly the length of the job's frame,
  the job uses it as its a-priori LLRs and no error is reported;
* the decoder sees an extrinsic frame cut short without TLAST, followed by
  the first frame of the next STREAM_OUT job.

The block cannot tell the rest of a frame from a new frame. An integrator
that resets the block alone must therefore also make the decoder withdraw the
rest of its a-priori frame and discard its partial extrinsic frame.
