=====================================
muleshoe-lsd Microarchitecture
=====================================

1 Design
========

muleshoe-lsd detects one received vector every 4 cycles at 480 MHz. A job covers
a contiguous range of resource blocks (RBs) of one slot. The block cuts the job
into tiles of one RB (12 subcarriers by 14 symbols, 168 vectors), gathers each
tile from memory, decomposes the 12 channels of the tile, searches the 168
vectors and writes their LLRs back in codeword order. Every unit works on whole
tiles in job order, so nothing is reordered between units and the tiles of
consecutive jobs follow each other without a gap.

The units are listed in the following table.

=========  ====================================================================
Unit       Function
=========  ====================================================================
ms_regs    APB4 slave, ring registers, job context slots, interrupt, error log
ms_jobq    Four rings, weighted round robin, prefetch queue, start, completions
ms_dma     AXI4 master: tile gather, descriptor fetch, LLR, spill and
           completion writes, 32 read tags, one burst splitter
ms_tile    Vector and channel stores of two halves, decomposition store of
           twelve parts, ownership handshakes, vector halves handed over by run
ms_sqrd    Sorted MMSE QR by CORDIC Givens rotations, reciprocals, exponent
ms_rot     y' = Q^H y, real-valued split, vector launch against credits
ms_span    Eight real levels by 16 path lanes, Schnorr-Euchner slicing, PEDs
ms_llr     NR Gray demapping, per-bit minima, scaling, clipping, and the
           a-priori stream input of the iterative build
ms_pack    Layer reorder, run assembly into beats, output credits, statistics
ms_top     Unit wiring, job tags, credits, kill and job-end plumbing
=========  ====================================================================

The uplink build (ms_top_uplink) and the iterative build (ms_top_iterative) are
thin wrappers around ms_top with its ITERATIVE parameter set to 0 or 1.

2 Jobs, Tags and Kill Flags
===========================

2.1 Job Context Slots
---------------------

ms_regs holds four job context slots. Starting a job copies its 16 descriptor
words into a free slot together with the ring, the descriptor index and the
start status (OK, INVALID or ABORTED). The slot number is the job tag. Every
tile, vector and write carries the tag, and every unit reads the job's
parameters (N, M, modulation, spanning vector, clip level, addresses and
pitches) from the slot named by the tag. A slot is freed when the job's
completion record has its write response, which is after every tile of the job
has left every unit, so a tag never aliases two jobs in flight.

2.2 Kill Flags
--------------

Each slot has a kill flag, set when the job starts with a status other than
OK, fails (read error, write error, framing error) or its ring is aborted. The
first failure of a job that started OK stores its status code, address and
response in the slot. Units test the flag as follows.

=========  ====================================================================
Unit       Point of test
=========  ====================================================================
ms_dma     Before issuing each read or spill burst of the job
ms_sqrd    When it takes a channel half
ms_rot     When it takes a tile, and before each vector issue, on the flags
           of the previous cycle
ms_pack    Before handing each run to the write engine
=========  ====================================================================

A killed tile still completes its ownership handshakes with the kill bit set
in its tile record, and ms_rot sends a single tile marker through the search
pipeline in place of its vectors. ms_pack decides run by run, and the write
engine writes every LLR run it is handed, so a run is never torn by a kill.

2.3 Tile Record
---------------

Each handover between units carries an 18-bit tile record. Its fields are listed
in the following table (names as in ms_defs.vh).

=============  =====  =========================================================
Field          Bits   Meaning
=============  =====  =========================================================
TAG            1:0    Job slot
TILE           10:2   RB index within the job, 0 to rb_count - 1
RELOAD         11     Tile comes from spilled context
SPILL          12     Tile is spilled
KILL           13     Job was killed before or during the tile
LAST           14     Last tile of the job (job-end flag)
EMPTY          15     Tile carries no data (invalid or aborted job)
PERMUTE        16     Job has PERMUTE set and started OK
                      (layer-permutation mode)
PART_LAST      17     Last decomposition part of the tile (decomposition
                      store records only, zero elsewhere)
=============  =====  =========================================================

A job that has no tile to run (INVALID, or aborted before its first read)
sends one tile with EMPTY, KILL and LAST set. A valid job aborted before its
first read that uses a stream sends one killed tile per RB instead, so that it
keeps its stream frames (interface specification, section 9.1).

3 Internal Interfaces
=====================

All handshakes are valid/ready unless the table says pulse. A pulse interface
has no back-pressure and its receiver must always take it. Every signal name
starts with the prefix of the unit that drives it.

3.1 Slots (ms_regs to every unit)
---------------------------------

The slot table is broadcast as flat buses. A unit selects a slot with a 4:1
multiplexer on the tag.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
regs_slot_desc         2048   Descriptor of slot s at bits 512 s + 511 : 512 s
regs_slot_valid        4      Slot holds a started job
regs_slot_kill         4      Kill flag per slot
regs_slot_ring         8      Ring of each slot
=====================  =====  ==================================================

3.2 ms_jobq and ms_regs
-----------------------

ms_regs holds every register that software writes, the interrupt and error
log, and the slot table. ms_jobq holds FETCH, DONE and the abort state of each
ring, and it is the only unit that starts, kills by abort and frees a slot.
Ring r of a per-ring bus, and slot s of a per-slot bus, sit at the r-th or s-th
field of the flat bus. A pulse is high for one cycle.

The signals from ms_regs to ms_jobq are listed in the following table. The
slot table of 3.1 is also read by ms_jobq.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
regs_ring_base         160    Descriptor ring base, bits 5:0 zero
regs_ring_size         16     SIZE
regs_ring_cmpl         160    Completion area base, bits 4:0 zero
regs_ring_prod         64     PROD
regs_ring_enable       4      Ring enabled
regs_ring_weight       16     CTRL weight
regs_ring_abort        4      Pulse: abort written, in the APB access cycle
regs_slot_index        64     Descriptor index of each slot
regs_slot_status       32     Status code of each slot
regs_slot_err_addr     160    First error address of each slot
regs_slot_err_resp     8      First error response of each slot
=====================  =====  ==================================================

The signals from ms_jobq to ms_regs are listed in the following table.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
jobq_ring_fetch        64     FETCH
jobq_ring_done         64     DONE
jobq_ring_busy         4      STATUS busy
jobq_ring_aborting     4      STATUS aborting
jobq_ring_abort_done   4      Pulse: the ring finished its abort
jobq_ring_done_irq     4      Pulse: record of a descriptor with IRQ written
jobq_start_valid       1      Pulse: a job takes a slot
jobq_start_slot        2      Slot
jobq_start_ring        2      Ring of the job
jobq_start_index       16     Descriptor index
jobq_start_desc        512    Descriptor
jobq_start_status      8      OK, INVALID or ABORTED
jobq_slot_kill         4      Pulse per slot: killed by an abort
jobq_slot_free         4      Pulse per slot: record response returned
jobq_fetch_err_valid   1      Pulse: descriptor fetch error
jobq_fetch_err_ring    2      Ring of the descriptor
jobq_fetch_err_addr    40     Descriptor address
jobq_fetch_err_resp    2      RRESP
jobq_cmpl_err_valid    1      Pulse: completion write error
jobq_cmpl_err_slot     2      Slot of the job
jobq_cmpl_err_addr     40     Record address
jobq_cmpl_err_resp     2      BRESP
=====================  =====  ==================================================

A start with a status other than OK also sets the slot's kill flag. A fetch
error halts the ring named with it, and a completion write error halts the
ring of the slot. The stream input reports a framing error as
llr_frame_err_valid with the slot in llr_frame_err_tag (iterative build only).
ms_dma reports only tile reads and LLR and spill writes on dma_err, never a
descriptor fetch or a completion write.

Every register access is sampled at the end of its setup cycle, so the access
cycle, its write and every pulse it causes run from flops. An address with
bits 1:0 other than zero has no register.

The error log keeps the fields of the most recent error in registers beside
the logged ones, and a clear with a named count below COUNT copies them into
the logged fields. Every COUNT that a cycle can leave is formed from flops,
one for each outcome of a clear and each number of errors from 0 to 4, and
its saturation is decided from the top and low bits of COUNT and the named
count. The error valids and the compare of the named count with COUNT only
select among them, because the valids arrive late from the other units.

ms_jobq keeps its own copy of the valid flag and ring of every slot, set by
jobq_start_valid and cleared by jobq_slot_free as in ms_regs. The start, head
and fetch error outputs and jobq_ring_busy are registered from the next state
of the prefetch queue and the slots, so they keep the cycle timing given below.
Only jobq_ring_abort_done, jobq_start_status and jobq_slot_kill follow
regs_ring_abort within the cycle, and only jobq_slot_free, jobq_ring_done_irq,
jobq_cmpl_err_valid and jobq_cmpl_err_resp follow dma_cmpl_done and
dma_cmpl_resp. The timing constraints give these ports an output budget of
their own.

A grant allocates the tail entry of the prefetch queue and increments FETCH,
and the request reaches ms_dma two cycles later. The fetch sequencer holds one
request at a time. The head entry starts three cycles after its last beat has
landed, which covers the validity check and the record address, once the slot
next in rotation is free. The tile sequencer issues tiles of the started jobs
in start order, at most one every two cycles. It holds the first tile of a
valid FENCE job until the job is the oldest one not completed. A killed job
that uses no stream stops at its next tile, which is sent with EMPTY, KILL and
LAST set. The completion sequencer forms the record of the oldest job in the
cycle before jobq_cmpl_valid rises, keeps it fixed from then on, and has one
record in flight. DONE takes the index after the job whose record was written.

The validity check reads N from word 1 bits 3:0 and M from bit 10 and bits 7:4.
The units behind ms_jobq read M from bits 7:4 alone, which is the whole of M
for every job that starts OK, because such a job has M of 8 or less.

The interface specification gives the outcomes that software sees when
writes, errors and aborts meet (sections 4.6, 8.1, 8.2 and 8.3). The cases
inside ms_jobq are listed in the following table.

==========================================  ====================================
Case                                        Outcome
==========================================  ====================================
Abort write and a start of the ring's job   The job starts ABORTED
Abort write and the forming of its record   The record waits one cycle and
                                            carries ABORTED
Fetch error on an aborted ring's fetch      The entry is dropped and the ring
                                            halts
==========================================  ====================================

3.3 ms_jobq and ms_dma
----------------------

Descriptor fetches are one burst of two beats. ms_jobq allocates the prefetch
entry at the grant and passes its number with the request, and ms_dma writes
each returning beat straight into that entry.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
jobq_fetch_valid       1      Fetch request (valid/ready with dma_fetch_ready)
jobq_fetch_addr        40     64-byte aligned descriptor address
jobq_fetch_entry       2      Prefetch entry
dma_desc_valid         1      Pulse: one returned beat
dma_desc_entry         2      Prefetch entry of the beat
dma_desc_beat          1      Beat 0 holds words 0 to 7
dma_desc_data          256    Beat data
dma_desc_resp          2      RRESP of the beat
jobq_tile_valid        1      Tile command (valid/ready with dma_tile_ready)
jobq_tile_info         18     Tile record
jobq_cmpl_valid        1      Completion write (valid/ready)
jobq_cmpl_addr         40     32-byte aligned record address
jobq_cmpl_data         256    Record
dma_cmpl_done          1      Pulse: completion write response returned
dma_cmpl_resp          2      Its BRESP
dma_end_valid          1      Pulse: both job-end copies taken by write engine
dma_end_tag            2      Slot of that job
dma_end_stats          96     Vectors, clipped count, missing count
dma_wr_busy            4      Per slot: a write of the job awaits its response,
                              or an error of the job is on its way to ms_regs
dma_rd_busy            4      Per slot: a read of the job awaits its data, or
                              an error of the job is on its way to ms_regs
=====================  =====  ==================================================

ms_jobq writes a job's completion record once dma_end_valid has been seen for
it and dma_wr_busy and dma_rd_busy are low for its slot. Both stay high until
an error of the slot has reached its status in ms_regs, which takes one cycle
after the response, or two when a read error takes the error port first, so
that the record of a job whose last response failed carries the error. The
uplink build needs only the LLR copy of the job-end flag, because there is no
spill queue.

In the iterative build the record also waits until llr_apri_busy is low for
the slot (section 3.9).

3.4 ms_dma and ms_tile
----------------------

The vector and channel stores are written bank by bank. A beat is rotated so
that each of its words lands in bank (offset mod 8) at row (offset div 8),
where offset is the word's position in the half.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
dma_vec_wr_en          8      Bank write enables
dma_vec_wr_half        1      Half
dma_vec_wr_row         72     Row per bank, 9 bits each
dma_vec_wr_data        256    Word per bank
dma_chn_wr_en          8      As above for the channel store
dma_chn_wr_half        1
dma_chn_wr_row         64     Row per bank, 8 bits each
dma_chn_wr_data        256
=====================  =====  ==================================================

The read engine takes N and M from the tile's slot, M as word 1 bit 10 above
bits 7:4, and reads each tile into the offsets of section 4. A normal tile is
read as 14 y runs of 12 M words (192 words, 24 beats when aligned, at M = 16)
and one H block of 12 M N words (up to 1,536) with the noise word behind it
at offset 1,536. A RELOAD tile is read from its context tile at CTX_BASE +
6,144 j for N up to 4 or CTX_BASE + 13,824 j for N above 4 (interface
specification, section 6.1), as two blocks: the 12 R records into the
channel half (192 or 768 words) and the 168 y' records into the vector half
(1,344 or 2,688 words). Every run and block is cut into bursts at 16 beats
and at 4 KB, and a run that starts or ends inside a beat reads the whole
beat but writes only its own words.

3.5 Ownership Handshakes
------------------------

Each store (vec, chn, dec) has the same six signals. ms_tile drives
tile_<store>_fill_ready, tile_<store>_drain_valid and tile_<store>_drain_info,
the filler drives <unit>_<store>_fill_done and <unit>_<store>_fill_info, and
the drainer drives <unit>_<store>_drain_done. Parts are used in rotation, so
the filler and the drainer each keep their own part counter, and ms_tile
asserts that the part a filler writes or a drainer reads is the one it owns.

A part passes to the other side in the cycle after a done pulse, and
drain_valid shows the next full part in that cycle. ms_rot takes the record
of a new vector tile and the N, M and APRIORI of its job from copies
registered one cycle before its first issue. At full rate the next vector
tile is shown two cycles before that issue, so the tile switch of ms_rot is
free of bubbles.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
fill_ready             1      The filler's next part is free (dec: the
                              filler holds a part that it has taken and not
                              yet handed over)
fill_done              1      Pulse from the filler: part is full
fill_info              18     Tile record of the fill (with fill_done)
drain_valid            1      The drainer's next part is full (dec: every
                              part of the drainer's next tile is full)
drain_info             18     Its tile record
drain_done             1      Pulse from the drainer: part is free (dec: every
                              part of the tile is free)
=====================  =====  ==================================================

The vector store is handed over run by run. A half holds the 14 symbol runs of
one tile, and each run has its own ownership within the half. The filler gives
the tile record with dma_vec_fill_done once per half, no later than the first
handover of one of its runs, and from then on the half is shown to the drainer
with tile_vec_drain_valid. A run is handed over by its bit of dma_vec_run_done
when every read that writes it has returned, in any order of runs and with any
number of runs in one cycle. dma_vec_run_half names the half of the runs, and
the runs of one cycle belong to one half. The runs of a killed, EMPTY or
RELOAD tile are handed over in the same way, a run without reads at once.
ms_tile shows the runs handed over so far on tile_vec_run_full, and ms_rot
issues the vectors of symbol t only while bit t is set. rot_vec_drain_done
ends the drain of the half, and the half is free again only once it is drained
and every one of its 14 runs has been handed over, so a tile that is killed
before its reads return holds its half until they have. Every write and every
read of the vector store names its run (dma_vec_wr_sym and rot_vec_rd_sym),
and ms_tile asserts that the filler writes only runs it still owns and that
the drainer reads only runs handed over. The added signals are listed in the
following table.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
dma_vec_wr_sym         4      Run of the words written with dma_vec_wr_en
dma_vec_run_done       14     Pulse per run: every read of run t returned
dma_vec_run_half       1      Half of the runs in dma_vec_run_done
tile_vec_run_full      14     Runs of the drainer's half handed over
rot_vec_rd_sym         4      Run of the row read with rot_vec_rd_en
=====================  =====  ==================================================

ms_dma gives the record of a vector half in the cycle after it finds the half
free, before the first read of the tile, with the kill bit as known then. Kills
and read errors that come later reach ms_rot through the slot flags. The vector
queue reads the 14 runs in symbol order, and every read of a run writes words
of that run only. The tag entry of each read names its half and run, and the
queue counts the bursts in flight. A run is handed over two cycles after the
last write of its bursts, once every burst of it has been issued. The runs that
a kill leaves unread, and every run of a killed or EMPTY tile, are handed over
without reads. The y' records of a reloaded tile are read as one block, because
the error address of a job names a burst of that block. Its bursts can cross
runs, so its 14 runs are handed over together once the last burst has returned,
and each beat names the run of its record. A beat holds one record for N up
to 4 (vector r in row r) and half of one for N above 4 (vector r in rows 2 r
and 2 r + 1). After a read error in the tile the remaining runs wait for the
slot's kill flag, so that ms_rot sees the kill before it can read a run that
holds failed beats.

The queue takes its next tile once every read of the current one has been
issued, so the reads of two tiles, one in each half, can be in flight. ms_tile
moves its fill pointer to the next half at dma_vec_fill_done and raises
tile_vec_fill_ready once that half is free, while the runs of the half just
recorded are still handed over. The queue counts the bursts in flight by half
and run, and when runs of both halves are ready, those of the older half go
first. A half becomes free only at the first launch of the tile before it,
so a tile that waited for every run of the tile before it would start its
reads late whenever those runs returned after that point. At N = 4, M = 16 a
tile's reads (336 beats of y and the 97 beats of H that share the read
channel with them) take nearly a tile time at 200 cycles of read latency, so
that wait would leave almost no room for a longer latency.

The vector queue also issues its bursts no faster than the read channel can
return them, one beat a cycle. The reads of a tile then fall due in run
order, so the early runs land first even where the memory serves its due
reads in any order across IDs.

The read engine gives the vector queue priority over the channel queue, whose
reads run a tile or more ahead, so that early symbols land first. A vector
burst waits while the vector queue is a full burst ahead of the read channel,
and the channel queue can take the grant then. Descriptor fetches keep their
turn in the round robin.

ms_rot registers the bit of tile_vec_run_full for the symbol of its next
vector every cycle and issues a vector only while the registered bit is set,
so a run that lands just in time costs one cycle and no run bit reaches a
store read enable through logic. The register is cleared in the cycle of
rot_vec_drain_done, because in the cycle after it the store still shows the
runs of the old half. The next tile issues two cycles after drain_done at
the earliest, by when the bit is that of the new half. Markers and passes 1
to N - 1 of a PERMUTE vector wait for no run, because a marker reads no
vector and a later pass follows a pass 0 whose run was handed over.

The decomposition store is filled part by part and drained tile by tile. A
tile owns the number of parts given in section 4, the last of which ms_sqrd
hands over with PART_LAST set. ms_sqrd takes the parts of a tile with
sqrd_dec_fill_take before its first write to any of them, all parts of a wide
tile at once and the parts of a PERMUTE tile one at a time, and hands each
part over with its own sqrd_dec_fill_done in part order. ms_tile asserts that
every part taken is free and that ms_sqrd writes only parts it has taken.
The store shows a tile to ms_rot once every part from its drain pointer up to
and including the first part with PART_LAST is full. tile_dec_drain_info is
the record of that last part and tile_dec_drain_part the first part of the
tile. rot_dec_drain_done frees all of the tile's parts at once and moves the
drain pointer past them, whatever the kill bit of the records. The added
signals are listed in the following table.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
tile_dec_drain_part    4      First part of the tile shown on drain_valid
tile_dec_freed         3      Parts freed, 0 to 4, in the cycle after
                              rot_dec_drain_done and 0 otherwise
sqrd_dec_fill_take     1      Pulse: ms_sqrd takes the next parts in
                              rotation
sqrd_dec_fill_count    3      Parts taken with sqrd_dec_fill_take, 1, 2 or 4
=====================  =====  ==================================================

ms_sqrd works ahead of ms_rot with one fill pointer. It writes every Q^H row
and R record of a decomposition at the end of that decomposition, and it
counts the parts it has taken less tile_dec_freed to know how many parts are
held. It may take the parts of a later tile while parts of earlier tiles are
still open, and write any part that it holds, but it hands the parts over in
the order taken.

ms_tile keeps a take pointer beside the fill pointer. A take covers
sqrd_dec_fill_count parts from the take pointer and counts only if it asks for
one to four parts and every one of them is free. The parts become ms_sqrd's
in the next cycle, so its first write to them and its first fill_done come one
cycle after the take at the earliest. Any other take is ignored and moves
nothing, so a filler that miscounts can never take a part that is still full,
and the bound checker flags it. A part freed by rot_dec_drain_done can be
taken from the cycle in which tile_dec_freed counts it.
tile_dec_fill_ready is high while ms_sqrd holds a part taken and not yet
handed over. ms_sqrd has no need of it, because it counts its own parts.

3.6 Store Read and Write Ports
------------------------------

The store ports have two cycles of read latency. ms_tile registers the read
data of each port after its half or part select, and the register holds its
value until the next read of that port. The drain records also leave ms_tile
from registers. The table lists the ports and their owners.

A read of the decomposition store names its first part and one address for
all of its lanes. Lane g of a Q^H read (bit g of rot_q_rd_en) reads part
(rot_q_rd_part + g) mod 12 and loads word g of tile_q_rd_data, and lane j of an
R read does the same for rot_r_rd_en and tile_r_rd_data. Each lane keeps its
word until that lane is read again, so a read of one lane leaves the words of
the others unchanged. A first part of 12 or above reads no RAM and loads zero
into the lanes read. ms_rot reads the lanes that the tile has (section 4), so
a PERMUTE pass or a one-part tile reads lane 0 alone.

=====================  =====  ==================================================
Port                   Width  Use
=====================  =====  ==================================================
sqrd_chn_rd_en         1      ms_sqrd reads a channel half
sqrd_chn_rd_half       1
sqrd_chn_rd_row        64     Row per bank
tile_chn_rd_data       256    Word per bank
sqrd_q_wr_en           1      ms_sqrd writes Q^H, one layer of one subcarrier
sqrd_q_wr_part         4
sqrd_q_wr_addr         6      4 i + k, i the decomposition's row in its part
sqrd_q_wr_data         256    Q^H[k][m] in word m
sqrd_r_wr_en           1      ms_sqrd writes one R record
sqrd_r_wr_part         4
sqrd_r_wr_addr         4      Row i of the decomposition in its part
sqrd_r_wr_data         512    R record
rot_vec_rd_en          1      ms_rot reads a vector half
rot_vec_rd_half        1
rot_vec_rd_row         72
tile_vec_rd_data       256
rot_q_rd_en            2      ms_rot reads one layer of Q^H, bit g from part
                              (rot_q_rd_part + g) mod 12
rot_q_rd_part          4
rot_q_rd_addr          6
tile_q_rd_data         512    Part + g in bits 256 g + 255 to 256 g
rot_r_rd_en            4      ms_rot reads one R record, bit j from part
                              (rot_r_rd_part + j) mod 12
rot_r_rd_part          4
rot_r_rd_addr          4
tile_r_rd_data         2048   Part + j in bits 512 j + 511 to 512 j
=====================  =====  ==================================================

3.7 Search Pipeline
-------------------

ms_rot launches at most one vector every 4 cycles for N up to 4 and every 8
cycles for N above 4, at every M. A launch is a single-cycle
pulse that carries the whole vector. ms_span searches a vector of up to four
layers (and a marker) in split mode and answers with 16 leaves a cycle in four
consecutive cycles, and a vector of more than four layers in joined mode with
8 leaves a cycle in eight consecutive cycles (section 5.7). ms_llr answers
with the whole LLR vector in a single-cycle pulse. From launch to ms_pack the
latencies are fixed (table below) and nothing stalls.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
rot_vec_valid          1      Pulse: one vector or tile marker
rot_vec_marker         1      Tile marker, no data
rot_vec_info           18     Tile record
rot_vec_index          8      Vector in tile, 12 t + sc
rot_vec_pass           2      Pass rho of a PERMUTE vector, 0 otherwise
rot_vec_pass_last      1      Last pass of the vector (1 for a normal vector
                              and a marker)
rot_vec_y              320    Sixteen 20-bit y' values, level l at 20 l
rot_vec_r              2048   R record of the subcarrier, the 512-bit record
                              in bits 511:0 for N up to 4
span_leaf_valid        1      One group of leaves
span_leaf_group        3      Group, 0 to 3 (split) or 0 to 7 (joined)
span_leaf_x            640    Per lane, per lane level: 5-bit odd symbol, lane
                              j level l at 40 j + 5 l
span_leaf_dist         320    20-bit distance per lane
span_leaf_ok           16     Slot of the lane below the leaf count
span_vec_marker        1      Side-band held with each group: tile marker
span_vec_joined        1      Side-band: the vector was searched joined
span_vec_info          18     Tile record
span_vec_index         8      Vector in tile
span_vec_pass          2      Pass, held with each group like the record
span_vec_pass_last     1      Last pass
span_vec_side          65     R record fields of ms_llr (table below)
llr_vec_valid          1      Pulse: one LLR vector or tile marker
llr_vec_marker         1
llr_vec_info           18
llr_vec_index          8
llr_vec_llr            512    LLR of position k, bit b at 8 (8 k + b)
llr_vec_clip           64     Extrinsic value was limited by the clip level
llr_vec_miss           64     Bit had no counter-hypothesis
llr_vec_perm           24     Codeword layer of position k at 3 k
=====================  =====  ==================================================

The 16 lanes of the leaf bus carry the leaves as follows. In split mode lane
j of group g is slot 16 g + j with its levels 0 to 7 at lane levels 0 to 7.
In joined mode lanes j and 8 + j (j from 0 to 7) of group g both belong to
slot 8 g + j: lane j carries levels 0 to 7, lane 8 + j carries levels 8 to 15
at lane levels 0 to 7, and both carry the leaf's distance and its ok bit. Lane
levels at or above 2N carry symbol 0 and a lane of a marker has ok low.

ms_llr reads span_vec_joined with every group. A split vector ends with group
3 and a joined vector with group 7, and its LLR vector leaves a fixed time
after that last group in both modes, so outputs keep launch order. The
fields of positions N and above of llr_vec_llr, llr_vec_clip and
llr_vec_miss are zero. A marker is never joined.

ms_span takes levels 0 to 7 of rot_vec_y and bits 511:0 of rot_vec_r for N up
to 4 and all 16 levels and bits 1,279:0 for N above 4. It keeps the side band
of each launch in a 16-entry queue and holds it on its outputs for the groups
of the vector. Of the R record only the fields that ms_llr reads are kept,
packed into span_vec_side as listed in the following table. PERM holds the
codeword layer of position k in bits 3 k + 2:3 k, taken from the 2-bit fields
of the 512-bit record (zero-extended) for N up to 4 and from the 3-bit fields
of the 8-layer record above, with zero in the fields of positions N and
above.

=====  =====  =====  ==========================================================
Field  LSB    Bits   Source in the R record (section 5.5)
=====  =====  =====  ==========================================================
SIG2   0      20     SIG2
IMANT  20     11     NOISE field MS_NW_IMANT, mantissa of 1/sigma^2
IEXP   31     5      NOISE field MS_NW_IEXP, exponent of 1/sigma^2
EXP    36     5      EXP, block exponent s
PERM   41     24     PERM, 3 bits per position
=====  =====  =====  ==========================================================

ms_rot gives every launch a slot of 4 cycles, or of 8 cycles for a vector of
more than four layers. A marker and each pass of a PERMUTE vector take a slot
of 4 cycles. N and M (the 5-bit field of word 1 bit 10 and bits 7:4) come from
the descriptor of the tile's slot. The reads of a slot are listed in the
following table, phase 0 being the issue.

======  ====================================================================
Phase   Reads
======  ====================================================================
0       y words 0 to 7 of the vector, Q^H layer 0
1       y words 8 to 15 when the vector has more than 8 words, Q^H layer 1
2       Q^H layer 2
3       Q^H layer 3, R record
4 to 7  Q^H layers 4 to 7 (8-cycle slots only)
======  ====================================================================

Layer k of Q^H is read from row 4 sc + (k mod 4) of the tile's part
2 (k div 4) and the part after it (rot_q_rd_en 11), or from the one part of a
tile of one part and of a PERMUTE tile (rot_q_rd_en 01). The R record is read
from part 0 alone for N up to 4 (rot_r_rd_en 0001) and from all four parts for
N above 4 (1111). Bits 2,047:512 of rot_vec_r are zero for N up to 4, and
bits 2,047:1,280 for N above 4, whatever the store holds there. The
last slot of a tile gives rot_vec_drain_done in phase 1 and rot_dec_drain_done
in its last phase. The launch leaves MS_ROT_LATENCY (16) cycles after its
issue, or MS_ROT_LATENCY8 (20) for an 8-cycle slot, so a launch never passes
the one before it. At full rate consecutive launches are 4 cycles apart, and 8
cycles apart when the later one is a vector of more than four layers.

ms_pack holds MS_PACK_SLOTS vectors. ms_rot keeps a credit counter that
starts at MS_PACK_SLOTS, takes a credit when it issues the reads of a vector
(markers included), MS_ROT_LATENCY or MS_ROT_LATENCY8 cycles before the
launch, and gets one back on each pack_credit pulse. The credit loop,
together with a run held in ms_pack (section 3.8), must stay within 32 vector
times, which is 128 cycles at N up to 4 and 256 cycles above. The loop and
its 32 entries are the same for both vector intervals, because a run is 12
vectors at every N.

A launch of a vector of up to four layers or of a marker comes at least
MS_SPAN_SPLIT_GAP cycles after the last launch of a vector of more than four
layers, because the split search uses the lower half from the launch on,
while a joined vector reaches it only after the upper half. ms_rot holds the
issue of such a launch until MS_SPAN_SPLIT_GAP + MS_ROT_LATENCY8 -
MS_ROT_LATENCY cycles after the issue of the last 8-cycle slot, so the
reads keep their phase and, at full rate, the first split launch comes
exactly MS_SPAN_SPLIT_GAP cycles after the joined one instead of 4. The
change from split to joined needs no wait. The latencies are listed in the following
table. A marker occupies four group cycles in ms_span with span_leaf_ok low,
and ms_llr also accepts a marker of one group. apri_vec_llr is sampled in the
cycle of group 0.

=============================================  ==================================
Interval                                       Cycles
=============================================  ==================================
rot_vec_valid to span_leaf_valid of group 0    MS_SPAN_LATENCY (35, split),
                                               MS_SPAN_LATENCY8 (66, joined)
Last group to llr_vec_valid                    13 (16 in the iterative build)
Joined launch to the next split launch         MS_SPAN_SPLIT_GAP (39) at least
=============================================  ==================================

3.8 Write Engine and Errors
---------------------------

ms_pack hands runs to the write engine as beats. A beat carries its 32-byte
aligned address and strobes, and the job-end flag follows the job's last beat
as an entry of its own.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
pack_wr_valid          1      Beat or job end (valid/ready)
pack_wr_end            1      Entry is the job-end flag
pack_wr_first          1      First beat of a run
pack_wr_last           1      Last beat of a run
pack_wr_tag            2
pack_wr_addr           40     Beat address, 32-byte aligned
pack_wr_data           256
pack_wr_strb           32
pack_wr_stats          96     With pack_wr_end: vectors, clipped, missing
dma_err_valid          1      Pulse: read or write error of a job
dma_err_code           3      Error log code
dma_err_tag            2
dma_err_addr           40     Burst address
dma_err_resp           2      Response
=====================  =====  ==================================================

ms_pack puts the LLRs of layer position k (k below N) at codeword layer
perm_k, read from bits 3 k + 2:3 k of llr_vec_perm, and ignores the fields
of positions N and above. A vector then holds N Q bytes in codeword order,
byte n Q + b for bit b of layer n, up to 64 bytes at 8 layers of 256-QAM. It
is placed after the vector before it in the same run. From any byte offset
it touches at most three beats, and the beats that it completes leave one a
cycle. A run of 12 vectors is at most 768 bytes, or 25 beats when it starts
on the last byte of a beat. ms_pack sends a run as one sequence from
pack_wr_first to pack_wr_last whatever its length, and the write queue cuts
it into bursts at 16 beats and at 4 KB pages. At one vector every 8 cycles
above 4 layers the load stays at 8 bytes a cycle, as at 4 layers.

The spill queue from ms_rot (rot_spill_*) has the same format as the LLR queue.
Each queue holds 32 beats and 8 bursts, and a burst is offered once its last
beat is queued. The write data moves one beat a cycle with one idle cycle
between bursts, so the spill of an 8-layer tile (12 R records of 8 beats at
the tile start, then y' runs of 24 beats) passes at 8 beats in 9 cycles or
better, and the queue formats need no change for it.
In the iterative build ms_pack holds a job's job-end entry until the
extrinsic stream has passed every frame of the job, so that a job completes
only after its frames.

ms_rot can stop issuing inside a run when the job is killed (for example
while it waits for a-priori words) and then ends the tile with a marker. The
output buffer of ms_pack therefore releases the first vector of a run only
once the run's last vector or a marker is held. The kill flag of a slot stays
set until the slot takes its next job, so a run cut short by a marker is seen
as killed at its first vector and is dropped whole, counts included. ms_pack
samples the flag once per run, in the cycle before it places the run's first
vector.

ms_pack hands none of the runs of a STREAM_OUT job to the write engine. It
counts the job's vectors as they enter the stream, as the interface
specification defines (section 9.2). The stream buffer holds one vector and
one beat (72 bytes) and takes the next vector once its bytes fit, so a frame
of 21 N Q beats leaves at one beat a cycle when extr_tready stays high.

3.9 Spill, Reload and A-Priori Input
------------------------------------

In the iterative build ms_rot is the source of the spill queue. For a tile of a
SPILL job that is not killed, it writes each of the tile's 12 R records as one
run and each vector's y' record, at the context addresses of the interface
specification (section 6.1). The y' records of one symbol form one run. The
formats depend on N as listed in the following table, with byte offsets from
the tile's context base.

==================  ===========================  ===============================
Entry               N up to 4                    N above 4
==================  ===========================  ===============================
Tile stride         6,144 bytes                  13,824 bytes
R record run        2 beats at 64 sc             8 beats at 256 sc
y' record           1 beat at 768 + 32 i         2 beats at 3,072 + 64 i
y' run of symbol t  12 beats                     24 beats
==================  ===========================  ===============================

Here i = 12 t + sc. Level l of y' goes to word l mod 8 of beat l div 8,
sign-extended, and the words of levels 2N and above are zero. The R record of
subcarrier sc is queued with the vector (0, sc), and a run is queued whole. ms_rot queues one job-end entry
for every job, SPILL or not, after the job's last spill beat, so that ms_dma
can pair it with the LLR copy. An issue that would queue a spill run waits
until the spill buffer of ms_rot has room for it, as a vector waits for an
output credit.

ms_rot forms the entries at the launch of each vector, from the y' and R
record that it sends to ms_span. The entries of a tile leave in launch order,
so R records 0 to 11 come first and the R record of subcarrier 11 precedes the
y' run of symbol 0. The job-end entry follows the final launch (vector 167 or
a marker) of the job's last tile, EMPTY or killed ones included. A tile killed
part way through still queues the whole runs of the vectors launched before
the kill, which the write engine drops because the job is killed, but never
part of a y' run. The spill buffer keeps every record at the size of eight
layers. It holds 32 y' records, 16 R records and 16 entries of runs and job
ends. Its room is taken at the issue and returned as
each record leaves. While dma_spill_ready stays high the buffer never holds
back an issue at either interval. The tightest case is the first tile of N up
to 4 behind a SPILL tile of more than four layers, where up to 11 R records of
the new tile wait behind the last y' run of 24 beats of the tile before.

On a RELOAD tile the channel half holds the 12 R records, which ms_sqrd copies
into the decomposition parts of the tile (an 8-layer record split over four
parts as in section 4), one per interval. ms_rot reads no Q^H and takes y'
from the vector half. The y' record of vector i = 12 t + sc is read as a
vector of 8 words at word 8 i (N up to 4, row i of the eight banks) or of 16
words at word 16 i (N above 4, rows 2 i and 2 i + 1), in phases 0 and 1 like
received words, and level l is bits 19:0 of word l. It is kept with the R
record until the launch. The launch latency does not change, and the vector
half of a reloaded tile is freed in phase 1 of its last slot like any other.

The a-priori input (ms_llr_apri_in) is placed in ms_top beside ms_llr. It
takes the a-priori stream and unpacks each frame into one 512-bit word per
vector, layer n bit b at bit 8 (8 n + b), in a buffer of two frames (336
words behind the one-read one-write RAM wrapper, written whole, 172 kbit).
Bytes of layers at or above N and of bits at or above Q are zero. Its read
data is used only in the cycle after a read, so the wrappers of its banks
keep no hold register. It learns the order of frames from the tile commands
that ms_jobq hands to ms_dma.
Every tile of an APRIORI job that is not EMPTY owns one frame (interface
specification, section 9.1). The first tile of such a job queues the job's
frame format, and each owning tile adds one to the frames owed to its slot.
The queue holds one entry per slot.

A frame is taken in the buffer entry of its sequence number modulo 2, and it
may start only when the tile two frames back has had its last launch read. The
beats of a frame go through a two-entry queue to the unpacker, which completes
at most one vector word per cycle. At N Q of 8 or more a beat is taken every
cycle, so apri_tready stays high within a frame at the full rate, which is 4
beats per vector at N up to 4 and 8 beats per vector of 8 layers of 256-QAM.
At N Q below 8 a beat that holds more than one vector is kept for one cycle
per vector.

ms_rot issues a vector of an owning tile only when its a-priori word is on
chip, and a killed tile's marker needs none. The input reads the word of every
launch of such a tile MS_SPAN_LATENCY - 2 cycles after the launch, or
MS_SPAN_LATENCY8 - 2 cycles for a vector of a job with N above 4, so that it
is on apri_vec_llr in the cycle of the launch's group 0, and it drives zero
for every other launch. The launches wait in one queue of 16 in launch order.
Their reads stay in that order because MS_SPAN_SPLIT_GAP must exceed
MS_SPAN_LATENCY8 - MS_SPAN_LATENCY, which the leaf bus needs anyway. Each pass
of a PERMUTE vector reads the vector's word again. Only a launch with
rot_vec_pass_last counts as the vector's launch, so the final launch of a tile
is the last pass of vector 167 (or its marker) and rot_apri_next pulses only
there. A frame's buffer is freed when the frame has been taken from the stream
and the tile's last launch (vector 167 or its marker) has been read. The frame
of a tile that ms_rot ended as killed is still taken from the stream, and its
words are never read. The vectors of a frame cut short by an early TLAST that
were not received are never counted in llr_apri_avail, so ms_rot waits until
the kill reaches it and ends the tile with a marker.

llr_apri_busy is high for a slot while a frame owed to its job has not been
taken whole. ms_jobq holds the job's completion record while it is high, as
for dma_rd_busy, so that an aborted job completes only after its frames have
been passed (interface specification, section 8.2) and a slot is never reused
while frames of its previous job are owed.

The signals of the a-priori input are listed in the following table.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
jobq_tile_valid        1      Tile commands, taken when dma_tile_ready is high
jobq_tile_info         18     Their tile records
rot_vec_valid          1      Launches, as sent to ms_span (section 3.7)
rot_vec_marker         1
rot_vec_info           18
rot_vec_index          8
rot_vec_pass_last      1
rot_apri_next          1      Pulse from ms_rot: the final issue (last pass
                              of vector 167, or a marker) of a tile that
                              owns a frame
llr_apri_avail         8      Vectors of the head frame on chip, 0 to 168.
                              The head frame is the oldest one whose tile
                              ms_rot has not finished issuing. The count
                              reflects rot_apri_next from the second cycle
                              after it.
apri_vec_llr           512    A-priori word of the vector in its group 0 cycle
llr_frame_err_valid    1      Pulse: framing error of the job in the next field
llr_frame_err_tag      2
llr_apri_busy          4      Per slot: a frame owed to the job is not yet taken
=====================  =====  ==================================================

ms_rot issues vector i of a tile that owns a frame only when i is below
llr_apri_avail. The signals added to ms_rot for the iterative build are
listed in the following table. In the uplink build the spill outputs are idle
and the a-priori inputs are ignored.

=====================  =====  ==================================================
Signal                 Width  Meaning
=====================  =====  ==================================================
rot_spill_valid        1      Spill queue entry (valid/ready with
                              dma_spill_ready), format of the LLR queue
rot_spill_end          1      Entry is the job-end flag
rot_spill_first        1      First beat of a run
rot_spill_last         1      Last beat of a run
rot_spill_tag          2
rot_spill_addr         40
rot_spill_data         256
rot_spill_strb         32     All ones for a beat, zero for the job end
rot_spill_stats        96     Zero
llr_apri_avail         8      From the a-priori input
rot_apri_next          1      To the a-priori input
=====================  =====  ==================================================

3.10 Layer-Permutation Mode
---------------------------

A tile of a PERMUTE job (PERMUTE in its record) runs as follows. ms_sqrd
computes 12 N decompositions, decomposition d = N sc + rho for subcarrier sc
and root layer rho, one per 48-cycle interval, from the same channel half.
Decomposition d is written to row i = d mod 12 of the tile's part j = d div
12, so the tile fills N parts. ms_sqrd decides the part count once, when it
takes the channel half: one part if the tile is killed (kill bit or slot kill
flag) or EMPTY at that moment or has no PERMUTE, otherwise N. A kill that
arrives later never changes the count. ms_sqrd takes each part with the first
decomposition that it admits into it (sqrd_dec_fill_take with a count of 1),
only while fewer than MS_DEC_PARTS parts are held, so parts alone limit how
far ahead of ms_rot it runs.

ms_rot searches each vector (t, sc) of a PERMUTE tile as N launches in
consecutive 4-cycle slots, pass rho = 0 to N - 1. Pass rho reads the vector's
y words and the Q^H rows and R record of decomposition N sc + rho, in part
(tile_dec_drain_part + d div 12) mod 12. Every launch condition (tile shown
by both stores, run of the vector handed over, output credit, a-priori word
on chip) is checked once, before pass 0, and the credit is taken once per
vector. The kill flag is tested only before pass 0, so a vector is always
searched whole or not at all. Each launch carries rot_vec_pass and
rot_vec_pass_last, and rot_vec_index is the same on every pass. A PERMUTE
tile therefore takes 168 N vector slots. A killed PERMUTE tile sends its
single marker as any killed tile does.

ms_rot keeps its own copy of the next tile's first part, which it predicts
from the part count of the tile it holds (section 4: 1, 2 or 4 parts by N and
M, N parts for PERMUTE), so that the part number of its store reads leaves a
register. The prediction fails only after a tile of more than one part that
was killed before its first vector, because ms_rot cannot tell whether
ms_sqrd gave that tile one part or all of them. The next tile then starts one
cycle later, from tile_dec_drain_part. An EMPTY tile always has one part. The decomposition store ends a tile
at its fourth part if no part up to it carries PART_LAST, so a faulty filler
cannot hang the drain, and the bound checker reports such a tile.

ms_span searches every pass with the root rule of section 5.7 and passes
span_vec_pass and span_vec_pass_last on with the side band. ms_llr merges the
minima of the N passes of a vector (section 5.8) and sends one LLR vector
after the last pass, at the latency of the normal mode counted from that
pass's group 0. The vector's LLRs are already in layer order, and
llr_vec_perm is the identity (perm_k = k), so ms_pack handles the vector as
any other. Credits, vector indices and statistics count vectors, never
passes.

4 Stores and Ownership
======================

ms_tile holds three stores. The vector store has two halves of 336 rows by 8
banks of 32 bits (2,688 words, enough for 168 vectors of 16 ports). A tile's y
runs (or its y' records on reload) are packed one after another, so the run of
symbol t starts at word 12 M t and vector (t, sc) occupies words (12 t + sc) M
to (12 t + sc) M + M - 1. A vector of 16 ports is read in two cycles. On
reload each y' record takes 8 words at word 8 (12 t + sc) for N up to 4, and
16 words at word 16 (12 t + sc) for N above 4. The channel store has two
halves of 193 rows by 8 banks (1,537 words). It holds the 12 channels at word
sc N M + m N + n (port m, layer n) and the noise word at word 1,536. On reload
it holds the 12 R records at word 16 sc (16 words, N up to 4) or 64 sc (64
words, N above 4), and the noise word is taken from the records.

The decomposition store has twelve parts. Each holds 12 decompositions, Q^H as
48 rows of 256 bits and the R records as 12 rows of 512 bits (row i). The
parts that a tile takes are given in the following table. The count is fixed
when ms_sqrd takes the channel half.

===========================================  =====
Tile                                         Parts
===========================================  =====
Killed or EMPTY when ms_sqrd takes it        1
PERMUTE (N up to 4, M up to 8)               N
N up to 4, M up to 8                         1
N up to 4, M from 9 to 16                    2
N from 5 to 8                                4
===========================================  =====

A RELOAD tile takes the parts of a normal tile of its N and M. In a tile of
one, two or four parts, decomposition sc keeps its Q^H entry (k, m) in part
j = 2 (k div 4) + (m div 8) of the tile, row 4 sc + (k mod 4), word m mod 8,
so the tile's parts hold the column groups of 8 ports and the row groups of 4
layers. Its R record of 512 bits (N up to 4) is row sc of part 0, and its
8-layer R record of 2,048 bits (N above 4) is split into four words of 512
bits, word j in row sc of part j. ms_rot reads two parts side by side for
Q^H and four for the R record, and uses the words of the parts that the tile
has. A PERMUTE tile keeps decomposition d in row d mod 12 of its part d div 12
(section 3.10), one part wide.

The read engine fills the vector and channel stores. It hands a channel half
over when every read of the channel queue for the tile has returned, and a
vector half run by run (section 3.5). ms_sqrd drains the channel store and
fills the decomposition store. ms_rot drains the vector and decomposition
stores. A part of the channel or decomposition store, and a run of the vector
store, is owned by exactly one of filler and drainer or by neither.

Each half of each bank is a RAM of its own, and so are the Q^H and the R
records of each part. The filler and the drainer work on one vector half at
the same time, so the vector RAMs have a read port and a write port
(ms_ram_1r1w). A word of the vector store belongs to one run, so the two ports
never address one word in the same cycle. At M = 16 the 14 runs of 192 words
fill a half exactly, run t in rows 24 t to 24 t + 23 of every bank. The
channel and decomposition RAMs keep one port (ms_ram_1rw), because their
filler and drainer never share a half or part.

Every store RAM holds more than 4,096 bits, so in a layout build the wrapper
tiles it with the ASAP7 macros of the following table, the cheapest tiling of
footprint and pin access among the macros that the layout configuration
lists. The vector RAMs need a read and a write port, which only the
fakeregfile macros have. The wrapper never takes fakeregfile_128x64, whose
left-edge pins the router cannot reach cleanly beside the macro's own supply
straps.

=================  =========  ======  =====  ==================================
RAM                Words      Bits    Count  Macros per RAM
=================  =========  ======  =====  ==================================
Vector bank half   336        32      16     6 fakeregfile_64x64, 32 bits used
Channel bank half  193        32      16     1 fakeram7_256x32
Q^H part           48         256     12     1 fakeram7_64x256
R record part      12         512     12     2 fakeram7_64x256 side by side
=================  =========  ======  =====  ==================================

The stores therefore hold 96 fakeregfile_64x64, 16 fakeram7_256x32 and 36
fakeram7_64x256 macros. The R record parts use 12 of the 64 rows of their
macros, because no listed single-port macro is shallower at 256 bits or
more. Two rows of a vector bank could share one macro word under the write
mask, which would save half of the vector macros, but at an M that is not
a multiple of 4 a run boundary falls between the two rows, so the filler and
the drainer could write and read one macro word in the same cycle. The
macros do not define that case, so each vector row keeps a macro word of its
own.

4.1 Ownership Module
--------------------

The ownership of every store is kept by one module, ms_tile_own, with one
instance per store. Its parameters are listed in the following table.

==========  ====  ====  ====  ===============================================
Parameter   vec   chn   dec   Meaning
==========  ====  ====  ====  ===============================================
PARTS       2     2     12    Halves or parts in rotation
RUNS        14    0     0     Runs per part handed over one by one, 0 for a
                              part handed over whole
TILE_DRAIN  0     0     1     1 drains the parts of a tile together
FILL_TAKE   0     0     1     1 lets the filler take parts with fill_take and
                              fill_count, 0 gives it the free part at its
                              fill pointer
==========  ====  ====  ====  ===============================================

With FILL_TAKE at 0 the filler gets each part as its fill pointer reaches it
free, one at a time in rotation. With FILL_TAKE at 1 the parts stay free until
the filler takes them, one to four at once from a take pointer of its own,
and only if every one of them is free (section 3.5). In both cases the filler
hands the parts over one at a time in rotation. With TILE_DRAIN at 0 the
drainer takes the parts one at a time as well, and with TILE_DRAIN at 1 it
takes the parts from its pointer up to the first part marked PART_LAST, at
most four, once all of them are full. The fill pointer moves on at every
fill_done. With RUNS above 0 a run pulse on run_done names its part on
run_part, so the filler can hand over the runs of an earlier part while it
fills the next one. A done pulse counts only while the pulsing side owns the
part or run, so a protocol fault cannot give one part or run to both sides.
The bound checker flags such a pulse. Each part is in one of the states of the
following table.

========  ===========================================  ========================
State     Owner                                        Entered
========  ===========================================  ========================
FREE      Neither                                      At the drain, or at the
                                                       last run of a DRAINED
                                                       part
FILLING   Filler                                       When the fill pointer
                                                       reaches a FREE part,
                                                       or by a take
FULL      Filler for the runs not handed over          At fill_done
DRAINING  Drainer for the runs handed over, filler     When the drain side
          for the others                               takes a FULL part
DRAINED   Filler for the runs not handed over          At a drain while runs
                                                       remain
========  ===========================================  ========================

With RUNS at 0 a part counts as handed over whole at fill_done, so DRAINED
never occurs. The drain record, the drain valid of a tile drain and the runs
of the drainer's half are registered from the next state of every part, so
the drainer sees its next part in the cycle after a done pulse, and the
timing of section 3.5 is kept.

4.2 Vector Store Runs
---------------------

Each vector half keeps one bit per run, set by its bit of dma_vec_run_done
while dma_vec_run_half names the half, and cleared when the half becomes FREE.
The filler owns every run of a FILLING half and the runs whose bits are clear
in a FULL, DRAINING or DRAINED half. The drainer owns the runs whose bits are
set while the half is DRAINING. tile_vec_run_full is the set of bits of the
drainer's half and shows a run in the cycle after its pulse.

tile_vec_fill_ready is high while the filler's half is FILLING, so from the
cycle in which the filler finds the half free until dma_vec_fill_done. The
filler may write the half from then on, before and after its record, into
every run not yet handed over. The fill pointer moves on to the next half at
fill_done, so the filler can hold two halves, the one it fills and the one
whose record it has given and whose runs it still hands over. It may write
both in any order, and a beat of a killed tile may still land in its half
after the drain, in a run not yet handed over. A run pulse counts only for a
half whose record has been given, in an earlier cycle or in the cycle of the
pulse, and only for a run not yet handed over. Any other pulse is ignored,
and the bound checker flags it. The events of a half are listed in the
following table.

================================  =============================================
Event                             Result
================================  =============================================
dma_vec_fill_done                 The half is FULL and shown on drain_valid in
                                  the next cycle once it is the drainer's half.
                                  The fill pointer moves to the next half, and
                                  fill_ready is low until that half is free
Bit t of dma_vec_run_done, with   Run t passes to the drainer side, and several
dma_vec_run_half naming the half  runs may pass in one cycle
rot_vec_drain_done, runs remain   The half is DRAINED (a killed tile) and the
                                  drain pointer moves on
rot_vec_drain_done, no run left   The half is FREE
Last run of a DRAINED half        The half is FREE
================================  =============================================

5 Arithmetic
============

The arithmetic below is the contract between the RTL and the reference model.
Every value is an integer. ">>" is an arithmetic shift right (floor), "<<" a
shift left, "rnd(v, s)" is (v + 2^(s-1)) >> s for s > 0 and v for s = 0, and
"sat_w(v)" clamps v to the w-bit signed range. Any order of evaluation that
gives the same integers is allowed.

5.1 Input Scaling and Block Exponent
------------------------------------

Let P be the PAM size per real axis (2, 4, 8, 16) and A the modulation's
lattice scale MS_SCALE_x, which is round(2^16 a) with a the NR normalization
(1/sqrt 2, 1/sqrt 10, 1/sqrt 42, 1/sqrt 170). Constellation points are handled
as odd integers x on each axis, so a·x is the unit-energy symbol.

For one subcarrier, with H entries h (16-bit I and Q) and sigma the field
MS_NW_SIGMA of the RB's noise word (interface specification, section 6.1):

* p = h·A for every real and imaginary part of every H entry, and
  ps = (sigma·A) >> 4.
* mx = the largest of abs(p) over all parts and ps.
* The block exponent is s = max(0, msb(mx) - 11), with msb(v) the index of the
  highest set bit and s = 0 when mx = 0.
* The normalized inputs are hn = rnd(p, s) and sn = rnd(sigma·A, s + 4).

The QR works on the extended matrix [Hn; sn I]. Its entries are at most
4,096 in magnitude per part. The exponent s is at most 19 for any H and
sigma, whatever N and M, so the 5-bit EXP field holds up to 8 layers and 16
ports.

5.2 CORDIC Operations
---------------------

The QR datapath uses 22-bit signed words with 4 fraction bits, so a normalized
input v enters as 16 v. Each CORDIC operation has one vectoring pair (x, y) and
any number of rotation pairs that follow it:

1. If the vectoring x is negative, every pair of the operation is negated.
2. For i = 0 to 15: d = +1 if the vectoring y_i >= 0, else -1, and every pair
   becomes x_{i+1} = x_i + d (y_i >> i), y_{i+1} = y_i - d (x_i >> i).
3. Every output word is compensated: out = (v · 39797 + 2^15) >> 16.

The vectoring pair's compensated y is discarded and taken as zero.

5.3 Sorted QR
-------------

Column norms. For every column j of [Hn; sn I], nu_j = sum of hn_re^2 + hn_im^2
over the M rows plus sn^2 (32-bit unsigned). A norm is at most
(2M + 1)·4,096^2, below 2^30 at M = 16, so 32 bits hold up to 16 ports.

Rows. A working row holds the N complex H-part entries and M complex Q-part
entries. H row i starts as (16 hn_i, e_i), where e_i is row i of the M by M
identity scaled to 2^18. Sigma row j starts with 16 sn in column j, zeros
elsewhere and a zero Q part.

Steps. For k = 0 to N - 1:

1. Pivot. c_k is the unprocessed column of smallest nu, the lowest column index
   on a tie. In decomposition rho of a PERMUTE tile (section 3.10), steps 0 to
   N - 2 choose in the same way among the unprocessed columns other than rho,
   and step N - 1 takes rho.
2. Active list. At step 0 it is the H rows 0 to M - 1 in order. At step k > 0
   it is the remainder rows of step k - 1 in the order they were made. The sigma
   row of column c_k is appended. The list has M + 1 rows.
3. Phase. Every row of the list gets one CORDIC operation whose vectoring pair
   is its (re, im) entry in column c_k and whose rotation pairs are its (re, im)
   entries in every other unprocessed column and in every Q column. The entry
   in column c_k becomes real and non-negative.
4. Tree. While the list has more than one row, it is cut into pairs (A, B) from
   the front. When the list is odd, its last row has no partner. For each pair
   one CORDIC operation has the vectoring pair (A[c_k].re, B[c_k].re) and the
   rotation pairs (A[j].re, B[j].re) and (A[j].im, B[j].im) for every other
   unprocessed column and every Q column. The x outputs update A and the y
   outputs update B. B is now a remainder row (its entry in c_k is zero). The
   next list is the updated A rows in pair order followed by the unpaired row,
   if any.
5. Output. The survivor is row k of R and of Q^H. r_kk is its c_k entry and
   r_kj (j > k) its entry in column c_j, rounded to 16 bits as
   sat_16(rnd(v, 4)). Q^H[k][m] is its Q entry m rounded the same way (Q1.14).
6. Downdate. For every unprocessed column j, nu_j = max(0, nu_j - re^2 - im^2)
   with re and im the survivor's rounded 16-bit entry in column j.

perm[k] = c_k is the original layer at position k, so perm[N - 1] = rho in
decomposition rho. The N decompositions of a subcarrier share the block
exponent s, SIG2 and the noise word, which depend only on H and sigma. For M + 1 rows the tree has
ceil(log2(M + 1)) rounds. Column c_j for j > k are taken in the order of their
later selection, so r_kj is defined once all steps are done. ms_sqrd may order
the work in any way that gives these integers.

Every phase and tree operation is a rotation of the rows, scaled by the
CORDIC gain of about 1.647 before compensation, so an H-part word stays
within about 1.647·16·4,096·sqrt(2M + 1) and a Q-part word within about
1.647·2^18, apart from rounding. At M = 16 that is about 620,000 and 432,000
against the 22-bit limit of 2,097,151, so the 22-bit words hold over 8 steps
and 5 tree rounds. r_kk stays below
4,096·sqrt(2M + 1), under 2^15 at M = 16, as section 5.4 requires.

5.4 Reciprocals
---------------

For each diagonal entry r (16 bits, non-negative): rf = max(r, 16). lz is the
number of leading zeros of rf as a 16-bit value (1 to 11, as r is at most
2^15 - 1), and d = rf << lz.
The seed is T[i] with i = d[14:9] and T[i] = round(2^24 / (2^15 + 512 i + 256)),
which runs from 508 down to 257. Then

* t1 = (d·T[i]) >> 8, u1 = 2^17 - t1, x1 = (T[i]·u1) >> 9
* t2 = (d·x1) >> 15, u2 = 2^17 - t2, x2 = min(65535, (x1·u2) >> 16)

recip = x2 (about 2^31 / d) and lz are stored in the R record. Over all
32,768 values of d, t1 - 2^16 lies in [-546, 524] and 2^16 - t2 in [0, 6].
The RTL relies on both ranges to keep its products within 9 by 11 and 16 by 3
bits.

5.5 R Record
------------

One R record of 512 bits describes one subcarrier. Its fields are listed in
the following table (names MS_RR_<field>_LSB in ms_defs.vh).

==========  =====  =====  =====================================================
Field       LSB    Bits   Content
==========  =====  =====  =====================================================
DIAG        0      64     r_kk at 16 k, k = 0 to 3
OFF         64     192    r_01, r_02, r_03, r_12, r_13, r_23 in that order,
                          32 bits each with I in 15:0 and Q in 31:16
RECIP       256    64     recip_k at 16 k
LZ          320    16     lz_k at 4 k
PERM        336    8      perm_k at 2 k
EXP         344    5      Block exponent s
SIG2        352    20     rnd(sn·sn, 6), sigma^2 in distance units with 4
                          fraction bits
NOISE       384    32     The RB's noise word as read
==========  =====  =====  =====================================================

Entries for layers at or above N are zero. All other bits are zero.

A subcarrier of N above 4 has an 8-layer R record of 2,048 bits instead, with
the fields of the following table (names MS_RR8_<field>_LSB). OFF holds the 28
entries r_kj (k < j) row by row, r_01 to r_07, then r_12 to r_17, and so on to
r_67.

==========  =====  =====  =====================================================
Field       LSB    Bits   Content
==========  =====  =====  =====================================================
DIAG        0      128    r_kk at 16 k, k = 0 to 7
OFF         128    896    r_kj, 32 bits each with I in 15:0 and Q in 31:16
RECIP       1024   128    recip_k at 16 k
LZ          1152   32     lz_k at 4 k
PERM        1184   24     perm_k at 3 k
EXP         1208   5      Block exponent s
SIG2        1216   20     As in the 512-bit record
NOISE       1248   32     The RB's noise word as read
==========  =====  =====  =====================================================

Entries for layers at or above N are zero, and bits 1,280 and above are zero.

5.6 Rotation
------------

For layer k below N, acc_k = sum over m < M of Q^H[k][m]·y_m as a complex
product of 16-bit parts. Then y'_k = sat_20(rnd(acc_k, s - 2)) when s >= 2 and
sat_20(acc_k << (2 - s)) otherwise, separately for the real and imaginary
parts. Real level 2k + 1 takes Re y'_k and level 2k takes Im y'_k. Levels at or
above 2N are zero. On a reloaded tile level l is bits 19:0 of word l of the
y' record (interface specification, section 6.2), and bits 31:20 are
ignored.

acc_k is formed exactly. For any 16-bit Q^H and y each of its parts lies
within the 35-bit signed range at M = 8 and the 36-bit signed range at M = 16
(MS_ACC_W). ms_rot forms the 16 complex products of one layer in one cycle,
four 16 by 16 multiplies each, and splits every product into an unsigned low
half and a signed high half, which are summed in two adder trees of four
levels, so that no add is wider than 23 bits. The rounding term of rnd joins
the last level and the halves are joined after it. Words of Q^H and y for
ports at or above M are taken as zero, whatever the store holds there.

5.7 Real-Valued Search
----------------------

R~ is the 2N by 2N real form of R with rows and columns ordered by level. For
levels u = 2k + 1 (real) and w = 2k (imaginary) and a later layer j > k with
x_re at level 2j + 1 and x_im at level 2j:

* e at level 2k + 1 = y'_{2k+1} - sum over j > k of (Re r_kj · x_{2j+1} - Im r_kj · x_{2j})
* e at level 2k     = y'_{2k}   - sum over j > k of (Im r_kj · x_{2j+1} + Re r_kj · x_{2j})

e is held in 24 bits. The search visits levels from 2N - 1 down to 0. With
seven later layers and any 16-bit r, abs(e) is at most 2^19 + 7·2·2^15·15 =
7,405,568, so 24 bits hold at N = 8.

Spanning vector. m_l is the descriptor's byte for level l. The leaf count is
the product of m_l over l < 2N. Slot q (0 to 63) has rank
rank_l(q) = (q div W_l) mod m_l with W_l the product of m_j over l < j < 2N,
so the first level searched is the least significant digit. Slots at or above
the leaf count are invalid. Slot 0 is the successive-cancellation path.

Modes. ms_span is built as two halves of four layers (eight real levels) by
eight path lanes. In split mode (N up to 4, PERMUTE included, and every
marker) each half searches the vector's levels on its own, the lower half
slots 16 g + j and the upper half slots 16 g + 8 + j (j from 0 to 7) of
groups 0 to 3, and both start at the launch. In joined mode (N above 4) the
halves form one pipeline of sixteen levels: group g holds slots 8 g + j, the
upper half searches levels 2N - 1 down to 8 and the lower half levels 7 down
to 0, and the lower layers cancel the symbols of every higher layer, those of
the upper half included. Hardware layers at or above N take radix 1 and
symbol 0 and add nothing. The slot's quotient, its distance and its symbols
pass from the upper half to the lower half per lane. The rank rule, the
slicer and the distance are the same in both modes, so a split vector gives
exactly the leaves of one search of N layers. The mode is taken at the
launch from N of the descriptor of the launch's slot.

A joined group leaves the upper half once the symbols of its last layer are
known, and the cancellation of the upper half's four layers at the top layer
of the lower half takes MS_SPAN_CROSS_LAT (3) more cycles. The other lower
layers cancel the upper half's layers in the same number of cycles ahead of
their own start, so their start times are those of split mode. A joined
group enters the lower half 31 cycles after it enters the upper half, and the
distance of the upper half follows it two cycles later. The timing rules at
the launch are listed in the following table. A launch that breaks them is
outside the interface, because the lower half would take a split group and a
joined group in the same cycle.

=============================================  ==========  ==================
Quantity                                       Cycles      Name
=============================================  ==========  ==================
Launch to group 0 of the leaves, split         35          MS_SPAN_LATENCY
Launch to group 0 of the leaves, joined        66          MS_SPAN_LATENCY8
Any launch after any launch                    4 or more
Joined launch after a joined launch            8 or more
Split launch or marker after a joined launch   39 or more  MS_SPAN_SPLIT_GAP
=============================================  ==========  ==================

A joined launch can follow a split launch or a marker after 4 cycles. The
side band of every launch waits in a queue of MS_SPAN_SIDE_DEPTH (16) entries,
which the rules above keep from overflowing.

Root cross. In every pass of a PERMUTE vector the two root levels 2N - 1 and
2N - 2 take P + 1 candidates instead of a product of spans. Slot q has the
root index r = q mod (P + 1) and the lower index u = q div (P + 1). The root
ranks are listed in the following table.

=======================  =====================  =====================
Root index r             rank at level 2N - 1   rank at level 2N - 2
=======================  =====================  =====================
0                        0                      0
1 to P/2                 r                      0
P/2 + 1 to P             0                      r - P/2
=======================  =====================  =====================

A lower level l < 2N - 2 takes rank_l(q) = (u div W_l) mod m_l with W_l the
product of m_j over l < j < 2N - 2. The leaf count is (P + 1) times the
product of m_l over l < 2N - 2, at most 64 by the validity rule, and slot 0 is
again the successive-cancellation path. The slicer and the distance are those
of the normal mode. The first P/2 + 1 ranks of one axis are P/2 + 1
neighbouring points, and under the NR Gray map each bit of an axis changes
value within any P/2 + 1 neighbouring points, so both values of every bit of
the root layer occur in the pass.

Slicer. At level l with diagonal r = r_kk (k = l div 2), recip and lz:

* eps = sat_16(rnd(sat_20(e)·recip, 21 - lz)), in lattice units with 10
  fraction bits.
* c0 = 2 (eps >> 11) + 1, clamped to [-(P - 1), P - 1].
* sd = +1 if eps >= 1024 c0, else -1 (a tie goes to +1).
* ns = number of points beyond c0 on the side sd, no the number on the other
  side, mn = min(ns, no).
* Rank 0 is c0. For rank t >= 1 with t <= 2 mn the point is c0 + 2 sd ceil(t/2)
  for odd t and c0 - 2 sd (t/2) for even t. For t > 2 mn the point is
  c0 + 2 sd (t - mn) if ns > no, else c0 - 2 sd (t - mn).

Distance. diff = sat_16(e - r·x), term = min(2^20 - 1, (diff^2 + 512) >> 10)
and the slot's distance becomes min(2^20 - 1, dist + term), starting from 0.
Levels at or above 2N add nothing.

The RTL evaluates three of these steps in another form. sat_20(e)·recip is
formed as two products of recip, with the signed bits 19:10 and the unsigned
bits 9:0 of sat_20(e), and the rounding constant joins the low one. e reaches
the distance stage as sat_22(e), which leaves diff unchanged because abs(r·x)
is below 2^20 for any 16-bit r and 5-bit x. The new distance is formed in one
add as min(2^20 - 1, (2 dist + 1 + (diff^2 >> 9)) >> 1), which equals the rule
above because dist is never negative.

5.8 LLR
-------

Bits. Layer position k carries bits b_0 to b_{Q-1} with Q = 2 log2 P. The even
bits come from x at level 2k + 1 and the odd bits from x at level 2k, both by
the NR Gray map: b_0 = (x < 0), and with u = abs(x), b_2 = (u > P/2) for
P >= 4, b_4 = (abs(u - P/2) > P/4) for P >= 8 and b_6 = (abs(abs(u - 8) - 4) > 2)
for P = 16.

Metric. nx = sum of x^2 over the 2N levels, bias = min(2^20 - 1, rnd(SIG2·nx,
4)) and metric = dist - bias (21-bit signed). In the iterative build the
a-priori term is added to the metric of every leaf. Each bit of position k
that has value 1 in the leaf contributes sat_21((La·SIG2·INVA2) >> 6), where La
is the 8-bit a-priori LLR of that bit of codeword layer perm[k] and INVA2 is
1/a^2 (MS_INVA2_x, 2, 10, 42 or 170). The metric then becomes
sat_21(metric + c), with c the sum of the contributions of the leaf.

Minima. For every bit and each value v, min_v is the smallest metric over the
valid leaves whose bit equals v. Slot 0 is always valid, so at least one value
is present.

Joined leaves. The rules above apply to a leaf of a joined vector as a whole.
Its lanes j and 8 + j (section 3.7) carry positions 0 to 3 and 4 to 7 with
one distance, so nx adds the squares of both lanes over the 2N levels, and c
adds the contributions of every bit of positions 0 to N - 1 before the one
saturation. Both lanes then hold the same metric. The minima of bits 0 to 31
run over lanes 0 to 7 and those of bits 32 to 63 over lanes 8 to 15, each
over the eight groups of the vector. In split mode the minima of bits 0 to 31
run over all 16 lanes of four groups, as the lanes are separate leaves.

For a PERMUTE vector the minima run over the valid leaves of all N passes.
The bits of position k of a leaf of pass rho belong to codeword layer
perm_rho[k], the PERM field of that pass's R record, and enter the minima of
that layer. The metric, bias and a-priori term of each leaf are formed as
above with its own pass's record, and the a-posteriori step below uses the
fields of the last pass, which are equal in every pass. The LLRs of layer n
are formed at position n, so the permutation applied after ms_llr is the
identity.

A-posteriori. With the mantissa mi = 2048 + field MS_NW_IMANT and the exponent
ei = field MS_NW_IEXP of 1/sigma^2 in the noise word (interface specification,
section 6.1), the shift is sh = ei + 28 - 2 s and the product is
p = (min_1 - min_0)·mi. Then Ld = sat_16(rnd(p, sh)) for sh >= 0 and
sat_16(p << -sh) otherwise. If one value is missing, Ld = +clip when only 0 is
present and -clip when only 1 is.

Extrinsic. Le = Ld - La (La = 0 in the uplink build), limited to
[-clip, clip] and then to 8 bits. The clip flag is set when the limit changed
the value, and the miss flag when the bit had no counter-hypothesis.

5.9 Statistics
--------------

CLIPPED in the completion record counts the LLRs whose clip flag (section 5.8)
is set, and MISSING those whose miss flag is set, over the N Q LLRs of every
vector that VECTORS counts. Which vectors VECTORS counts is given in the
interface specification (sections 5.3, 8.1 and 9.2).

6 Budgets
=========

The decomposition must run at most 48 cycles per subcarrier on average, 576
per tile, against 672 cycles of search per tile, and for N above 4 at most
96 cycles, 1,152 per tile, against 1,344. In the normal mode three tiles in
flight hide its latency L while 11·48 + L <= 1344 (11·96 + L <= 2688 above
4 layers), so L must stay within 816 cycles (1,632 above 4 layers) at 16
ports.

The figures of the layer-permutation mode are listed in the following table.

==============================  ================================================
Quantity                        Figure
==============================  ================================================
Vector interval                 4 N cycles, N passes of 4 cycles
Detection rate                  Q/4 bits per cycle, 960 Mbit/s at 256-QAM
Decompositions per tile         12 N at 48 cycles, 576 N cycles against 672 N
                                cycles of search
Latency hiding                  The last decomposition of a tile is written
                                (12 N - 1)·48 + L cycles after its first is
                                admitted, 2,995 at N = 4 against a tile time of
                                2,688. Its first part is admitted while the
                                tile two ahead still holds its parts, which the
                                twelve parts allow.
First tile behind a short job   (12 N - 1)·48 + L cycles before its first
                                launch, hidden behind a normal job that has
                                let ms_sqrd run ahead
Decomposition store             12 parts, Q^H 12 x 12 kbit and R records
                                12 x 6 kbit
Leaves per pass                 (P + 1) times the product of the lower spans,
                                at most 64
Extrinsic stream at N = 4,      one 64-bit beat every 4 cycles
256-QAM
==============================  ================================================

7 ms_sqrd Schedule
==================

ms_sqrd admits one subcarrier every 48 cycles for N up to 4 and every 96
cycles for N from 5 to 8, at every M up to 16, so a tile takes 576 or 1,152
cycles. The steps run on two lanes, each with a phase array of 24 lanes, a
Givens array of 47 lanes and a list RAM, so a lane row holds the pivot, 7
other columns and 16 ports. A lane runs one step in a lane window of 24
cycles, and lane 1 runs 12 cycles behind lane 0, so a step starts on one of
the lanes every 12 cycles. All steps of a decomposition run on one lane.
Step k starts 3 + 7 k lane windows after the lane window that is current at
its admission, which leaves time for the input before step 0 and, between
steps (168 cycles), for five tree rounds, the downdate and the next pivot.

Each lane keeps a table of its next 64 lane windows. A decomposition books
the windows of its N steps when it is admitted and is admitted only while
all of them are free, so no step ever waits for a lane. Decompositions take
the lanes in turn. A decomposition may take the same lane as the one before
when the other lane is busy and the one before was admitted at least two
intervals earlier, because it has then read its rows from the lane's row
buffer. At one decomposition of up to 4 layers every 48 cycles, or of more
every 96 cycles, a lane receives one every 4 or 8 lane windows, and because
7 has no common factor with either, every window is used exactly once. After
a change of N a decomposition can wait a few intervals for its windows.

An interval that admits no decomposition to a lane also passes the turn on,
except for a rest interval and an interval in which a decomposition of more
than 4 layers waits. Decompositions of up to 4 layers therefore keep each
lane on the intervals of one parity, and two of them 7 intervals apart, whose
steps k and k + 2 would need the same lane window, are never on one lane. A
turn that ignored the idle intervals could leave the lanes out of step with
the interval parity after a change from more than 4 layers, so that every
fourth interval found its lane booked and the other lane just used, for a
lasting pace of one admission every 64 cycles. Decompositions of more than 4
layers keep the turn across their waits so that they stay on alternate lanes.

Both CORDIC arrays have a latency of 19 cycles. The phase array of a lane
takes row q of the list at cycle q of the lane window (q < M), and the
Givens array one row pair per cycle in the tree slots of the following
table, counted from the start of the window. A slot pairs the rows at
positions p and p + 1 of its round as section 5.3 defines them.

=============  ======================  =====  ====================================
Slot           Pair                    Cycle  Operands
=============  ======================  =====  ====================================
0 to 7         List rows 2p, 2p + 1    20+2p  Held phase output, phase output or
                                              sigma row
8 to 11        Round 1 results 2p,     41+4p  Held result, array output or sigma
               2p + 1                         row
12             Round 2 results 0, 1    64     Held result, array output (M >= 6),
                                              held slot 2 result (M = 5) or sigma
                                              row (M = 4)
13             Round 2 results 2, 3    75     Held results (M >= 14), held slot 6
                                              result (M = 13) or sigma row
                                              (M = 12)
14             Round 3 results 0, 1    95     Held results (M >= 12), held slot
                                              10 result (M = 10, 11), held slot 4
                                              result (M = 9) or sigma row (M = 8)
15             Round 4 result, sigma   114    Array output and sigma row (M = 16)
=============  ======================  =====  ====================================

No two slots are equal modulo 24, so no operation ever waits for an array,
and slots beyond the list of the subcarrier are left idle. A round whose last
row has no partner passes it on, so the sigma row, or a result that contains
it, can meet a later round, as the table shows. The results of slots 4 and
10 are held for up to 48 and 27 cycles, longer than a lane window, so they
are kept in two copies selected by the parity of the lane window. The
survivor of a step leaves the Givens array at cycle 39, 60, 83, 114 or 133
for M of 1, 2 to 3, 4 to 7, 8 to 15 and 16. These cycles never meet modulo 24
between the two lanes, so one pivot unit serves both. The sigma row after
its phase rotation is one real value in the pivot column. It is computed once
per subcarrier by a one-lane CORDIC and inserted wherever list position M is
paired. Remainders wait for the next step in the list RAM of the lane, in
one of 8 regions that the lane hands out in turn, at the position of the
order in which they were made.

The input reads the channel rows of a subcarrier at offsets 0 to 7 of its
interval and the noise word at offset 8, normalizes its M rows into the row
buffer of its lane and chooses the first pivot at offset 40. A decomposition
of more than 4 layers reads 16 rows at offsets 0 to 15 and the noise word at
16, and each later input step runs 8 cycles later. The interval after its
admission is a rest interval that admits nothing, in which its input
chooses the first pivot at offset 0 and writes its context at offset 1. A
RELOAD tile of more than 4 layers reads the 8 rows of each record at offsets
4 to 7 and 16 to 19, so that its copies into the result buffer never meet a
survivor.

All Q^H rows and the R record of a decomposition are written from a result
buffer at its end, 15 intervals after its admission for N up to 4 and 29
for N above 4. The rows are read at offsets 0 to 15. The Q^H entries of
layers 0 to 3 go to the first two parts of the tile and those of layers 4 to
7 to the other two, each lower half to the even part and, for M above 8, each
upper half to the odd one. A 512-bit R record is written at offset 20, and an
8-layer record as four words at offsets 20 to 23, word j to part j of the
tile. The fill_done pulses of a part group follow from offset 24, one per
part. The parts are filled in admission order, so outputs must leave in that
order. A decomposition of up to 4 layers is therefore admitted only once every
output interval reserved by a decomposition of more layers lies before its
own. After a job of more than 4 layers the next job of up to 4 layers waits
up to 14 intervals (about 670 cycles) for its first decomposition, once per
change. Its decompositions can then wait up to two more intervals within the
next 7 for lane windows still booked by the steps of the 8-layer
decompositions, and from then on one is admitted every 48 cycles.

A tile is taken when its channel half is full, and its part count is decided
then (section 4). The parts of a normal or RELOAD tile are taken together
with its first decomposition, and each part of a PERMUTE tile with its own
first decomposition, by sqrd_dec_fill_take. A take waits until the held parts
and the new ones are at most twelve, counting the parts held between the take
and tile_dec_freed. The writes of two part groups therefore never overlap,
and a part is free before its first write. Killed and EMPTY tiles take one
interval, RELOAD tiles one interval per subcarrier, normal tiles one interval
per subcarrier (two above 4 layers) and PERMUTE tiles one interval per
decomposition, 12 N in all. The channel half is freed at offset 23 of the
interval of the tile's last decomposition, after its reads.

The first channel read of a subcarrier is issued at its admission offset, with
the kind and base being admitted, so that the registered read data arrives at
the offsets the schedule uses. The latency L from the first channel read of a
subcarrier to its R record is given in the following table for every M.

=============  ========  ==================  ==========
N              L         11 intervals + L    Bound on L
=============  ========  ==================  ==========
1 to 4         739       1,267 (of 1,344)    816
5 to 8         1,411     2,467 (of 2,688)    1,632
=============  ========  ==================  ==========

A PERMUTE tile of N layers takes (12 N - 1)·48 + L cycles from its first
admission to its last R record. The unit testbench measures the intervals of
48.0 and 96.0 cycles and these latencies, also on the tiles that follow a
change between up to 4 layers and more in either direction, where only the
first tile after the change may take longer.
