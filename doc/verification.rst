=====================================
muleshoe-lsd Verification
=====================================

1 Testbench
===========

The top-level testbench (module ``tb`` in dv/tb) runs the uplink build
against behavioral models of its surroundings. Software in the testbench
drives the APB port as a driver would, an AXI4 slave memory serves every read
and records every write, and a scoreboard compares all that the block wrote
with the reference model. Expected values come only from the model, from the
interface specification (descriptor validity, burst rules, error addresses)
or from the case generator. Nothing is taken from the RTL.

1.1 Components
--------------

The testbench is plain SystemVerilog classes, tasks and mailboxes, in the
subset that both the simulator and Verilator accept. Its parts are listed in
the following table.

==========================  ======================================================
File                        Content
==========================  ======================================================
tb.sv                       Top, clock, reset, watchdog, launch monitor
tb_tests.svh                Test sequences selected by ``+test``
ms_tb_axi_mem.sv            AXI4 slave memory model
ms_tb_cpu_if.sv             APB4 and interrupt signals
ms_tb_port_checker.sv       Protocol assertions bound to the top of the build
ms_tb_decoder.sv            Decoder model on the streams (iterative build)
tb_iter_tests.svh           Test sequences of the iterative build
tb_exokay.svh               EXOKAY responses on every kind of burst
tb_permute.svh              Sequences of the layer-permutation mode
tb_torn_runs.svh            APRIORI jobs killed on a starved a-priori stream
tb_iter_random.svh          Mixed random test of the iterative build
tb_descriptor.svh           Descriptor fields and validity (section 2.18)
tb_log_clear.svh            Error log clear by count (section 2.18)
tb_vector_fill.svh          Vector store filled run by run (section 2.18)
ms_tb_pkg.sv                Verdict counters and the classes below
ms_tb_memory.svh            Sparse byte memory, error marks, write log
ms_tb_apb.svh               APB4 master driver
ms_tb_software.svh          Driver software: rings, doorbells, completions
ms_tb_error_log.svh         Expected error log under the clear by count
ms_tb_scoreboard.svh        Completion records and LLR memory against the model
ms_tb_iter_scoreboard.svh   Stream jobs and spilled context against the model
ms_tb_frames.svh            A-priori frame plan, extrinsic frames and their counts
tb_decoder.sv               Self-test of the decoder model and frame check
ms_tb_case.svh              Case generation and loading
ms_tb_job.svh               One job and its descriptor fields
tb_axi_mem.sv               Self-test of the memory model
==========================  ======================================================

1.2 AXI4 Memory Model
---------------------

The memory is sparse and byte-wide. A byte never written reads as a hash of
its address, so a result that depends on bytes outside a run differs from the
model. Each read burst gets its own latency, bursts become ready in any order,
and the R channel picks a ready burst at random for every beat, which
interleaves IDs beat by beat. With a fixed latency the oldest ready burst goes
first. Write strobes are honoured, and the B channel answers in issue order
after a random delay. SLVERR or DECERR can be injected per 32-byte beat for
reads and writes, and a beat can be given extra latency so that a chosen read
returns after later ones. A sequence can also gate a beat, which holds every
read burst that contains it until the gate is removed, and gate a write burst
by its address, which holds its response, and so every later one, in the
same way. Gates are set and removed between clock edges, so a sequence can
place a read return or a write response on a cycle of its choice. A data gate
on a write burst's address holds WREADY low while that burst is next to take
data, so its W beats and every later burst wait.

A sequence can group the beats of symbol runs by tile. With
``axi_reverse_runs`` set, every read burst of a grouped run is held. Once
every beat of the group has been asked for, or no burst of it has come for
``axi_reverse_wait`` cycles, the held runs go out one at a time from the
highest symbol down, and a run waits until the last beat of the run before
it has gone. A burst must not span two runs, and a beat may belong to one
run only, so grouped runs must not share a beat. The model counts the
groups whose every run was asked for before the first went out and that
went out from symbol 13 down to symbol 0. A sequence can also have the
model note grouped runs without holding them. Either way the model records
the cycle in which the last beat of each run went out, once every beat of
the run has been asked for, and the order in which the groups got their
first read.

The model counts the read bursts that completed while an older burst was
still in flight, and the beats that left a burst before its last beat.

A beat can also be marked for EXOKAY. A read returns it with the beat's data,
and a write burst that holds it and no injected error writes its data and gets
EXOKAY as its response.

Every accepted burst is checked against the interface specification: INCR,
size 5, 32-byte aligned, at most 16 beats, no 4 KB crossing, AxCACHE 0011 and
AxPROT 000. Reads must not reuse an ARID in flight or exceed 32 in flight.
Writes must use AWID 0, keep at most 16 bursts awaiting a response, put WLAST
on the last beat and never offer data ahead of the address. The plusargs in
the following table set its behaviour.

=====================  ========  =============================================
Plusarg                Default   Effect
=====================  ========  =============================================
axi_latency            0         Fixed read latency in cycles (0: random)
axi_latency_min        1         Smallest random read latency
axi_latency_max        60        Largest random read latency
axi_interleave         1         Switch bursts beat by beat
axi_ar_ready           80        Percent of cycles with ARREADY high
axi_aw_ready           70        Percent of cycles with AWREADY high
axi_w_ready            75        Percent of cycles with WREADY high
axi_r_valid            90        Percent of cycles a ready beat is offered
axi_b_valid            70        Percent of cycles a due response is offered
axi_b_delay            20        Largest delay of a write response
axi_aw_hold            0         Longest stretch with AWREADY held low
                                 (0: none)
axi_w_hold             0         Longest stretch with WREADY held low
                                 (0: none)
axi_b_hold             0         Longest stretch in which no due write
                                 response is offered (0: none)
axi_ar_hold            0         Longest stretch with ARREADY held low
                                 (0: none)
axi_r_hold             0         Longest stretch in which no read beat is
                                 offered (0: none)
axi_hold_gap           4000      Longest gap between two stretches of a
                                 channel
axi_reverse_runs       0         Return grouped runs in reverse run order
axi_reverse_wait       3000      Cycles without a new burst of a group after
                                 which its held runs go out
=====================  ========  =============================================

A channel with a hold length is held off in stretches that last from half
the hold length to the full length, with a random gap of 1 to axi_hold_gap
cycles before the next one. Each channel draws its own stretches. For every
channel the model records the first cycle of each stretch in which a
transfer was waiting (AWVALID, WVALID or ARVALID high, or a write response
or a read beat due) and the longest run of cycles that a transfer waited on
a stretch. A channel without a hold length draws no random numbers for it, so
runs without holds keep their random sequence.

The model is reset with the block, because the interconnect must be.

1.3 Software
------------

The driver follows section 8 of the interface specification. It writes BASE,
SIZE and CMPL of each ring and then CTRL, writes descriptors into the ring
and rings the doorbell once per batch. It keeps PROD - DONE at or below the
ring size and waits for DONE when a ring is full, so small rings wrap. A
background task services completions on the interrupt or every 150 cycles.
It reads IRQ_STATUS, clears the bits it saw by writing them back, reads the
error log when ERROR is set and clears it, and then reads DONE of every ring.
By default it clears the log with a named count of 0, as release 1.1
software did. With the clear by count, which top_log_clear and iter_random
use, it clears ERROR before it reads the log and then writes the COUNT it
read. An error that lands between the read and the clear then stays in the
log and sets ERROR again, so every error is counted exactly once over the
reads. A read that finds COUNT at 0 is not recorded and not cleared.
For each completion it checks the ring and index order, that the record was
written before DONE advanced, and that a job with IRQ set raised DONE[r].
A record that received an error response is never compared with memory and
is not owed a DONE[r] bit. When the error log names a completion write error,
the driver retires that record itself after reading DONE, as the ring's DONE
stays on it until the ring writes another record (interface specification,
section 8.1). The record must then be the oldest job of its ring. The driver
keeps DONE as the block reports it, so PROD - DONE stays within the ring
size while a lost record holds DONE back, and a later move of DONE must pass
the lost records together with at least one more. A failed record that DONE
passed before the driver saw the log is retired with the next job.

The APB driver changes its outputs on the falling edge. It checks PSLVERR
against the expected response, and every access must complete without wait
states, except one that starts in the first cycle after reset.

1.4 Scoreboard
--------------

The memory model logs every beat written to a completion area. The
scoreboard takes the records in the order they were written, which is the
order in which the jobs started, and checks that slots rotate 0, 1, 2, 3 in
that order. For each record it writes the job's descriptor into the model's
memory and runs the job through the model with the same ring, slot and index.
The model's memory was loaded with the same image as the testbench's.

A record beat that received an injected error response is checked like any
other, because the block sent it whole, although memory keeps its old bytes.
The block's record must equal the model's for an OK or INVALID job. For a job
killed by an injected read error, every field except the three counts must
equal the model's, and the error address must also equal the burst start
computed by the case generator. A job killed by an injected write error must
report the block's own burst that received the error response. An ABORTED job
must have the expected cookie, ring, slot and index and zero error fields. An
INVALID descriptor that an abort kills before it starts may complete ABORTED,
and its counts must then be zero as well. INVALID is also checked against the
descriptor rules of the interface specification, independently of the model,
including the rules of a PERMUTE descriptor. The largest N and M that the
check accepts are MS_JOB_MAX_LAYERS and MS_JOB_MAX_PORTS of ms_defs.vh. The
testbench gives the model's check the same two limits before reset, and the
log of every test names them before the test starts.

A PERMUTE job has a counter-hypothesis for every bit, so its record must hold
MISSING zero whatever its status, and the model's run of it must count no
missing LLR in any vector. The scoreboard checks this on every record of a
PERMUTE job in every test and prints how many records it checked.

VECTORS, CLIPPED and MISSING are compared with the model for every job. An
OK job's record is compared whole. For a killed job the model's clean run
gives the clip and miss counts of every vector, and the scoreboard sums them
over the LLR runs (one symbol of one RB) found in memory. Every run must be
written whole or not at all, and the three counts must equal the sums. A
run that met an injected write error response, or shares a beat with such a
burst, may be counted or not, but only as a whole run. A job that failed a
framing check takes its counts from the model's run of it, which stops at
the failed frame, and no run it wrote may hold a vector beyond that point.
A STREAM_OUT job writes no LLR to memory, so a failed one is held to the
vectors that its extrinsic frames carry instead (section 2.12).

At the end of the test every byte the block wrote is compared with the
model's LLR bytes. Every LLR byte of an OK job must have been written, and a
byte written outside all LLR areas and completion areas is a stray write. The
first ten differences are printed as address, expected and observed value. An
OK record also fails if one of the job's own LLR bursts received an injected
error response.

1.5 Cases
---------

dv/py/gen_case.py writes a case from a definition in dv/tests/cases and a
seed. Channels are i.i.d. Rayleigh or exponentially correlated, symbols follow
the NR mapping of TS 38.211 section 5.1, and the noise has its own sigma for
every RB. H and y are quantized to 16-bit I and Q with a per-job gain, and the
noise word carries sigma and 1/sigma^2 in the format of the interface
specification, section 6.1. The generator writes mem.hex (one line per 32-byte
beat: address, byte mask, data) and jobs.txt (ring setup, descriptor words,
injected read errors with their expected burst addresses, injected write
errors). The testbench starts the generator itself, into the run folder,
before reset.

A definition holds rings and groups of jobs. A list value in a group gives one
job per element, crossed with the other lists of the group. The keys are
listed in the following table.

================  ==============  =============================================
Key               Default         Meaning
================  ==============  =============================================
ring              0               Ring of the job
n, m, mod         1, 1, 0         Layers, ports, modulation code. N is
                                  written in word 1 bits 3:0, M in bits
                                  7:4 and bit 10
span              random          ones, full (64 leaves or the most below),
                                  random, or up to sixteen explicit bytes
span_high         zero            zero, or noise for random nonzero bytes
                                  in SPAN[8] to SPAN[15]
format            (current)       1.1 writes word 1 bits 3 and 10 and words
                                  14 and 15 as zero, as release 1.1
                                  software did
poke              (none)          Fields set on purpose after encoding,
                                  reserved bits included: a list of word,
                                  lowest bit, width and value
rb_count          1               RBs of the job
rb_start          random          First RB
clip              random          Clip level
channel           iid             iid, exp or random
rho_rx, rho_tx    0.5, 0.3        Correlation of the exponential model
snr_db            15              SNR per layer, or random in 0 to 30 dB
noise_spread_db   0               Random spread of sigma between RBs
gain              random          Sample units per unit channel gain, random
                                  in 256 to 4096
irq, fence        random, 0       Descriptor flags
place             packed          packed, page_cross, page_pitch,
                                  cross_4g, or aligned (y runs start on a
                                  beat and the pitch is whole beats)
zero_layer        -1              Layer whose H column is zero
y_gain            1               Scale of y
y_outlier         0               Share of y samples set to 40 times the
                                  unit amplitude
invalid           (none)          Descriptor rule to break. n_value and
                                  m_value write invalid_value into N or M
invalid_value     (none)          Value of N or M for those two rules
read_error        (none)          Injected read error: y or noise, tile,
                                  symbol, slverr or decerr
write_error       (none)          Injected write error on an LLR beat: tile,
                                  symbol, slverr or decerr
permute           0               PERMUTE flag. The root levels keep span 1,
                                  and full or random spans of the lower
                                  levels stay within 64 leaves with the
                                  P + 1 root candidates
role              clean           Group by which a sequence selects the
                                  job (clean, abortable, before_reset,
                                  point, or the groups of cmpl_error)
repeat            1               Copies of each job
================  ==============  =============================================

1.6 Verdict
-----------

A test prints TEST PASSED as its last line only when it made at least one
check and none failed. Every failed check calls $error, and the thirtieth
stops the run with TEST FAILED. The assertions of the unit checkers report
through the simulator's exit code, which the test flow also requires to be
zero. A cycle watchdog (``+watchdog``) ends a hung
run with $fatal. Assertions in the top check the reset behaviour of section 3
of the interface specification: every output of that section low from the
second edge with rst_n low until the synchronized release (a_quiet_in_reset,
a_quiet_at_release, a_streams_quiet_in_reset) and rready high from the
third edge after it (a_rready_high). axi_bready and axi_rready were added to
a_quiet_at_release later, and with that part reversed the assertion failed
in top_reset. The bound port checker asserts the AXI4 handshake and burst
rules.

Besides the ports, the testbench observes two internal interfaces of the
microarchitecture (section 3): the launches of ms_rot (``rot_vec_valid``,
``rot_vec_marker``, ``rot_vec_info``, ``rot_vec_index``, ``rot_vec_pass``
and ``rot_vec_pass_last``) and the decomposition parts that ms_sqrd hands
over (``sqrd_dec_fill_done`` and ``sqrd_dec_fill_info``). In every test the
passes of a PERMUTE vector must follow each other every 4 cycles with one
tile record and vector index, a vector or a marker must start at pass 0, and
a normal vector or a marker must be pass 0 and the last pass. The parts of
one tile must carry one tile record up to the part marked PART_LAST. Only a
last pass counts as the launch of a vector. Besides these checks, the nets
are used by the throughput sequences, the sequences of section 2.15 and two
reset points of section 2.4.

1.7 Plusargs
------------

Besides those of the memory model, the top reads the plusargs in the
following table.

=============  ===========  ===================================================
Plusarg        Default      Meaning
=============  ===========  ===================================================
test           run          Sequence: run, throughput, apb, reset,
                            reset_points, fetch_error, abort,
                            cmpl_error, backpressure, concurrent,
                            read_hold, races, wrr, cmpl_last,
                            fence, stats, err_clear, wrr_change,
                            apb_reset, exokay, permute_throughput,
                            permute_switch, permute_kill,
                            permute_mix, validity, log_clear,
                            reverse_fill, late_run_error,
                            layer_switch or layer_validity, and in
                            the iterative build
                            those of section 2.12
case           (none)       Case definition in dv/tests/cases, without .json
case_seed      1            Seed of the case generator
root           ../../../..  Repository root
python         python3      Interpreter that runs the case generator
watchdog       2000000      Cycle limit of the run
report_limit   10           Differences printed at the end
abort_reads    32           Reads in flight at which the abort test aborts
reset_points   see 2.4      Reset points in order, separated by colons
reset_cycles   5            Cycles of rst_n low at each reset point
kill_tile      1            Tile T searched while the kill of permute_kill
                            lands, with tile T + 1 taken (section 2.15)
all_ok         (off)        Every job of a run test must complete OK
reordered      (off)        A throughput test must see reads complete out of
                            order and bursts interleaved
wide_tiles     (off)        A fill test must see a tile of more than 8 ports
                            land whole (section 2.23)
llr_count      (off)        Count the LLRs of every vector of every OK job
                            (section 2.24)
none_invalid   (off)        No completed job may be INVALID
switch_bound   (off)        A change of search mode must cost exactly
                            what the interface specification states
permute_gap    (none)       Cycles allowed from the last joined launch to
                            the first launch of a PERMUTE job behind it
last_rate      (off)        layer_switch needs the last job at full rate
                            from its second tile on
all_limits     (off)        layer_validity needs every job of 5 to 8 layers
                            accepted
=============  ===========  ===================================================

2 Tests
=======

Each top-level test is one line of dv/tests.mk with a fixed seed, which also
seeds its case. The tests are listed in the following table.

========================  ==================  ===============================================
Test                      Sequence            Content
========================  ==================  ===============================================
axi_mem_model             (own top)           Random master against the memory model:
                                              data, reordering, interleaving, errors
top_sweep_n1              run                 N = 1, every M, every modulation, three
                                              spanning vectors each (all ones, 64
                                              leaves and one random), random SNR, a
                                              ring that wraps
top_sweep_n2              run                 The same for N = 2
top_sweep_n3              run                 The same for N = 3
top_sweep_n4              run                 The same for N = 4
top_pages                 run                 Multi-RB jobs whose y and LLR runs cross
                                              4 KB pages, including page-multiple pitches,
                                              and whose areas straddle a 2^32 boundary
top_noise_per_rb          run                 Multi-RB jobs with sigma spread over 12 to
                                              15 dB between RBs
top_b2b_rings             run                 Jobs on all four rings with weights 0 to 3,
                                              rings of 2 to 8 entries, N, M, modulation,
                                              spanning vector and PERMUTE changing between
                                              jobs, FENCE jobs and INVALID descriptors
top_corners               run                 Zero H column, N = M = 1 QPSK, y far beyond
                                              the constellation edge, bits with no
                                              counter-hypothesis, clip 1 and 127, nearly
                                              singular channels, tiny and saturating gains
top_throughput            throughput          Two 24-RB jobs, N = 4, M = 8, 256-QAM,
                                              64 leaves, 200-cycle reads: no interval
                                              between vector launches above 4 cycles
top_reset                 reset               Random start state, APB read in the first
                                              cycle after reset, reset in mid-traffic,
                                              register values after it, clean jobs
top_reset_points          reset_points        Random start state, a reset at each point
                                              of section 2.4 with AW, W and B held off
                                              in short stretches, each followed by a
                                              first-cycle access, the reset values and
                                              clean jobs
top_apb                   apb                 Reset values, PSLVERR rules, W1C, interrupt
                                              pin, lock rule while enabled and while busy
top_fetch_error           fetch_error         Fetch error on descriptor 1 returned after
                                              younger ones were prefetched, repair, resume
top_abort                 abort               Abort of ring 0 with 32 reads in flight,
                                              clean jobs on ring 1, then ring 0 resumed
top_read_error            run                 SLVERR and DECERR on y and noise reads of a
                                              tile, each followed by a clean job
top_write_error           run                 SLVERR and DECERR on an LLR write, each
                                              followed by a clean job
top_cmpl_error            cmpl_error          SLVERR on the last record posted to ring 0
                                              and DECERR on a record of ring 1 with
                                              younger jobs fetched: halt, HALTED, error
                                              log, FETCH kept, fetched jobs completed,
                                              DONE held on the failed record or moved past
                                              it with the next one, ring 2 running
                                              meanwhile, then both rings enabled again
top_backpressure          backpressure        Multi-RB jobs on three rings with AW and W
                                              held off for 2,000 to 4,000 cycles at a time
                                              and write responses held back, a read error
                                              in one job. Every OK job waits on three or
                                              more AW and W stretches and one B stretch
top_errors_mixed          run                 Shuffled jobs on three rings with read errors
                                              on the first and last y runs and on noise,
                                              write errors on the first and last LLR runs,
                                              INVALID and FENCE jobs, and PERMUTE jobs
                                              among them, one with a read error, one with
                                              a write error and one INVALID
top_write_error_last      run                 A write error on the last LLR run of a job,
                                              followed by a clean job
top_concurrent            concurrent          The concurrent requests of section 8.3 of
                                              the interface specification that no other
                                              test aims at, each swept across the cycle
                                              where the two requests meet (section 2.1)
top_read_hold             read_hold           Multi-RB jobs on three rings with ARREADY
                                              held low for 1,500 to 3,000 cycles and the R
                                              channel for 2,000 to 4,000 cycles at a time,
                                              a read error in one job. Every OK job waits
                                              on an AR and an R stretch, and stretches
                                              hold reads of two jobs
top_races                 races               Abort with a record's W beat held, event
                                              against W1C clear on ABORT_DONE[0],
                                              HALTED[1] and ERROR, descriptor fetch error
                                              against ERR_CLEAR (section 2.1)
top_wrr                   wrr                 Descriptor fetch order under three weight
                                              settings against weighted round robin
                                              (section 2.2)
top_cmpl_last             cmpl_last           Completion write error on the last job of
                                              a ring, and on a ring's only job, retired
                                              by the driver (section 2.5)
top_fence                 fence               FENCE jobs behind a held record response
                                              (section 2.6)
top_stats                 stats               Record counts of jobs built to clip and to
                                              miss counter-hypotheses, N = M = 1 QPSK
                                              and killed jobs (section 2.7)
top_err_clear             err_clear           Read and write errors swept across an
                                              ERR_CLEAR write (section 2.8)
top_wrr_change            wrr_change          Work arriving mid-round and weight
                                              changes between two grants (section 2.9)
top_apb_reset             apb_reset           Reset inside the setup and access phases
                                              of APB accesses (section 2.10)
top_exokay                exokay              EXOKAY on descriptor fetches, tile reads,
                                              LLR writes and a completion record
                                              (section 2.13)
top_permute_n1            run                 PERMUTE, N = 1, every M and modulation, one
                                              job each, random SNR, a ring that wraps
top_permute_n2            run                 PERMUTE, N = 2, every M and modulation,
                                              three lower spanning vectors each (all
                                              ones, the leaf limit and one random),
                                              random SNR
top_permute_n3            run                 The same for N = 3
top_permute_n4            run                 The same for N = 4
top_permute_mix           permute_mix         36 shuffled jobs of both modes, N, M and
                                              modulation changing, two INVALID PERMUTE
                                              jobs: parts and launches of every tile
                                              (section 2.15)
top_permute_corners       run                 The corners of top_corners with PERMUTE, and
                                              all-ones lower spans at 30 dB, where normal
                                              jobs miss counter-hypotheses
top_permute_invalid       run                 PERMUTE with a root span of 2 on each root
                                              level at every N, too many leaves at every
                                              modulation, with SPILL and with RELOAD, each
                                              followed by a good job
top_permute_kill          permute_kill        Read error and abort while tile 1 of a
                                              PERMUTE N = 4 job is searched and tile 2 is
                                              taken, each followed by a PERMUTE and a
                                              normal job (section 2.15)
top_permute_abort         abort               As top_abort with PERMUTE jobs
top_permute_backpressure  backpressure        As top_backpressure with PERMUTE jobs
top_permute_reset         reset               As top_reset with PERMUTE jobs in flight
top_permute_reset_points  reset_points        Resets between the passes of a vector,
                                              between the parts of a tile and at seven
                                              points of section 2.4, in PERMUTE jobs
top_permute_rate_n4       permute_throughput  Two 24-RB PERMUTE jobs, N = 4, M = 8,
                                              256-QAM, 51 leaves per pass, 200-cycle
                                              reads: 16 cycles per vector (section 2.15)
top_permute_rate_n2       permute_throughput  The same at N = 2: 8 cycles per vector
top_permute_switch        permute_switch      A 24-RB normal job, then a PERMUTE N = 4
                                              job: idle cycles of the search at the
                                              switch (section 2.15)
top_validity              validity            N from 8 to 15, M from 16 to 31, M below
                                              N and PERMUTE with M above 8, each alone
                                              and followed by a good job, good jobs
                                              with SPAN[8] to SPAN[15] set and release
                                              1.1 descriptors, then both back to back
                                              (section 2.18)
top_log_clear             log_clear           Error log cleared by the count read, with
                                              and without newer errors between the
                                              read and the clear, and a newer error
                                              swept across the clear (section 2.18)
top_reverse_fill          reverse_fill        Every y run returned in reverse run
                                              order, 1- to 4-RB jobs of both modes
                                              back to back (section 2.18)
top_late_run_error        late_run_error      SLVERR on a late y run held while the
                                              tile's earlier symbols launch, each
                                              followed by a good job (section 2.18)
top_smoke_n8              run                 One job of N = 8, M = 16, 256-QAM, then one
                                              of N = 4, M = 8 behind the split launch gap
top_sweep_wide_n1         run                 N = 1, M 9 to 16, every modulation (2.23)
top_sweep_wide_n2         run                 The same for N = 2
top_sweep_wide_n3         run                 The same for N = 3
top_sweep_wide_n4         run                 The same for N = 4
top_throughput_wide       throughput          Rate at N = 4, M = 16, random latency (2.23)
top_reverse_fill_wide     reverse_fill        Reverse run fill at M up to 16 (2.23)
top_late_run_error_wide   late_run_error      Late y run error at M 12 and 16 (2.23)
top_abort_wide            abort               Abort of 32 reads at M = 16 (2.23)
top_sweep_n5 to n8        run                 N fixed from 5 to 8, every M from N to 16,
                                              every modulation (2.24)
top_throughput_n8         throughput          Rate at N = 8, M = 16, random latency (2.24)
top_switch_n8             layer_switch        Changes of search mode, idle cycles (2.24)
top_rate_after_n8         layer_switch        Rate of a job of 4 layers behind one of 8
                                              (2.24)
top_mix_n8                layer_switch        Every N, modulation and PERMUTE shuffled
                                              (2.24)
top_read_error_n8         run                 Read errors at N = 6 and 8 (2.24)
top_abort_n8              abort               Abort of 32 reads at N = 8 (2.24)
top_backpressure_n8       backpressure        Write hold-offs at N = 5 to 8 (2.24)
top_reset_n8              reset               Reset with jobs of 5 and 8 layers in flight
                                              (2.24)
top_corners_n8            run                 Corner cases at N = 6 to 8 (2.24)
top_validity_n8           layer_validity      N 5 to 15, PERMUTE above 4 layers,
                                              release 1.1 descriptors (2.24)
========================  ==================  ===============================================

Every ``run``, ``cmpl_error``, ``backpressure``, ``read_hold``, ``races``,
``wrr``, ``cmpl_last``, ``fence``, ``stats``, ``err_clear``, ``wrr_change``,
``apb_reset``, ``exokay``, ``permute_*``, ``validity``, ``log_clear``,
``reverse_fill`` and ``late_run_error`` test also checks at the end that
FETCH and DONE of every ring equal PROD, that no ring is busy, that the error
log holds exactly the injected errors, and that IRQ_STATUS and irq are clear. An injected error is expected in the log when its job completed
with it. It is also expected for an ABORTED job if the memory still returned
the error response, and never for a job dropped by a reset, because the reset
clears the log.

2.1 Concurrent Requests
-----------------------

top_concurrent places each pair of requests of the concurrent request table
of the interface specification (section 8.3) against each other with the
memory gates of section 1.2. A small monitor in the testbench records, in
testbench cycles, every AR, the last and the first error beat of every read
burst, the last W beat and the response of every write burst, every APB
write and, while a sweep runs, the irq pin. The outcome of every try is
checked as given below, and a try hits its case when the monitored cycles
show that the two requests met. The test fails if a case is never hit. The
cases are listed in the following table.

=====================  ========================================================
Case                   Method and check
=====================  ========================================================
PROD during a fetch    A descriptor fetch of ring 1 is gated and PROD is
                       written for a second job, with the data released 40
                       cycles later down to one cycle after the write. Both
                       jobs must end OK in order and FETCH must equal PROD.
Abort during a record  The response of a ring 0 record is gated and the ring
                       is aborted. Twice the response is held for 600 cycles,
                       during which ABORT_DONE[0] must stay clear, STATUS must
                       read aborting and busy and DONE must not move. Three
                       tries release it one to three cycles after the abort
                       write starts. The record must keep status OK, and
                       ABORT_DONE[0] must follow its response.
Error and abort        A read of ring 2 that returns SLVERR is gated and
                       released from 100 cycles after the abort write to 100
                       cycles before it, with the burst returned in the cycle
                       after the release. An abort 8 or more cycles before the
                       error response must give ABORTED and an abort 8 or
                       more cycles after it must give READ_ERROR, because
                       the interface specification leaves the order free in
                       between. The scoreboard checks either record and the
                       log.
Two errors in one job  Two y reads of ring 3 with SLVERR and DECERR are gated
                       and released 30 cycles apart, in address order in one
                       job and against it in the other. The record and the log
                       must hold the first response's burst and code, and the
                       log must count 2.
Event and W1C clear    The response of a ring 3 record with IRQ is gated and
                       released so that DONE[3] is set from 5 cycles before
                       to 6 cycles after a W1C write of the bit, with
                       IRQ_ENABLE holding DONE[3] alone. From the irq pin
                       every try is found to set the bit before, in or after
                       the clear cycle. The bit must read set in the last
                       two, and an event may never be lost.
FENCE job              A 3-RB job of ring 0 is kept running by a gated H read
                       while a FENCE job of ring 1 and a job of ring 2 are
                       posted. No data read of either may come while it is
                       held, the FENCE job's first read must follow the
                       earlier job's record and the later job's first read
                       must not precede the FENCE job's.
=====================  ========================================================

The DONE[3] sweep is aimed at the event in the same way as the W1C sweeps
of top_races, described below. The first try releases the response 10
cycles ahead of the write. When the releases were instead placed at fixed
leads from the write, a random BVALID let the event drift against the lead
and skip the clear cycle on seeds 501 and 503.

The irq pin gives the cycle of the DONE[3] event. A bit that is set and
later cleared raises irq up to a fixed number of cycles after the clear,
and that number, measured on the tries where the event came first, places
the event of the other tries.

The tries of seed 34 are counted in the following table.

=====================  =====  ================================================
Case                   Tries  Hits
=====================  =====  ================================================
PROD during a fetch    6      5 with PROD written while the fetch was in
                              flight, 3 of them within 2 cycles of its data
Abort during a record  5      4 with the record response outstanding, 2 of
                              them within 2 cycles of the response
Error and abort        18     7 aborts before the error response (all
                              ABORTED), 1 in its cycle, 10 after it. Aborts up
                              to 5 cycles after the response gave ABORTED,
                              from 6 cycles on READ_ERROR
Two errors in one job  2      2 with both errors returned
Event and W1C clear    24     11 events before the clear, 2 in its cycle,
                              11 after it (irq lag 0 cycles)
FENCE job              1      1 with the FENCE job fetched while the earlier
                              job ran
=====================  =====  ================================================

The other rows of the table are covered elsewhere. top_apb writes every
locked ring register while the ring is enabled and while it is disabled but
busy. top_b2b_rings and top_errors_mixed run jobs of several rings together,
and the scoreboard and the driver check the slot rotation and the order per
ring. top_wrr checks the grant order (section 2.2).

Each check of top_concurrent was shown to fail by reversing its expectation
in a copy of the testbench outside the repository, all in one run with the
error limit raised. Every one of the 30 reversed checks, the hit counts
included, reported failures. After the DONE[3] sweep was aimed at the event,
its same-cycle rule (the bit required clear) and the error and abort rule
(READ_ERROR required for an abort 8 or more cycles ahead) were reversed again
and both failed.

top_races places the status and log updates of sections 4.5 and 4.6 of the
interface specification against the writes that clear them, and an abort
against a held record beat, with the same gates and monitor. The cases are
listed in the following table.

=====================  ========================================================
Case                   Method and check
=====================  ========================================================
Abort during a record  The W beat of a ring 0 record is held by a data gate
W beat                 once its AW has been accepted, and the ring is aborted.
                       Twice the beat is held for 600 cycles, during which
                       WVALID must stay high, ABORT_DONE[0] must stay clear,
                       STATUS must read aborting and busy and DONE must not
                       move. Four tries release it from 3 cycles before to
                       1 cycle after the abort write. The record must keep
                       status OK, and ABORT_DONE[0] must follow its response.
ABORT_DONE and W1C     The response of a ring 0 record is held under an abort
clear                  of the ring and released so that ABORT_DONE[0] is set
                       from 8 cycles before to 9 cycles after a W1C write of
                       the bit.
HALTED, ERROR and W1C  A descriptor fetch of ring 1 that returns SLVERR is held
clear                  and released so that the bit is set from 8 cycles
                       before to 9 cycles after a W1C write of HALTED[1] or
                       of ERROR. Every try must halt ring 1 with FETCH at the
                       failed index, and the same descriptor is fetched again
                       once the ring is enabled.
Error and ERR_CLEAR    The same fetch error against a write of ERR_CLEAR over
                       the same offsets. An error logged before the clear must
                       leave ERR_INFO and the address at zero. An error logged
                       in the clear cycle or later must be in the log with
                       code 4, ring 1, slot 0, SLVERR, the descriptor address
                       and COUNT 1.
=====================  ========================================================

These sweeps aim the write at the event, not at the gate release. While
they run, the memory model sends a gated read burst in the cycle after its
gate opens, beat after beat and ahead of every other read, whatever latency
was drawn for it. A gated write response is sent in the cycle after its
gate opens as well. The first try releases the gate 12 (abort) or 16 (fetch
error) cycles ahead of the write and measures from the irq pin how far the
event fell from the clear. Every later try takes its lead from the distance
measured on the try before it. The aim steps from 8 cycles before the clear
to 8 after it, two tries per offset, and the last try aims 9 cycles after
it. An outcome that is still missing at the end gets up to 8 more tries
aimed at it, and the test fails if it is still missing then. Each try
prints where it was aimed and where it landed. Before the sweeps were aimed
this way, the descriptor beat returned 1 to 20 or more cycles after its
gate opened, depending on the latency drawn for the fetch and on other
reads, and the HALTED[1] sweep missed the clear cycle once the read traffic
changed.

The W1C sweeps are checked as the DONE[3] sweep of top_concurrent, with
IRQ_ENABLE holding the swept bit alone. The ERR_CLEAR sweep takes the cycle
in which the log took the error from the ERROR bit and the irq lag of the
ERROR sweep. This relies on ERROR being set in the cycle in which the log
counts the error (interface specification, section 4.6). The log is read
and cleared after every try whatever ERROR shows, and the closing check
expects every error it counted. The failed descriptor is repaired at the end
and runs OK.

The tries of seed 36 are counted in the following table.

=====================  =====  ================================================
Case                   Tries  Hits
=====================  =====  ================================================
Abort during a record  6      4 with the W beat held at the abort, 2 of them
W beat                        within 2 cycles of the beat
ABORT_DONE and W1C     36     17 events before the clear, 2 in its cycle,
clear                         17 after it (irq lag 0 cycles)
HALTED and W1C clear   36     17 before, 2 in its cycle, 17 after (lag 0)
ERROR and W1C clear    36     17 before, 2 in its cycle, 17 after (lag 0)
Error and ERR_CLEAR    36     17 errors before the clear (log empty), 2 in
                              its cycle and 17 after it (error logged)
=====================  =====  ================================================

Every try landed on its aim, so no try was added.

Each check of top_races, top_read_hold and top_wrr was shown to fail in the
same way, 31 reversed checks in two runs, the hit counts included. With the
aimed sweeps, the same-cycle rules were reversed again (the bit required
clear and the error required wiped when the event meets the clear), and
both failed.

The RAM wrappers that synthesis maps to ASAP7 macros are tested apart from
the block, because the simulated builds use the behavioral RAMs. The test
ram_macro (dv/unit/tb_ms_ram_macro.sv) runs both wrappers on simulation
models of the macros (dv/unit/asap7_macros.v) against the behavioral
wrappers, with random reads and writes over the tilings of the block and
over tilings of several rows and padded columns. The models return X after
a cycle without a read. A read of the word being written in the same cycle
returns the old word in the models, as in the behavioral wrapper, and this
has not been checked against the macros' own timing views.

2.2 Grant Order
---------------

top_wrr reads the grant order from the descriptor fetches at the AR port,
which leave in grant order (interface specification, section 8.1). For each
weight setting the test posts every job of the setting at once and counts
the fetches of each ring. The check window opens 10 cycles
after the last PROD write and closes with the fetch that takes a ring's last
posted job, so every ring in it has work. In the window the runs of grants
must follow ring order 0, 1, 2, 3 over the rings that are enabled and have
work. Every run but the first and the last must be exactly the ring's
weight long (0 counts as 1), and those two no longer. A ring that is
disabled or has no work must not be fetched at all during its setting, and
every setting must show three or more full rounds. Most jobs are INVALID
descriptors, which complete without reading data. The settings of seed 37
are listed in the following table.

=======  ===========  ======================  ============  ======  ======
Setting  Weights      Rings                   Jobs posted   Grants  Rounds
=======  ===========  ======================  ============  ======  ======
0        1, 1, 1, 1   All enabled             6, 6, 6, 6    17      3
1        2, 0, 3, 1   All enabled             12, 6, 18, 6  29      3
2        3, 2, 4, 1   Ring 1 disabled, ring   18, 2, 24, 0  34      4
                      3 enabled without work
=======  ===========  ======================  ============  ======  ======

The jobs of ring 1 in setting 2 are fetched once the ring is enabled after
the check.

2.3 Read Hold-Offs
------------------

top_read_hold runs 17 multi-RB jobs of 1 to 4 layers on three rings with
``axi_ar_hold`` 3000, ``axi_r_hold`` 4000, ``axi_hold_gap`` 3000 and read
latencies of 20 to 200 cycles. One job has a DECERR on a y read. A monitor
samples every stretch that stalled a transfer at its start and every 64
cycles after, and counts the jobs that own a read burst in flight or the
address waiting on AR. The test requires a wait of 2,000 cycles or more on
each channel, at least one stretch of each channel with reads of two jobs,
and at least one AR and one R stretch between the descriptor fetch and the
record of every OK job. The results of seed 35 are listed in the following
table.

=======  ==========  ============  ==================  ===============
Channel  Stalling    Longest wait  Stretches with two  Fewest per job
         stretches   (cycles)      jobs reading
=======  ==========  ============  ==================  ===============
AR       19          2,699         4                   2
R        19          3,989         12                  2
=======  ==========  ============  ==================  ===============

At most 21 reads were in flight. The tile stores hold two tiles, so no
stretch held reads of more than two jobs.

2.4 Reset Points
----------------

The reset_points sequence places a reset at chosen points of a job's life.
For each point it posts two jobs of ring 0 and one of ring 2 (2 RBs each,
N = 2 to 4, M = 8) and holds the driver's completion service off, so that
no APB access falls between the trigger and the falling rst_n. A trigger is
sampled on the falling edge, so a handshake that it sees has taken place
when rst_n falls. Jobs still in flight are dropped, and every byte they
wrote must still equal the model's.

The first access after each reset starts in the first cycle after rst_n
rises. It is a read of ID at even points and a write of IRQ_ENABLE at odd
ones. Every global, ring and job slot register must then read its reset
value and irq must be low, and one clean job on each ring must complete
bit-exact. The points are listed in the following table.

=================  ============================================================
Point              Reset placed
=================  ============================================================
fetch_held         1 to 40 cycles after the AR of a gated descriptor fetch
fetch_beat         After the first beat of a descriptor fetch
reads_interleaved  After a beat that left another burst unfinished, with 8 or
                   more reads in flight
w_half             After a W beat other than the last of an LLR burst
aw_accepted        After the AW of an LLR burst, before its first W beat
record_aw          After the AW of a completion record, before its W beat
record_b           1 to 20 cycles after the W beat of a record whose
                   response is gated
abort_drain        0 to 6 cycles after an abort of ring 0 that STATUS shows
                   still draining, with 8 or more reads in flight
fetch_halt         5 to 200 cycles after a SLVERR on the second descriptor
                   fetch of ring 0, with the ring halted
cmpl_halt          5 to 200 cycles after a SLVERR on a completion record,
                   with ring 0 halted
aw_held            After AWVALID has waited 16 cycles on a hold-off stretch
w_held             After WVALID has waited 16 cycles on a hold-off stretch
b_held             After a due response has waited 16 cycles on a hold-off
                   stretch
back_to_back       With reads and writes in flight, followed by three resets
                   of 1 to 4 cycles, each 0 to 3 cycles after the first-cycle
                   read of ID that ended the last one
sync_window        With reads and writes in flight, followed by releases of
                   1 and then 2 cycles, inside the synchronized release
short              As w_half, with rst_n low for one cycle
mid_vector         After a launch of a PERMUTE vector other than its last
                   pass, so the reset falls between two passes
parts_filling      1 to 40 cycles after ms_sqrd handed over a decomposition
                   part of a PERMUTE tile other than its last
=================  ============================================================

Without ``+reset_points`` the sequence runs every point except aw_held,
w_held and b_held, which need the hold plusargs of the memory model, and
mid_vector and parts_filling, which need PERMUTE jobs.
reads_interleaved is never reached with a fixed read latency, because the
memory then returns the oldest burst first. top_permute_reset_points runs
mid_vector, parts_filling, w_half, aw_accepted, record_b, abort_drain,
back_to_back, sync_window and short with PERMUTE jobs of N = 2 to 4 as the
jobs of each point and clean jobs of both modes.

2.5 Lost Completion Records
---------------------------

top_cmpl_last fails the record of the last job that a ring runs. Ring 0
posts three jobs and the third record gets SLVERR, and ring 1 posts a single
job whose record gets DECERR, while ring 2 runs four 2-RB jobs. For each
failed record the test requires that the driver retired it from the error
log alone, that the log holds code 5 with the ring, slot, response and record
address, and that the ring reads halted, disabled and idle with FETCH equal
to PROD. DONE must stay on the lost record over 2,000 cycles, and again
after both rings are enabled with no work. Ring 0 then gets five more jobs in
its four entries, so the driver must wait for DONE while the lost record
holds it back. DONE must pass the lost record with the first of them and end
equal to PROD. Ring 1 ends with DONE on its lost record, and DONE[1] must
never have been set, because DONE of ring 1 never moved.

2.6 FENCE and the Record Response
---------------------------------

top_fence holds the write response of an earlier job's completion record
with a response gate and posts a FENCE job on another ring, or on the same
ring, followed by a job of ring 3. After 1,500 cycles with the response held
the FENCE job must occupy a job slot (slot status valid with its ring and
index), and neither it nor the job behind it may have read. Once the gate
opens, the FENCE job's first data read must come after the cycle of the held
response, and the next job's first read after the FENCE job's. The tries are
listed in the following table. In every try the FENCE job was found in its
slot while the response was held, and with seed 40 it read 13 cycles after
the response each time.

=====  ==========================  ===============  =========================
Try    Earlier jobs                Held record      FENCE job posted
=====  ==========================  ===============  =========================
0      One job of ring 0           Its own          On ring 1, after the
                                                    held record was written
1      One job of ring 0           Its own          On ring 1, behind it
2      Ring 0, then ring 2         Ring 2's         On ring 1, after the
                                                    held record was written
3      One job of ring 2           Its own          On ring 0, behind it
4      One job of ring 0           Its own          On ring 0, after the
                                                    held record was written
=====  ==========================  ===============  =========================

2.7 Record Statistics
---------------------

top_stats runs jobs at 30 dB SNR with low clip levels and checks their
counts against both the model and the rule that produced them. Its jobs and
the counts of seed 41 are listed in the following table.

=============  ============================  ==============  ===============
Job            Setting                       Check           Seed 41
=============  ============================  ==============  ===============
sparse         2x4 16-QAM, 2 RBs, spanning   CLIPPED at      672 clipped,
               vector 2 2 1 1, clip 2        least 1/5 and   2,016 missing
                                             MISSING at      of 2,688
                                             least 1/2
clipped        2x4 16-QAM, 64 leaves,        CLIPPED at      1,008 of 1,344
               clip 2                        least 1/2
missing        4x4 256-QAM, one leaf         MISSING all     5,376 of 5,376
single_full    1x1 QPSK, four leaves,        MISSING zero,   336 clipped,
               clip 2                        CLIPPED at      0 missing
                                             least 1/4
single_ones    1x1 QPSK, one leaf            MISSING all     336 of 336
killed         3 RBs, read error on tile 1   Exact counts    24 vectors
killed         2 RBs, write error on tile 1  Exact counts    252 vectors
=============  ============================  ==============  ===============

One leaf leaves every bit without a counter-hypothesis, and four leaves hold
every QPSK point, so those two rules follow from the interface specification
alone. The two killed jobs are held to the vectors found in memory (section
1.4) and must have written some but not all of their vectors. The read that
fails the first of them is held by a read gate until its first LLR byte is
written, because with seed 903 the job was killed before it wrote any.

2.8 Error Log Against ERR_CLEAR
-------------------------------

top_err_clear sweeps a read error and a write error across a write of
ERR_CLEAR, as top_races does with a descriptor fetch error, and
iter_err_clear runs the same sweeps in the iterative build and then a
framing error. The read error is a SLVERR on a y beat whose read is held by
a read gate, and the write error a DECERR on an LLR burst whose response is
held. The framing error comes from an APRIORI job whose only frame is
handed to the decoder model at the swept cycle, with TLAST on its first
beat and the decoder offering a beat in every cycle. Each try posts a
fresh 1-RB job, waits until every other read of it has returned and then
opens the gate a set number of cycles from the ERR_CLEAR write. The memory
offers the held beat or response in the first cycle after the gate opens.
The ERROR bit, alone in IRQ_ENABLE, gives the cycle in which the log counted
the error, and a W1C of ERROR after each try gives the irq lag, which must be
the same in every try. The first try places the error far ahead of the clear
and calibrates the lead, and the next 22 place it from 5 cycles after the
clear to 5 cycles before it, each offset twice. An error counted before the
clear cycle must leave ERR_INFO and the address at zero. An error counted in
the clear cycle or later must be in the log with its code, ring, slot,
response and burst address, counted once (a framing error has response and
address zero). Every sweep must reach all three orders. The sweeps read and
clear the log themselves, so their jobs are left out of the closing log
check. The tries of seed 42 (top_err_clear) and seed 132 (iter_err_clear)
are counted in the following table.

=========  ===========  =====  ==============================================
Error      Build        Tries  Hits
=========  ===========  =====  ==============================================
Read       Both         23     11 before the clear (log empty), 2 in its
                               cycle, 10 after it (error logged)
Write      Both         23     11 before the clear, 2 in its cycle, 10 after
Framing    Iterative    23     11 before the clear, 2 in its cycle, 10 after
=========  ===========  =====  ==============================================

2.9 Grant Order Under Change
----------------------------

top_wrr_change checks the grant order against a model of the rule in the
testbench, written from the interface specification (sections 4.3 and 8.3).
A ring takes up to its weight of consecutive grants, with 0 counted as 1,
and the next grant goes to the next ring in order 0, 1, 2, 3 that is
enabled and has work. Each try posts INVALID descriptors on every ring with
work and holds the descriptor fetch of one job with a read gate. Grants stop
behind it, and once FETCH and DONE of all rings have both been steady for
200 cycles, so that no job ahead of the held fetch can still free a prefetch
entry, the change is made, either the doorbell of an idle ring or a CTRL write of a new
weight. FETCH must not move during the change, so the number of grants
before it is known. The fetches at the AR port give the order. The model is
synchronized at the first change of ring after every doorbell has landed
and must then predict every later grant, with the change applied from the
next grant on. A try hits when the idle ring gained work while the ring
being served had grants left, or when the weight change gives a different
order than the unchanged weight would. Each kind must hit at least once.
The tries of seed 43 are listed in the following table, and all hit.

=====  ==============  ==================  ======  ===============================
Try    Weights         Jobs per ring       Grants  Change after the held fetch
=====  ==============  ==================  ======  ===============================
0      4, 2, 4, 1      12, 10, 12, 0       40      6 jobs on ring 3 (12 grants)
1      2, 3, 1, 4      10, 0, 6, 14        36      6 jobs on ring 1 (12 grants)
2      4, 4, 4, 4      14, 14, 0, 14       50      8 jobs on ring 2 (18 grants)
3      3, 3, 3, 3      12 each             48      Weight of the ring being
                                                   served set to its run so far
4      4, 2, 4, 2      14, 8, 14, 8        44      Weight of the ring being
                                                   served raised to 6
5      2, 2, 2, 2      10 each             40      Weight of the next ring
                                                   raised to 4
6      1, 4, 1, 4      6, 14, 6, 14        40      Weight of the ring being
                                                   served set to 0
=====  ==============  ==================  ======  ===============================

2.10 Reset Inside an APB Access
-------------------------------

top_apb_reset pulls rst_n low inside an APB access while the driver holds
the bus, a quarter, a half or three quarters of the way from the falling edge
that starts the setup or access phase to the rising edge that would sample
it. Six of the eight accesses are writes (IRQ_ENABLE, CTRL of
rings 2 and 3, BASE_LO of ring 1, PROD of ring 0 and ERR_CLEAR) and two are
reads (ID and IRQ_STATUS). Five resets fall with four or more reads of a
2-RB job in flight. PREADY must be low just after rst_n falls and at every
edge while it is low. The first access after each reset starts in the first
cycle after rst_n rises, a read of ID and a write of IRQ_ENABLE in turn,
and every register must then read its reset value, so no cut write took
effect. One clean job then runs after each reset.

Each check added for sections 1.3, 1.4 and 2.5 to 2.10 was shown to fail by
reversing its expectation in a copy of the testbench outside the repository,
all in one run of the six tests, iter_err_clear, iter_tlast_early,
top_cmpl_error and top_write_error with the error limit raised. 55 of the 56
reversed checks reported failures. The check that DONE passes a failed
record only with the next one was not reached, because the driver now
retires such a record from the log first.

2.11 Runs Outside the Suite
---------------------------

The runs in the following table were made once from a make file outside
the repository that adds test lines to dv/tests.mk. All passed, top_concurrent
with the change of section 2.1 and top_stats with that of section 2.7.

=======================  =============  =======================================
Runs                     Seeds          Settings
=======================  =============  =======================================
reset_points             601 to 605     Default points
reset_points             611, 612,      Default points, rst_n low for 1 or
                         621, 622       2 cycles
reset_points             631 to 633     Default points, reads of 200 to 400
                                        cycles
reset_points             641 to 643     Hold-off points with w_half, record_b,
                                        cmpl_halt and short, short stretches
reset_points             651, 652       back_to_back, sync_window and short,
                                        eight points
reset_points             661 to 663     Default points, random start state
reset_points             671            As 641, random start state
reset_points             682, 683       Default points but reads_interleaved,
                                        fixed 200-cycle reads
reset_points             691 to 697     As top_reset_points, rst_n low for one
                                        cycle from 696 on
reset_points             701, 702       Every point, with the hold-off
                                        stretches of top_backpressure
reset_points             711 to 720     As top_reset_points, rst_n low for 1
                                        to 4 cycles
reset_points             721 to 723     As top_reset_points, reads of 200 to
                                        400 cycles
top_concurrent           501 to 504     As in the suite
top_backpressure         511 to 514     As in the suite
top_cmpl_error           521 to 524     As in the suite
top_errors_mixed         531 to 534     As in the suite
top_write_error_last     541 to 544     As in the suite
top_cmpl_last,           901 to 903     As in the suite
top_fence, top_stats,
top_err_clear,
top_wrr_change,
top_apb_reset
Every other top test     Its own        Random start state of ms_top_uplink
ram_macro, sqrd_long     Their own      Random start state of their units
=======================  =============  =======================================

The costs of jobs without a tile to run, given in the interface specification
(section 8.5), were measured once in the same way, with a sequence added to the
top-level testbench outside the repository. Each run posts a valid job A, then
jobs without a tile, then a valid job C. Every job has 4 layers over 8 ports,
256-QAM and 64 leaves, and the jobs after A have 4 RBs unless the table says
otherwise. Reads take a fixed 200 cycles, write responses come up to 40 cycles
late and every other channel is always ready. INVALID jobs (CLIP = 0) follow A
on its ring, or sit on ring 1 as the killed jobs do, which gave the same gaps.
Killed jobs are valid jobs on ring 1, which has a weight of 3, so they are
granted between A on ring 0 and C on ring 2, and ring 1 is aborted at a set
cycle of the testbench's count from reset. A run counts only if no killed job
read before the abort, which the sequence checks. The gap is the number of
cycles from the AW handshake of A's last LLR run to that of C's first, taken
from the port log. The scoreboard found no LLR mismatch in any run and reported
only the ABORTED records, for which the sequence set no expectation. The gaps
are listed in the following table.

====================  ==========  ============  ===============================
Jobs between A and C  RBs of A    Abort cycle   Gap in cycles
====================  ==========  ============  ===============================
None                  1, 4, 12                  96
1 INVALID             1, 4, 12                  328, 316, 315
1 INVALID             4                         316 with 1, 4, 12 or 24 RBs
                                                in the INVALID job
2 INVALID             1, 2, 3,                  325, 325, 324, 276, 324
                      4, 12
3 INVALID             1, 2, 3,                  1,872 (1,823 with 24 RBs in
                      4, 12                     the INVALID jobs, 1,824 behind
                                                12 RBs)
4 INVALID             4                         1,872
5 INVALID             4                         1,920
1 killed              2           500, 1,100    377
1 killed              4           300, 500      376
1 killed              4           800 to 2,056  480 (316 with 1 RB in the
                                                killed job)
1 killed              8, 12       300 to 2,700  316, 315
2 killed              1           288, 400      325, 1,680
2 killed              2           288, 400,     325, 1,008, 1,008, 1,680,
                                  500, 800,     1,680
                                  1,100
2 killed              3           288, 400,     324, 1,008, 1,008, 1,680
                                  800, 1,100
2 killed              4           300, 500,     431, 431, 959
                                  800 to 2,056
2 killed              8, 12       500 to 2,600  276, 324
3 killed              1, 2, 3,    291 to 2,056  1,823 to 1,872
                      4, 12
====================  ==========  ============  ===============================

On an idle block the record of one INVALID job was written 1,085 cycles after
the AR handshake of its descriptor fetch as the first job after reset, and
1,075 and 1,082 cycles after it when posted 5,000 cycles after a valid job
had completed.

2.12 Iterative Build
--------------------

The same testbench runs the iterative build when it is compiled with
dv/tb/tb_iterative.f, which defines MS_TB_ITERATIVE. The top then
instantiates ms_top_iterative, binds the port checker to it and connects a
behavioral decoder (ms_tb_decoder.sv) to the two streams. The uplink tests
are unchanged, and the iterative tests are selected by the same ``+test``
plusarg.

The decoder offers a-priori beats from a frame plan and takes extrinsic
beats, each with TVALID or TREADY drawn per cycle. It is reset with the
block, drops what it was offering, and offers a beat and TREADY in the first
cycle after the release. With skip_reset set by a sequence it is not reset
and keeps its beat, its plan and its TREADY through a reset of the block
(iter_reset_alone). For each valid job with APRIORI the sequence plans
one frame per RB of 21 N Q beats with random LLRs (mostly small values, with
-128, 127 and zero drawn often). A frame can also be planned short (TLAST
early) or long (TLAST missing, then extra beats up to a TLAST). Every beat
the block takes is queued in the model with ms_model_apri_push, so the model
reads exactly the frames that the block took.

The scoreboard of the iterative build extends that of the uplink build. A
job with a stream flag is run in the model at its record, and the model's
extrinsic beats are queued for comparison with the beats at the port, in
order and TLAST included. For a job that failed, an LLR at the port may also
be zero (section 4.2). A job with read errors runs once without them for its
LLR bytes and once with them for its record, with the a-priori stream
rewound by ms_model_apri_seek between the runs. A job that completes before
the block took its a-priori frames fails. The spilled context of every SPILL
job is expected byte for byte as the model wrote it, and every context byte
of a job that completed OK must be written. At the end, every planned
a-priori beat must have been taken and used by a job, and no extrinsic beat
may be missing or left over.

A PERMUTE job with a stream flag is checked in the same way, and its record
must hold MISSING zero as in section 1.4. Its frames have the layout of the
normal mode, so the decoder model and the frame counts do not change with
the mode. A framing error of a job whose ring is aborted can reach the slot
after the abort, so such a job may also complete ABORTED, and its record and
frames are then checked as those of any killed stream job.

The counts of a failed STREAM_OUT job are checked once all its extrinsic
beats have arrived. A vector of the job was sent with its own LLRs when the
model ran it and every byte at the port equals the model's, and with zeros
when every byte is zero. The vectors with their own LLRs must be the first K
of the job in stream order and every later vector must be zeros (interface
specification, section 9.2). VECTORS, CLIPPED and MISSING must equal K and
the model's clip and miss counts summed over those K vectors. A vector whose
model LLRs are all zero is both, so K can lie in a range, and the record
must fit one K in it. The model's run is the one with the job's read errors,
or the one that stops at the failed frame, so a vector of a tile with a read
error, or one whose a-priori LLRs never arrived, is never counted. The
values of K at the seeds of the suite are listed in the following table.

==========================  ====  ==========================  ============
Test                        Job   Failure                     K / vectors
==========================  ====  ==========================  ============
iter_frames_killed          0     SLVERR on y of tile 1       0 / 504
iter_frames_killed          2     Abort in tile 1             190 / 672
iter_frames_killed          3     Abort before its first      0 / 504
                                  read
iter_tlast_early            0     Early TLAST in tile 1       0 / 504
iter_tlast_early            4     TLAST on the first beat     0 / 168
iter_reload_read_error      3     SLVERR on a y' record of    0 / 504
                                  tile 1
iter_stream_counts          0     SLVERR on y of tile 3       368 / 672
iter_stream_counts          1     DECERR on y of tile 2       214 / 672
iter_stream_counts          2     SLVERR on noise of tile 2   0 / 504
iter_stream_counts          3     DECERR on y of tile 1       0 / 504
iter_stream_counts_framing  0     Early TLAST in tile 1       253 / 504
iter_stream_counts_framing  2     TLAST missing in tile 1     334 / 336
iter_stream_counts_framing  3     Early TLAST in tile 1       253 / 336
iter_reset_alone            3, 4  Rest of an old frame        0 / 336
==========================  ====  ==========================  ============

The plusargs of the decoder are listed in the following table.

=============  ===========  ===================================================
Plusarg        Default      Meaning
=============  ===========  ===================================================
apri_valid     70           Percent of cycles in which a beat is offered
extr_ready     70           Percent of cycles with TREADY high
spill_hold     3000         Cycles the last spill burst is held (spill_reload)
extr_stall     4000         Cycles of each TREADY stall (iter_backpressure)
extr_gap       1500         Longest gap between those stalls
min_ports      1            Fewest ports that every job of the case must have
                            (iter_spill_rate, iter_stalls)
=============  ===========  ===================================================

The iterative tests are listed in the following table.

==========================  =================  =====================================
Test                        Sequence           Content
==========================  =================  =====================================
decoder_model               (own top)          The decoder model against a stream
                                               sink and source driven from the
                                               model, 25 jobs of 1 to 8 layers
                                               over up to 16 ports, the first of
                                               8 layers of 256-QAM, with planted
                                               faults (a changed LLR, zeros where
                                               they may and may not stand, a moved
                                               TLAST): every fault counted once
                                               and a frame of 1,344 beats compared
iter_sweep_n1 to n4         run                The cases of top_sweep_n1 to n4, no
                                               stream flags
iter_spill_reload           spill_reload       Three SPILL jobs, the W data of the
                                               last spill burst held for 3,000
                                               cycles, then four FENCE RELOAD jobs
                                               posted during the hold: no record of
                                               the spill and no context read until
                                               the release, context image and every
                                               LLR bit-exact, and a reload with the
                                               spill's search equal to the spill
iter_decoder_stalls         iter_run           105 shuffled jobs over every N, two
                                               M of each N (M = N and the largest
                                               M of the full run) and every
                                               modulation with APRIORI,
                                               STREAM_OUT or both, spanning vectors
                                               up to 64 leaves, TVALID 45% and
                                               TREADY 40%
iter_tlast_early            tlast_early        A frame with TLAST in mid-frame, one
                                               with TLAST missing, one with TLAST
                                               on its first beat, each followed by
                                               a bit-exact job: FRAMING_ERROR,
                                               framing errors in the log, frames
                                               counted
iter_frames_killed          frames_killed      SLVERR on y and DECERR on noise in
                                               stream jobs, an abort in the middle
                                               of a stream job with a FENCE stream
                                               job behind it, then bit-exact stream
                                               jobs: one frame per RB on each
                                               stream for every valid job
iter_stream_ring            stream_ring        Stream jobs on rings 1 to 3 with
                                               nothing offered on the a-priori
                                               stream complete INVALID, then mixed
                                               with ring 0 stream jobs
iter_throughput             iter_throughput    A 24-RB SPILL pass and a 24-RB
                                               RELOAD, APRIORI and STREAM_OUT pass,
                                               N = 4, M = 8, 256-QAM, 64 leaves,
                                               200-cycle reads, decoder never
                                               stalls: no launch interval above 4
                                               cycles in either pass
iter_reload_read_error      iter_faults        SLVERR on a y' record and DECERR on
                                               an R record of RELOAD jobs, then
                                               clean reloads
iter_spill_write_error      iter_faults        SLVERR on a spill burst, then a
                                               clean spill and its reload
iter_backpressure           iter_backpressure  TREADY held low for 4,000 cycles at a
                                               time with AW, W and B held off as
                                               in top_backpressure, stream, spill
                                               and uplink jobs on two rings
iter_reset                  iter_reset         Random start state, two resets in the
                                               middle of a frame on both streams,
                                               each followed by a beat and TREADY
                                               in the first cycle and a bit-exact
                                               stream job
iter_modulation             iter_run           Back-to-back stream jobs with the
                                               modulation and N changing
iter_err_clear              err_clear          Read, write and framing errors swept
                                               across an ERR_CLEAR write (section
                                               2.8)
iter_reset_alone            iter_reset_alone   Three resets of the block alone with
                                               the decoder running in the middle
                                               of a frame on both streams, then
                                               stream jobs (see below)
iter_stream_counts          iter_run           Read errors on the later tiles of
                                               STREAM_OUT jobs, so that some
                                               vectors were sent, then a bit-exact
                                               job
iter_stream_counts_framing  tlast_early        Early and missing TLAST in the
                                               second frame of stream jobs, with a
                                               beat offered in 10% of cycles, so
                                               the first tile is sent
iter_torn_abort             torn_runs          APRIORI jobs aborted while their
                                               a-priori stream is starved inside
                                               an LLR run (section 2.13)
iter_torn_read_error        torn_runs          The same with a read error on tile 1
                                               instead of the abort
iter_permute_streams        iter_permute       17 stream jobs: PERMUTE at N = 1 to 4
                                               over 2 or 3 RBs, with APRIORI,
                                               STREAM_OUT or both, between normal
                                               stream jobs, TVALID 45%, TREADY 40%
                                               and stretches of stalls: every job
                                               OK and bit-exact, every PERMUTE job
                                               with all its vectors and MISSING
                                               zero, both streams stalled, frames
                                               counted
iter_permute_valid          iter_refused       PERMUTE with SPILL, with RELOAD,
                                               with a root span of 2 and with more
                                               than 64 leaves, each with stream
                                               flags and followed by a good job
                                               (see below)
iter_random_1 to 3          iter_random        Every kind of job, fault, abort and
                                               stall drawn at random from seeds 141
                                               to 143 (section 2.14)
iter_validity               validity           The case of top_validity
                                               (section 2.18)
iter_reverse_fill           reverse_fill       The case of top_reverse_fill
                                               (section 2.18)
iter_validity_flags         iter_validity\_    The descriptor check of this build
                            flags              past 8 ports and 4 layers, with
                                               stream, SPILL, RELOAD and PERMUTE
                                               flags (see below)
iter_spill_rate_m16         iter_spill_rate    A 4-RB SPILL pass and a RELOAD pass
                                               of its context with the same
                                               search, N = 4, M = 16, 256-QAM, 64
                                               leaves, reads of 200 to 250 cycles
                                               reordered and interleaved as in
                                               top_throughput_wide: no launch
                                               interval above 4 cycles in either
                                               pass, the spilled image equal to
                                               the model's, the reload's LLRs
                                               equal to the spill's
iter_streams_m16            iter_stalls        15 shuffled jobs of N = 1 to 4 over
                                               M = 9 to 16 with APRIORI,
                                               STREAM_OUT or both, TVALID 45% and
                                               TREADY 40%: every job OK, every
                                               extrinsic beat equal to the
                                               model's, both streams stalled
==========================  =================  =====================================

iter_spill_rate posts the spill jobs of its case and measures their launches
as iter_throughput does, then compares every byte of each spilled context
with the model's image of the job. The context takes 6,144 bytes per tile
for N up to 4 and 13,824 for N above 4, with the y' records at 768 or 3,072
(interface specification, section 6.1), so the testbench, the case generator
and the model all take the layout from N. The sequence then measures the
reload pass, and a reload without streams whose spanning vector and clip
level equal those of its spill must give the spill's LLRs. iter_stalls posts
its case as one batch under the decoder's stalls and requires that the block
waited on the decoder on both streams. With ``+min_ports`` both sequences
refuse a case that holds a job with fewer ports.

iter_validity_flags extends iter_validity to the flags of this build. It
posts probe jobs one at a time and expects INVALID or OK from the rules of
the interface specification (section 5.2) with the limits MS_JOB_MAX_LAYERS
and MS_JOB_MAX_PORTS of ms_defs.vh, which the testbench also passes to the
model with ms_model_set_job_limits. The probes are N = 1 and 4 over M = 9
and 16 with each stream set, SPILL and a FENCE RELOAD of its context at M =
12 and 16, N = 5 to 8 over 16 ports, a SPILL at N = 6 and a FENCE RELOAD of
its context, APRIORI and STREAM_OUT alone at N = 5 and 8, PERMUTE at M = 9
and 16, PERMUTE at N = 5 and 8 over 8 ports and a stream job on ring 1 at M =
16. With the limits of this version (8 layers, 16 ports) the probes without
PERMUTE on ring 0 must complete OK and bit-exact, and PERMUTE above 4 layers
or 8 ports and stream flags off ring 0 stay INVALID. With lower limits the
probes beyond them are refused. A refused probe must read its descriptor,
write its record and move nothing on either stream, with apri_tready low
throughout. Every fourth probe is followed by a good stream job, and eight
jobs of both kinds then run back to back (section 2.25).

The M = 8 forms of the 16-port tests (the same cases with M set to 8, or to
3 to 7 for iter_streams_m16) were run on the RTL of the previous version, in
a copy outside the repository, before the 16-port units were in: the spill
and reload passes each launched 672 vectors at 4.000 cycles per vector with
no interval above 4 and 24,576 context bytes equal to the model's, and the
stalls run took 16,327 cycles with 4,911 cycles of a-priori stalls and 6,555
of extrinsic stalls. Each new check (the context image, the spill pairing,
the stalls on both streams, the status of a probe, the PERMUTE rule of the
port limit and the port count of the case) was run once with its expectation
reversed, and each then failed.

The iterative tests over 16 ports were timed on this version, compilation
included: iter_spill_rate_m16 took 33 seconds of CPU time, iter_streams_m16
37 and iter_validity_flags 71, and in the regress targets
iter_spill_rate_m16_long 53, iter_streams_m16_seed2 38 and iter_permute_wide
64. With the three model self-tests of section 4.5 the tests of make test
add about two and a half minutes of CPU time.

The 16-port tests were run on this version, whose descriptor check accepts
16 ports, and earlier on the 16-port units before they were merged, with the
port limit raised in a copy outside the repository. Every test of the
iterative build that was run passed. The figures are listed in the following
table.

==========================  ===================================================
Test                        Result at 16 ports
==========================  ===================================================
iter_spill_rate_m16         672 vectors in each pass, largest interval 4
                            cycles, 4.000 cycles per vector, 24,576 context
                            bytes equal to the model's, reload equal to the
                            spill, 9,749 cycles at 200 to 250 cycles of
                            random read latency, and the same rate at 200 to
                            400 cycles
iter_spill_rate_m16_long    4,032 vectors in each pass at 4.000 cycles per
                            vector, under 200-cycle and under random reads
iter_streams_m16            15 jobs, 13 with APRIORI and 13 with STREAM_OUT
                            over 9 to 16 ports, 4,200 extrinsic beats equal
                            to the model's, 5,182 and 6,276 cycles of stalls,
                            16,720 cycles
iter_streams_m16_seed2      Passed
iter_validity_flags         16 probes over 9 to 16 ports OK and bit-exact, 5
                            above 4 layers, 4 PERMUTE probes and 1 stream
                            probe on ring 1 INVALID, 74,498 cycles
iter_permute_wide           6 PERMUTE jobs among 12, 13,689 and 25,395 cycles
                            of stalls, 56,056 cycles
iter_random_1 to 3          Passed, with M drawn up to 16 (15 and 24 records
                            of more than 8 ports in iter_random_1 and 2)
iter_random, seeds 901 to   Passed, 12 to 24 records of more than 8 ports
906 and 911 to 915          each
iter_spill_reload           Passed on its own case
iter_reload_read_error,     Passed on their cases with every M raised by 8, to
iter_spill_write_error,     at most 16
iter_frames_killed,
iter_tlast_early,
iter_backpressure,
iter_reset,
iter_reset_alone,
iter_stream_counts,
iter_torn_abort
==========================  ===================================================

iter_permute_streams checks that every pass of a PERMUTE vector takes its
a-priori word from its own tile's frame, the last vector of a tile included,
and that a frame is freed once per tile. Its jobs run in the order of the
case: a PERMUTE job at N = 2, 16-QAM over 3 RBs with both streams, then
normal and PERMUTE jobs in turn, so that the mode changes in both directions
between jobs that own frames. The sequence also runs the stall stretches of
iter_random (section 2.14) and requires that the block waited on the decoder
on both streams. The a-priori word of a vector enters the metric of every
leaf of every pass, so a pass that read another frame's word, or a frame
freed one tile early, gives LLRs that differ from the model's.

iter_permute_valid covers the validity rules of the mode (interface
specification, sections 5.2 and 9.1). It posts five INVALID PERMUTE jobs one
at a time, each with APRIORI, STREAM_OUT or both, while the decoder already
offers the first frame of the job that follows. Each INVALID job must
complete INVALID with zero counts after one descriptor fetch of 2 beats and
one record beat, with apri_tready low throughout and no beat on either
stream. The good job after it must then complete OK and bit-exact with its
own frames. The good jobs are a SPILL job, a FENCE RELOAD job of its context,
and PERMUTE jobs at N = 1 to 3. Three INVALID PERMUTE jobs and three good
jobs are then posted back to back, with frames offered for the good jobs
only, and each must complete with its status.

iter_reset_alone checks what section 9.4 of the interface specification
states for a reset of the block alone. Each round posts a job with both
streams, waits until both streams are three or more beats into a frame and
holds rst_n low for 5 cycles, with skip_reset set in the decoder. The rest
of the a-priori frame is shorter than the frame of the job that takes it in
the first round, longer in the second and of the same length in the third.
For the third round the decoder offers a beat only while the beats taken
and offered leave that length, and the reset comes once it has stopped. The
round then requires that:

* the extrinsic frame at the reset holds some of its beats and no TLAST;
* in the first cycle after the release a read of ID starts and returns the
  ID, while the decoder offers the rest of its frame with TREADY high;
* apri_tready and extr_tvalid stay low for 2,000 cycles with no job;
* a STREAM_OUT job without APRIORI completes OK and bit-exact while
  apri_tready stays low;
* the next APRIORI job fails with FRAMING_ERROR and the log holds one
  framing error, or in the third round the job completes OK with the log
  empty, and the block takes exactly the rest and the job's later frames;
* a clean job with both streams then completes OK and bit-exact.

The model reads the beats that the block took, so the record and the
extrinsic beats of the job that took the rest are compared with it as in
any other test. With seed 133 the first reset left 164 of 168 a-priori beats
against a next frame of 504 and cut the extrinsic frame after 162 beats, the
second left 308 of 672 against 42 and cut it after 4, and the third left 168
of 252 against 168 and cut it after 3.

Outside the suite, iter_spill_reload, iter_decoder_stalls, iter_tlast_early,
iter_frames_killed, iter_stream_ring, iter_reload_read_error,
iter_backpressure and iter_reset each passed once more on seeds 221 to 234.
Every check of these tests was also run once with its expectation reversed,
and each then failed.

The checks added later were shown to fail in the same way, in a copy of the
testbench outside the repository with the error limit raised, in one run of
iter_frames_killed, iter_stream_counts_framing and iter_reset_alone. They
are the three checks of the counts of a failed STREAM_OUT job (the vectors
with their own LLRs come first, the record fits them, and no such job is
left unchecked at the end) and the twelve checks of iter_reset_alone. Each
of the 15 reversed checks reported failures, for every failed STREAM_OUT job
and in every round.

The checks of the layer-permutation mode were shown to fail in the same way,
in one run of iter_permute_streams, iter_permute_valid, iter_random_2 and
iter_random_3. They are the twelve checks of the two sequences (the case
holds the jobs it needs, every PERMUTE job OK with all its vectors and
MISSING zero, the count of such jobs, both streams stalled, and for each
INVALID job its status, its counts, its bursts and the idle streams, then
the status of the job after it and of the jobs posted back to back), the
MISSING check on PERMUTE stream jobs, and the record of a framing error on
an aborted ring, which was compared with the model's FRAMING_ERROR record in
place of the ABORTED one. Each of the 14 reversed checks reported failures,
on every job it applies to.

With seed 138 iter_permute_streams ran 13 PERMUTE jobs among 17 in 77,927
cycles, with 22,215 cycles in which the block waited for an a-priori beat
and 30,433 in which an extrinsic beat waited for TREADY. With seed 139
iter_permute_valid ran in 35,464 cycles. Both passed, every LLR and
extrinsic beat equal to the model's.

2.13 Killed APRIORI Jobs and EXOKAY
-----------------------------------

iter_torn_abort and iter_torn_read_error check the rule of section 8.1 of the
interface specification that an LLR run is written whole or not at all and
counted as written, for APRIORI jobs without STREAM_OUT whose a-priori stream
runs dry inside a run. Each try plans the job's frames but hands the decoder
model only the beats up to a chosen vector, so the block asks for a-priori
beats (apri_tready high) and gets none. The job's LLR area is filled with a
pattern before it is posted, which the memory does not count as written. Once
the runs before the stopped run are in memory, the job is killed after a
delay swept from 0 to 400 cycles, by an abort of ring 0 or by opening a read
gate on a y beat of tile 1 that returns SLVERR or DECERR. The rest of the
frames is offered 200 cycles later, because a killed job still takes its
frames (section 9.1). The jobs cover every N and modulation, M from 1 to 8
and 1 or 2 RBs, so runs hold 24 to 384 bytes. Each try requires that:

* the record reads ABORTED or READ_ERROR, and ABORT_DONE[0] follows an abort;
* every run is either written whole and equal to the model, or untouched and
  still holding the pattern;
* VECTORS, CLIPPED and MISSING equal the model's counts summed over the whole
  runs;
* a clean APRIORI job posted next completes OK and bit-exact.

A kill counts as starved when the block asked for a beat and got none both at
the kill and 8 cycles later. It counts as inside a run when, in addition, the
runs before the stopped run were written, none of the stopped run was, and at
least one of its vectors had received its a-priori LLRs. Every kill must be
starved and at least half must be inside a run. The results are listed in the
following table, where Torn counts the tries that left a run written in part.

=====================  ====  =====  =======  ======  ====  ======
Test                   Seed  Tries  Starved  Inside  Torn  Cycles
=====================  ====  =====  =======  ======  ====  ======
iter_torn_abort        136   10     10       9       9     45,374
iter_torn_read_error   137   6      6        4       3     26,394
=====================  ====  =====  =======  ======  ====  ======

In every torn run the block wrote exactly the vectors of the stopped run
whose a-priori LLRs had arrived, each equal to the model, and counted them
in VECTORS. Tries that stopped on a run boundary wrote no part of a run. Both
tests are known issues.

top_exokay answers chosen beats with EXOKAY (section 1.2). The block makes no
exclusive access, so EXOKAY can only come from a faulty interconnect, and
because section 7 of the interface specification counts only SLVERR and
DECERR as errors, the test holds EXOKAY to mean OKAY: the data is used or
written, nothing is logged, no job is killed and no ring halts. One kind at a
time, it marks beat 1 and then beat 0 of a descriptor fetch, an H, a y and a
noise beat of a 2-RB job, the first and the last LLR write burst of a job,
and a completion record with IRQ set. After each kind the ring must read
enabled and not halted, HALTED must be clear and every job must have
completed within 12,000 cycles. A ring that halted anyway is enabled again
with the marks removed, so the later kinds are still tried. At the end
every mark must have been answered with EXOKAY, every job must be OK and
bit-exact, and the error log must be empty. With seed 45 the tile reads and
LLR writes were taken as OKAY. Either beat of a descriptor fetch halted
ring 0 with a descriptor fetch error of response 1 in the log, and the
completion record halted ring 1 with a completion write error, held DONE on
the record and raised no DONE[1]. The test is a known issue.

Each of the 14 checks of the three sequences was shown to fail with its
expectation reversed, in a copy of the testbench outside the repository
with the error limit raised, in one run of the three tests. The checks that
fail on the design as it stands (whole or untouched runs, the counts, and
the ring state after EXOKAY) also failed reversed, on the tries and kinds
where the design meets the rule.

2.14 Mixed Random Test of the Iterative Build
---------------------------------------------

iter_random draws a whole test from its seed. The sequence writes a case
definition into the run folder and runs the case generator on it, so the
data, the LLRs and the records still come from the generator and the model.
The same seed seeds the simulator, which draws the latencies of the memory
model and the handshakes of the decoder model. The draw is listed in the
following table.

==============  ==============================================================
Item            Draw
==============  ==============================================================
Rings           All four, 2 to 16 entries, weight 0 to 4, and a new weight on
                one ring before 40% of the rounds
Rounds          5 to 7 rounds of 5 to 9 jobs, each round posted as one batch
                and waited for
Job             Ring 0 for 40% of the jobs and each other ring for 20%, N 1
                to 4, M from N to MS_JOB_MAX_PORTS (8 in this version, 16
                once the port limit is raised), every modulation, 1 to 3
                RBs, a random,
                full or all-ones spanning vector, random SNR and channel
                model, FENCE on 10%. Once MS_JOB_MAX_LAYERS is above 4, N
                from 5 to that limit on 25% of the jobs, with 1 or 2 RBs
Stream flags    APRIORI, STREAM_OUT or both on 70% of the valid jobs of ring 0
SPILL           25% of the remaining jobs, each into a context of its own
RELOAD          30% of the jobs while an intact context exists, with FENCE,
                on the ring and in the round of its spill or later on any ring
PERMUTE         30% of the valid jobs of up to 4 layers without SPILL or
                RELOAD, M redrawn
                from N to 8 when it is above 8, with the root
                levels at span 1 and random, full or all-ones spans on the
                lower levels, up to 64 leaves with the root candidates
INVALID         8% of the jobs, one of 19 broken fields (five of them rules of
                PERMUTE) or stream flags on rings 1 to 3, with stream flags
                also on 30% of the broken descriptors, aborted rings included
Fault           30% of the valid jobs and every APRIORI job of an aborted
                ring, one that the job allows: SLVERR or DECERR on y, noise,
                an R or a y' record, an LLR burst or a spill burst, or an
                a-priori frame with TLAST early, on its first beat or
                missing (twice as likely on an aborted ring), and on a
                quarter of them a second fault that cannot reach the slot
                first
Abort           One ring in 40% of the rounds, ring 0 twice as often as each
                other ring, once a random number of its jobs have completed
                and up to 1,500 cycles later
Record error    SLVERR or DECERR on the completion record of one job of
                another ring in 40% of the rounds
Memory          New in every round: a largest read latency of 8 to 300
                cycles and a smallest one up to half of it, AR, AW, W and B
                ready in 40 to 100% of cycles, R in 50 to 100%, write
                responses delayed by up to 150 cycles, beats interleaved in
                75% of the rounds
Decoder         TVALID and TREADY in 30 to 100% of cycles, and every 300 to
                5,000 cycles a stretch of 100 to 3,000 cycles with TREADY low,
                no a-priori beat offered, or both
==============  ==============================================================

Where two faults meet in one job, the first gives the status (interface
specification, section 8.3), so the second fault is drawn only where the
first is sure to come first. After a read error on tile j no run of tile j
or a later tile is written, so an LLR or spill write error there never
fires. The frame of tile j + 2 is taken only after tile j has ended
(muleshoe-lsd Microarchitecture, section 3.9), so a framing fault on tile
j + 2 or later comes after the read error. It is still logged, because a
killed job takes its frames. After a framing error on tile j no later tile
of an APRIORI job is written, so an LLR write error there never fires either.
A framing fault on a ring that is aborted gives FRAMING_ERROR or ABORTED,
whichever reaches the slot first, and is logged in both cases. An INVALID
job with stream flags gives INVALID, or ABORTED on an aborted ring, and owns
no frame in either case (interface specification, sections 5.2 and 9.1), so
no frame is planned for it and a frame taken for it would shift every later
frame. Three more rules keep the draw within what software may do. A
context whose spill met a fault or an abort is never reloaded,
because it may be part written. Every context byte that such a spill did
write must still equal the model's. A read error on a context is drawn only
for the first reload of that context, and the context is not reloaded again,
because the memory model marks the beat from the start of the test. DONE
stays on a lost record until the ring writes its next record (interface
specification, section 8.1), so a ring that still waits on one does not lose
the record of its first job in the next round, because two lost records in
a row would fill a ring of two entries for good.

The scoreboards compare every record, LLR byte, extrinsic beat and spilled
context byte with the model (sections 1.4 and 2.12). After each round the
test also holds every job to its draw, independently of the model:

* its status is the one its first fault gives (OK, INVALID, READ_ERROR,
  WRITE_ERROR or FRAMING_ERROR), or ABORTED if its ring was aborted after it
  was fetched;
* its descriptor has PERMUTE exactly when the draw gave it;
* INVALID gives zero counts, VECTORS is at most the vectors of the job and,
  for LLRs in memory, a whole number of LLR runs, and CLIPPED and MISSING are
  at most the LLRs of those vectors;
* an OK job has 168 vectors per RB, MISSING equal to all its LLRs with one
  leaf, and MISSING zero when the list holds every point;
* an abort sets ABORT_DONE, leaves the ring neither enabled, aborting nor
  busy, completes every job fetched before it and no job after ABORT_DONE,
  and the ring then runs its remaining jobs;
* a record error hits the drawn job, halts its ring (HALTED and not
  enabled), is logged once with its slot, response and address, and the
  ring runs again once it is enabled.

The draw must also agree with the descriptor rules. At the end the frame
counts and the closing checks of section 2 apply, with the framing and
record errors added to the expected errors of the log.

Seed 142 (iter_random_2) found a fault of the design. Its job 31 reloads a
context with APRIORI alone, and the a-priori frame of its last tile misses
TLAST. The job completed FRAMING_ERROR as it must, but the run of symbol 13
of that tile was written for subcarriers 0 to 10 only and the record counted
503 vectors, where the interface specification (section 8.1) has every LLR
run written whole or not at all and counted as written (492 vectors by the
model). Directed jobs with the same frame and a steady decoder passed, so
the loss depended on stream timing. ms_pack now holds each LLR run until it
has ended, and the seed passes.

Errors of different jobs can meet before the driver reads the log, which
then keeps only the first of them with a count above one. The test
therefore sets error_log_merged in the top. The closing check then takes an
injected read or write error that is not the first of a log entry as
hidden, and the hidden errors must not outnumber the errors counted behind
others. A record error must likewise be the first of an entry of its round,
or an entry of the round must count more than one error.

The driver clears the log by the count it read (section 1.3), so an error
that the log counts between the read and the clear stays logged, and the
total count of the log must equal the expected count. A clear that names
no count would lose such an error, and the bound below is kept for that
case. The test times every error response and bad a-priori beat at the
ports, and the reads and clears of the log on the APB port. An error of
the job that made software read the log lies within 64 cycles before that
read, so of the errors from 64 cycles before a read up to its clear, all
but one may be missing from the log. The total count of the log must lie
between the expected count less those errors and the expected count, and
a hidden injected error may also be one of them. A lost entry of a record
error would leave DONE waiting on the record, so once the ring has halted
the sequence has the driver retire the record, as the error log would have
made it do. Runs of the extended draw showed both: a framing error that
reached the log one cycle after a completion write error had started a read
of the log, and a completion write error that landed between the read and
the clear and left its ring's DONE waiting.

Seeds 141 and 142 run in the suite (iter_random_1 and iter_random_2), and
seed 143 (iter_random_3) runs in make regress (section 2.20). With PERMUTE
in the draw a seed runs 95,877 to 120,674 cycles and took 45 to 55 seconds
under the simulator, with three simulations sharing the machine. That is
about as many cycles as iter_decoder_stalls, which takes over two minutes
under Verilator, so the test is not run there in CI. ``make regress-iter
SEEDS="..."`` runs it on more seeds (1 to 10 by default), each in its own
run folder iter_random_seed_<seed>, prints the number of jobs and the result
of every seed, and fails if one fails.

The draw of release 1.0, without PERMUTE, second faults and the framing and
INVALID stream jobs of aborted rings, passed ``make regress-iter SEEDS="1 2
... 30"`` on the RTL of that release. Its jobs are counted in the following
table, in which a plain job is a valid job without SPILL, RELOAD or PERMUTE,
and faults, aborts and record errors are counted as drawn.

=======================  ======  =============================================
Item                     Count   Note
=======================  ======  =============================================
Seeds                    30      1 to 30, 31 to 55 jobs and 51,433 to 112,275
                                 cycles each
Rounds                   181
Jobs                     1,273   705 plain, 198 SPILL, 273 RELOAD, 97 INVALID
Stream flags             318     90 APRIORI, 111 STREAM_OUT, 117 both
FENCE                    371
Read errors              201
Write errors             78
Framing errors           32
Aborts                   69
Record errors            59
Statuses                 1,273   806 OK, 95 INVALID, 73 ABORTED, 192
                                 READ_ERROR, 75 WRITE_ERROR, 32 FRAMING_ERROR
=======================  ======  =============================================

The present draw passed ``make regress-iter`` with seeds 1 to 10 on the RTL
of the layer-permutation mode, and again with seeds 1 to 12 (537 jobs) on
the RTL of release 1.1. Its jobs are counted in the following table,
in the same way. Framing errors count jobs with a framing fault, first or
second, and the status counts read errors and write errors by the first
fault.

=======================  ======  =============================================
Item                     Count   Note
=======================  ======  =============================================
Seeds                    10      1 to 10, 37 to 52 jobs and 84,149 to 104,344
                                 cycles each
Rounds                   63
Jobs                     448     156 plain, 80 PERMUTE, 100 SPILL, 72 RELOAD,
                                 40 INVALID (15 by a rule of PERMUTE, 10 with
                                 stream flags)
Stream flags             103     35 APRIORI, 37 STREAM_OUT, 31 both
FENCE                    111
Read errors              81
Write errors             43
Framing errors           16      9 drawn on an aborted ring, one of which
                                 completed ABORTED
Second faults            12
Aborts                   26
Record errors            25
Statuses                 448     253 OK, 40 INVALID, 23 ABORTED, 76
                                 READ_ERROR, 41 WRITE_ERROR, 15 FRAMING_ERROR
Errors cleared unseen    1       Seed 6 logged 15 of its 16 errors, within
                                 the allowance above
=======================  ======  =============================================

The test added 19 checks, 17 in its sequence, one in the iterative
scoreboard (the record of a stream job killed by a write error) and the
check of hidden errors in the top. Each was shown to fail with its
expectation reversed, in a copy of the testbench outside the repository with
the error limit raised, on seeds 141 to 143, 6, 9, 64 and 69. The checks of
the sequence and the top were negated, so that for example the status check
failed on the drawn status, and the scoreboard expected READ_ERROR in place
of WRITE_ERROR. Every reversed check reported failures.

The extended draw added six checks: PERMUTE in the descriptor as drawn, the
status given by the first of two faults, the count of the error log within
the errors that may have been cleared unseen, hidden errors within the same
allowance, the ERROR interrupt of that check, and a record error logged or
cleared unseen. Each was shown to fail with its expectation reversed in the
same way, on seeds 142 and 143, where the status check took the second
fault's status. Every reversed check reported failures.

2.15 Layer-Permutation Mode, Uplink Build
-----------------------------------------

The PERMUTE tests of the uplink build are listed in section 2. The
scoreboard holds every PERMUTE job to the model bit for bit and to MISSING
zero (section 1.4), and the launch monitor holds every vector to its passes
(section 1.6). The sweeps run one-RB jobs with M from N to 8 and every
modulation. At N = 2 to 4 each combination takes four lower spanning
vectors: all ones, the largest product within the leaf limit (16, 12, 7
and 3 for QPSK to 256-QAM, which gives 48, 60, 63 and 51 leaves per pass)
and two random ones. At N = 1 the lower levels are empty, so each
combination runs twice with other data.

top_permute_mix runs 36 shuffled jobs of both modes on one ring of eight
entries, two of them INVALID. Jobs start in posting order and take the slots
in rotation, so the sequence derives from the descriptors every tile that
must pass ms_sqrd and ms_rot, in order, with its tag, RB, PERMUTE and EMPTY
bits, and checks the parts that ms_sqrd hands over and the launches of
ms_rot tile by tile. A PERMUTE tile must fill N parts, the last one marked
PART_LAST, and launch 168 N passes. A normal tile fills one part and
launches 168 vectors, and the EMPTY tile of an INVALID job fills one part
and sends one marker. The case must fill the nine parts at least three
times over.

top_permute_kill kills a job after ms_sqrd has taken the channel half of its
next tile and fixed that tile's part count, while the tile before is searched.
The job has PERMUTE, N = 4 and 4 RBs. The y burst of tile 2 that the case
fails with SLVERR is gated until ms_sqrd has handed over the first part of
tile 2 and ms_rot has launched tile 1, and the abort is written at the same
point of a second job. A kill hits when it reaches the port (the error beat,
or the CTRL write) after both events and before the first launch or marker of
tile 2. Each kill must hit, tile 2 must still fill all four parts, every later
tile of the job must fill one or four parts or none, and the PERMUTE N = 4 job
and the normal job that follow each kill must be bit-exact. ``+kill_tile``
moves the window to other tiles.

The rate sequence counts the launches with rot_vec_pass_last from the first
launch of the second tile, because the first tile waits for its 12 N
decompositions. No interval between two of them may exceed 4 N cycles,
every vector must take N passes, each pass 4 cycles after the one before,
and the mean must be 4 N cycles within 0.0005. top_permute_switch runs a
24-RB normal job and then a 4-RB PERMUTE N = 4 job with 200-cycle reads.
It prints the idle cycles of the search at the switch, the cycles between
the last launch of the normal job and the first launch of the PERMUTE job
less 4, and how many parts of the first PERMUTE tile were full at that last
launch. The figure has no bound.

A PERMUTE tile frees its vector half only after 168 N vector slots, so the
reads of two tiles seldom overlap, and PERMUTE jobs of the 8-RB shape of
top_abort had at most 27 reads in flight. The jobs of top_permute_abort
therefore have one RB each and a page-multiple pitch that splits every y run
at a page boundary, which reaches 32 reads at the start of the first job.

The results of the last run are given in the following table.

=========================  ================================================
Test                       Result
=========================  ================================================
top_permute_n1 to n4       64, 112, 96 and 80 jobs, every LLR bit-exact and
                           MISSING zero in every record
top_permute_mix            56 tiles, 101 parts (11.2 rotations of the nine
                           parts), every tile as derived
top_permute_kill           Read error returned 9 cycles after the first
                           part of tile 2, abort written 3 cycles after
                           it, tile 1 searched and tile 2 not launched in
                           both, tile 2 filled four parts in both
top_permute_abort          32 reads in flight at the abort
top_permute_rate_n4        7,896 vectors after the first tile, largest
                           interval 16 cycles, 16.000 cycles per vector
top_permute_rate_n2        7,896 vectors, largest interval 8 cycles,
                           8.000 cycles per vector
top_permute_switch         0 idle cycles, all four parts of the first
                           PERMUTE tile full at the last normal launch
=========================  ================================================

The checks added for the mode are the MISSING checks of the scoreboard,
the PERMUTE rules of the descriptor check, the pass and part checks of
the launch monitor, the reach of the two reset points and every check of
the permute sequences, 27 in all. Each was shown to fail with its
expectation reversed, in a copy of the testbench with the error limit
raised, on top_permute_mix, top_permute_rate_n2, top_permute_switch,
top_permute_kill, top_permute_invalid and top_permute_reset_points. The
check of the tiles in top_permute_mix passed with the descriptor rules
also reversed, because the expected tiles then change with them, and it
failed in a second run with it reversed alone.

2.16 Job Queue Unit Test
------------------------

The unit tests jobq_uplink and jobq_iterative (dv/unit/tb_ms_jobq.sv, seeds 1
and 2) run ms_regs and ms_jobq together with the bound checkers of both units
against a behavioral ms_dma. The testbench drives APB, serves descriptor
fetches from a sparse memory, takes tiles and completion records, and
injects read, write, framing, descriptor fetch and record errors. Its
expected values come from its own reference of the descriptor validity rules
and of the error log. jobq_uplink also runs under Verilator. The phases in
order are the registers and their access rules, an access across the reset
release, weighted round robin, 160 random jobs on four rings with errors, the
PERMUTE validity rules, the descriptor fields (N of 5 to 15 at M = N and
M = 16, PERMUTE above 4 layers at M = 8 and 16, and spans of levels 8 to 15
in words 14 and 15), a fetch error, completion
write errors, an abort, same-cycle races, the error log clear, an aborted
stream job (iterative build only) and a reset in mid-traffic. Every phase
ends by reading the error log and IRQ_STATUS and clearing the log with the
COUNT it read.

The descriptor fields of this release are checked by the cases in the
following table, posted to ring 0. For each case the reference must give
the listed status, and the job must complete with it.

=================================================  ====  =======
Case                                               Jobs  Status
=================================================  ====  =======
N = 8 to 15 (bit 3 set), M = 8                     8     INVALID
N = 1, M = 16 to 31 (bit 10 set)                   16    INVALID
N = 4, M = 20 to 24 (bit 10 set, bits 7:4 good)    5     INVALID
M below N with bit 10 clear, N = 2 to 4            9     INVALID
Release 1.1 descriptors with every reserved bit    6     OK
zero, two of them N = 4, M = 8 at 256-QAM, one
of those PERMUTE
Words 14 and 15 all ones or random, N = 1 to 4     6     OK
and two random jobs, one of them PERMUTE
=================================================  ====  =======

The random INVALID descriptors also draw N from 5 to 15 and set bit 10, and
every random descriptor has words 14 and 15 random.

The error log clear is checked on two valid jobs held in their slots, on
rings 0 and 1, while errors are driven straight into ms_regs. E1, E2 and so on
are distinct errors that alternate slot, ring, code and response. After each
step ERR_INFO, ERR_ADDR_LO and ERR_ADDR_HI must hold the outcome in the
following table, and the reference of the clear rule must give the same. A
clear n is a write of ERR_CLEAR with bit 0 set and n in bits 31:16, and a
read is where software takes its COUNT.

=========================  =======================================  =============
Case                       Sequence                                 Log after it
=========================  =======================================  =============
No error after the read    E1, read (COUNT 1), clear 1              Empty
One error after the read   E1, read, E2, clear 1                    E2, COUNT 1
Several errors after the   E1, E2, read (COUNT 2), E3 to E5,        E5, COUNT 3
read                       clear 2
                           E6, clear 3                              E6, COUNT 1
Error in the cycle of an   E1, read, clear 1 with E2 in its cycle   E2, COUNT 1
emptying clear             clear 0 with E3 in its cycle             E3, COUNT 1
Error in the cycle of a    E1, read, E2, clear 1 with E3 in its     E2, COUNT 2
clear that keeps errors    cycle
                           clear 1                                  E3, COUNT 1
Named count 0              Three errors, clear 0                    Empty
Named count above COUNT    Two errors, clear 5                      Empty
Bit 0 clear                E1, write of 0x00010000                  E1, COUNT 1
Saturated COUNT            E1, E2 in 65,535 cycles, E3, read        E3, COUNT
                           (E1, COUNT 65535), clear 1 with E4 in    65535
                           its cycle
                           clear 100                                E4, COUNT
                                                                    65435
                           E5 in 150 cycles, E6, read (E4, COUNT    E7, COUNT
                           65535), E7, clear 1 with E8 in its       65535
                           cycle, and in the iterative build a
                           framing error as well
                           clear 1                                  E8, COUNT
                                                                    65534
                           E9, clear 65535                          Empty
=========================  =======================================  =============

The framing error in the clear cycle takes COUNT past 65535, where it must
saturate, and E8 must be the one kept as the most recent error because read
and write errors come first in the order of the log.

The bound checker of ms_regs holds COUNT to its reference in every cycle
(a_err_count_step), the most recent error to the error of the last cycle
that had one (a_err_recent), and the logged error and COUNT after every
clear that keeps errors (a_err_clear_part) and every clear that empties the
log (a_err_clear_all). It also asserts that a most recent error exists while
COUNT is above zero (a_err_recent_kept). The bound checker of ms_jobq asserts
that a job starts OK only with N from 1 to 4, bit 10 clear and M from N to 8
(a_start_shape), and never OK without them (a_start_shape_invalid).

Every new check was shown to fail with its expectation reversed, in scratch
copies. One run of each test failed the 100 checks of the field cases (the
reference and the status of each) and the 104 checks of the clear cases, and
nothing else. A run of jobq_uplink failed each of the seven assertions above.
Against the previous ms_regs and ms_jobq_check, which ignore bit 10 and empty
the log on every clear, jobq_uplink failed on the 13 descriptors with bit 10
set and bits 7:4 good and on every clear that keeps errors. With the
saturation of a clear that keeps errors removed from ms_regs, jobq_iterative
failed and jobq_uplink passed, because only the iterative build drives two
errors into one clear cycle.

2.17 Tile Stores
----------------

tile_random and tile_long (dv/unit/tb_ms_tile.sv) drive all three stores of
ms_tile from random fillers and drainers and check every handshake output,
drain record and read word against the testbench's own model of the
ownership rules of muleshoe-lsd Microarchitecture, sections 3.5 and 4.
They run in phases of balanced, slow-drainer and slow-filler traffic, a reset
with every store busy followed by full-rate traffic from the first cycle, a
random phase, and a closing drain that must leave every store empty.

The vector filler packs each tile's 14 runs of 12 M words one after another,
mostly at M = 16, where run t fills rows 24 t to 24 t + 23 and the tile the
whole 2,688-word half. It writes beats of up to eight consecutive words at any
word alignment into the runs in random order, each word in bank (offset mod
8), and hands a run over once its writes are done, in the cycle of its last
write or later, often several runs in one cycle. It gives the record before
its first write, with its first run, or at a random cycle between. As soon as
the next half is free it starts the next tile there, so it often holds two
halves. Each cycle carries one write, into either half, and the runs of one
half, named on dma_vec_run_half, so the runs of the older half are handed over
in any order after the record and the first writes of the newer one. Some
tiles are EMPTY and hand their runs over without writes, and some are killed
after a random number of writes. A run of a killed tile may still take one
beat, as a read in flight would give it, and the remaining runs follow after
up to 40 cycles. Its drainer may end the drain at any time, so the half is
drained while the filler still holds runs, and a late beat can land in a
drained half while the next half fills. The vector drainer reads eight words
of a vector at a time, only from runs shown on tile_vec_run_full, and ends a
tile that was not killed only after all 14 runs are shown. The model moves its
fill pointer at each record and counts the runs of a pulse in the half it
names. It expects tile_vec_fill_ready only while the half at the fill pointer
is free, which is once it is drained and all its runs are handed over,
tile_vec_drain_valid and tile_vec_drain_info for the oldest record not
drained, and tile_vec_run_full as the runs handed over in that half. The
channel store is checked as two halves in rotation.

The decomposition filler plays ms_sqrd. It counts the parts it holds as
those taken less tile_dec_freed and plans tiles of one part, wide tiles of
two and four parts, PERMUTE tiles of one to four parts and tiles killed when
taken. It takes a normal tile's parts in one take as soon as enough parts are
free, and a PERMUTE tile's parts one at a time, runs up to three tiles ahead,
writes any part it holds and hands the parts over in order. A kill can reach
a tile between its parts. The drainer reads the tile it holds with two Q^H
lanes and four R lanes side by side from any part offset within the tile,
often across part 11, and the testbench checks every lane's read data
against its own copy of the store in every cycle until that lane is read
again, because the lane holds its word between reads. The model expects
tile_dec_fill_ready while a taken part is not yet handed over,
tile_dec_drain_valid, tile_dec_drain_info and tile_dec_drain_part for the
oldest whole tile, and tile_dec_freed as its part count.

Each test fails if one of the cases of the following table never occurred.
The counts are those of the two seeds in dv/tests.mk.

====================================================  ===========  =========
Case                                                  tile_random  tile_long
====================================================  ===========  =========
Vector tiles drained                                  404          1,287
EMPTY vector tiles                                    24           57
Vector tiles killed during their fill                 45           143
Vector tiles drained before their last run            24           67
Cycles with a vector half drained and still held      518          1,584
Cycles with several runs handed over                  548          1,851
Records before the first write                        128          427
Records with the first run                            130          430
Cycles with a write and a read of one vector half     1,074        3,576
Cycles with two vector halves held by the filler      15,058       50,958
Older half's runs after the next record and write     1,929        6,311
Runs of a drained half while the next half fills      94           235
Beats written into a drained half                     59           229
Decomposition tiles of 1, 2, 3 and 4 parts drained    297, 184,    1,028, 575,
                                                      36, 178      96, 593
Takes of 1, 2 and 4 parts                             588, 153,    1,979, 463,
                                                      150          486
Takes while earlier parts were open                   714          2,357
PERMUTE tiles                                         128          448
Tiles killed when taken                               64           213
Tiles with a kill between parts                       74           230
Reads of two Q^H lanes side by side                   1,740        5,755
Reads of four R lanes side by side                    286          955
Read lanes across part 11                             1,098        4,138
Parts held at most                                    12           12
====================================================  ===========  =========

Every new check of the stores, in the testbench and in the bound checker, was
shown to fail with its expectation reversed in a scratch copy, each on
tile_random. This was repeated for every vector check that changed when the
filler began to hold two halves, each new count of the table above and the
model's check that a run comes only after the record of its half. Faults
planted in the RTL failed the test as well: a vector read dropped when the
filler writes the same half in that cycle, which the RAM ports of one-port
RAMs would cause, failed the read data check, a half freed at its drain with
runs outstanding failed tile_vec_fill_ready in the testbench and a_fill_ready
and a_free_released in the checker, R lanes mapped to the wrong parts failed
the R lane check, and Q^H lanes loaded together on a read of either failed the
Q^H lane check. A run pulse counted in the half at the fill pointer instead of
the half it names, and run bits kept when a half becomes free, each failed
tile_vec_run_full in the testbench and a_run_full, a_filler_runs,
a_drainer_runs and a_read_run_owned in the checker.

2.18 Descriptor Fields, Error Log Clear and Run-by-Run Fill
-----------------------------------------------------------

The case generator writes N in word 1 bits 3:0, M in bits 7:4 with its
fifth bit in bit 10, and SPAN[8] to SPAN[15] in words 14 and 15. The
testbench reads the fields back in the same way, and its descriptor check
names the first rule of the interface specification (section 5.2) that a
descriptor breaks. The scoreboard holds the model's status to that check on
every record.

top_validity posts each refused descriptor alone and then a good job alone.
The refused job must complete INVALID with zero counts, and the memory must
see two read beats (its descriptor) and one write beat (its record) while it
runs. The good job must complete OK and be bit-exact. The descriptors of the
case are listed in the following table, and each case is a bin of a
covergroup that must be hit. The cases marked "any" are refused at every
limit that the descriptor format allows (8 layers, 16 ports). The cases
marked "build" are judged by the limits of the build, MS_JOB_MAX_LAYERS and
MS_JOB_MAX_PORTS. With 4 layers and 8 ports every one of them is refused and
followed by a good job. With 16 ports the jobs of N up to 4 run alone and
must complete OK and be bit-exact. The good jobs left over then run alone.
The log names the limits and counts the jobs of the "build" cases that were
accepted and refused.

==========================  ============================================  =====
Case                        Descriptors                                   Rule
==========================  ============================================  =====
N 9 to 15                   N from 9 to 15 with M of 4 (bit 3 of N set)   any
M 17 to 31                  M from 17 to 31 with N of 1 or 4 (bit 10      any
                            set)
M above 16, bits 7:4 below  N of 4 with M of 17, 18 and 19, below N when  any
N                           bit 10 is ignored
M below N                   N of 2, 3 and 4 with M one less               any
PERMUTE, M above 8          M of 9, 12, 16 and 31, spans valid for the    any
                            mode
N 5 to 8                    N of 5, 6 and 7 over 8 ports, N of 8 over 16  build
M 16                        Bit 10 set and bits 7:4 zero, below N when    build
                            bit 10 is ignored, N of 1 to 4
M 9 to 15                   Each M from 9 to 15 once, N of 1 to 4,        build
                            every modulation
==========================  ============================================  =====

The jobs of the "build" cases are generated with their own N and M, so that
an accepted one reads a memory image of its own shape. The good jobs cover
every N with M of 4, 5, 7 and 8 and every modulation. Sixteen of them set
SPAN[8] to SPAN[15] to random nonzero bytes, which must be ignored, and
eight are PERMUTE jobs. Sixteen more jobs are encoded as release 1.1
software encoded them, with word 1 bits 3 and 10 and words 14 and 15 zero,
and run alone, among them M of 8 with 256-QAM, whose MOD field would read
as a third bit of M if M had grown in place. Thirteen jobs of every kind
then run back to back, and each must complete with the status that the
descriptor check gives. Two of them have M of 16 and 13. In two others the
generator sets M bit 4 or N bit 3 after encoding a good job, which makes it
INVALID. iter_validity runs the same case on the iterative build.

top_log_clear drives the log as software does, with IRQ_ENABLE holding ERROR
alone and each error timed by a read gate on its y beat. After each error the
sequence waits for irq, clears ERROR and computes the expected log from its
own model of the clear rule of section 4.6, which keeps the logged error,
the most recent one and COUNT. Every read of ERR_INFO, ERR_ADDR_LO and
ERR_ADDR_HI must equal the model. The steps are listed in the following
table.

=======================================  ======================================
Step                                     Expected log after the clear
=======================================  ======================================
One error, clear with the COUNT read     Emptied
One error read, a newer one, clear       The newer error, COUNT 1
naming 1
One error read, two newer ones, clear    The most recent error, COUNT 2
naming 1
Two errors read, a newer one, clear      The newer error, COUNT 1, then
naming 2, then a clear naming 5          emptied
Two errors, clear naming 0               Emptied
One error read, a newer one released     The newer error, COUNT 1, whatever
from 3 cycles after the clear to 3       the order
cycles before it
=======================================  ======================================

In the last step the error and the clear are placed by the cycle in which
ERROR was set, less the irq lag measured on a W1C of ERROR, as in section
2.8. Each try aims at the next offset from the distance measured on the
try before, and up to three more tries are added for an order still
missing. The newer error must land before, in and after the clear cycle at
least once, and the clears must have been emptied by 0, emptied and partial
at least once. The good jobs of the case then run with the driver clearing
by count.

top_reverse_fill groups the y runs of every tile of every job (section 1.2)
and has the memory return them in reverse run order, so symbol 0 of a tile
lands last. The jobs have 1 to 4 RBs, M even or one RB, and aligned
placement, so runs share no beat, and they run back to back on two rings,
one of them PERMUTE. Every job must be bit-exact, the watchdog and the job
wait must not expire, and at least one tile must have had every run asked
for and returned from symbol 13 down. iter_reverse_fill runs the same case
on the iterative build.

Tiles reach ms_rot in the order in which they got their first y read, so
the k-th tile record that ms_rot launches belongs to the k-th group of the
memory, and its tile field must name the group's tile. In both fill tests
every pass of every vector of symbol t must be launched after the last
beat of run t went out. The reverse fill must launch every tile of the
case. There symbol 0 lands last, so the check can only catch a launch of
symbol 0 before its run, and it has its full reach in top_late_run_error,
where the runs land in about their order.

top_late_run_error fails one y run of a late symbol (13 of tile 0, 11 of
tile 1 and 12 of tile 2 in three jobs) with SLVERR. The sequence gates the
error beat and waits until ms_rot has launched the earlier tiles of the job
and 24 vectors of the failing tile, so at least two of its symbols are in
the search while the run is held. The held burst must not have returned by
then. The memory notes the runs of every tile without holding them, so the
launches are checked against the runs as above. The gate is then removed,
the job must complete READ_ERROR with the burst address of its run, its
written runs must be whole and counted (section 1.4), and the good job
posted after it must be bit-exact.

The results of the last run are given in the following table. The
validity tests were run with the model's decode of the new fields.

==================  ==========================================================
Test                Result
==================  ==========================================================
top_validity        9 jobs with N of 9 to 15, 4 with N of 5 to 8, 20 with M of
                    17 to 31 (3 with bits 7:4 below N), 4 with M below N, 5
                    with M of 16, 8 with M of 9 to 15 and 5 PERMUTE jobs with
                    M above 8. At the limits of 4 layers and 8 ports all of
                    them INVALID with two read beats and one write beat
                    alone, the 15 jobs of the "build" cases among them. 18
                    jobs with SPAN[8] to SPAN[15] set and 16 release 1.1
                    descriptors bit-exact, 233,459 cycles (section 2.23)
iter_validity       The same counts, 233,763 cycles
top_log_clear       7 partial clears, 8 emptied, 1 emptied by 0. The newer
                    error came 4 times before the clear, once in its cycle
                    and twice after it, with 2 tries off their aim
top_reverse_fill    17 of 17 tiles returned from symbol 13 down, 3,192
                    launches checked against their runs, every LLR
                    bit-exact, 14,523 cycles
iter_reverse_fill   17 of 17 tiles, 14,551 cycles
top_late_run_error  24, 192 and 360 vectors of the three jobs launched while
                    the failing run was held, all three READ_ERROR and the
                    good jobs bit-exact, 1,266 launches of 10 tiles checked
                    against their runs
top_throughput      Unchanged at 4.000 cycles per vector
==================  ==========================================================

Every new check of these sequences, the run checks of the memory model, the
exact count of iter_random under the clear by count and the validity check
of the scoreboard was shown to fail with its expectation reversed, in a copy
of the testbench with the error limit raised, on top_validity, top_log_clear,
top_reverse_fill, top_late_run_error and iter_random_1.

2.19 Vector Runs in the Read Engine and the Launches
----------------------------------------------------

dma_iterative and dma_uplink (dv/unit/tb_ms_dma.sv) keep their own record of
every vector read, placed at AR time in the run of the tile in fill whose
bytes it overlaps most. At each bit of dma_vec_run_done the testbench checks,
in the half that dma_vec_run_half names, that the half's record was given
before or with it, that the run was not handed over before, that no read
placed in it is still in flight, that a run with a failed read is handed over
only after the slot's kill flag is set, and that every word of the run holds
its memory word once, unless the tile is EMPTY or killed. Every vector write
must fall into a run not yet handed over and carry that run on
dma_vec_wr_sym. The record of a half may come while runs of the other half
are still open, never while runs of its own half are, and each test must see
it come that way at least once. A burst that two runs share equally is left
unplaced and checked only through the words it writes. The memory model
returns reads out of order across IDs, fails reads at random and aborts jobs,
and a reverse episode holds every read until the vector queue stops, then
returns the newest burst first, so that the runs of the tile are handed over
in reverse order. In the rate episode the drainer reads run t in cycles 48 t
to 48 t + 47 of its tile and must never wait for a run.

Jobs draw N from 1 to 8 and M from N to 16, M written as word 1 bit 10 and
bits 7:4, and the testbench computes every expected word and burst from the
layouts of the interface specification (section 6.1), context tiles of
6,144 and 13,824 bytes included. A run with a read that returned after a
failed read of its tile must wait for the slot's kill flag. The episodes
added for 16 ports and 8 layers are listed in the following table.

=================  ============================================================
Episode            Checks
=================  ============================================================
reverse M=16       A 2-RB job of 8 layers over 16 ports held and returned
                   newest first. At least 13 runs land ahead of an earlier
                   one, and its H blocks of 1,536 words and noise words are
                   checked word by word
run error          The same job with one read of run 6 failing while later
                   runs have landed. Run 6 and every run read after it wait
                   for the kill, and the error names the burst
abort              The same job aborted with 32 reads in flight. No read
                   leaves after the kill, every run and half is handed over
                   once the reads return, and dma_rd_busy stays high until
                   then
rate M=8, M=16     24 RBs at N = 4, 200-cycle reads (300 in dma_latency).
                   The first launch comes two tile times after ms_sqrd
                   takes the first channel half, and ms_sqrd takes a half
                   at most every 576 cycles. No run is late, and every
                   channel half is taken at least two tile times before its
                   tile's first launch
spill rate         dma_iterative only. A spilled 2-RB job of 8 layers sent
                   back to back with the write channel open. The stream
                   stalls at most once per burst and 8 cycles more
=================  ============================================================

The two tests must also see a RELOAD tile of each record size (iterative
build) and a channel tile of 16 ports and 8 layers checked whole. The
figures of one run of each under the simulator are listed in the following
table.

===========================================  =============  ==========
Figure                                       dma_iterative  dma_uplink
===========================================  =============  ==========
Least lead of a run, M = 8                   369            395
Least lead of a run, M = 16                  216            250
Channel halves late at 576 cycles, M = 8     0              0
Channel halves late at 576 cycles, M = 16    3              3
Spill stalls, 864 beats in 85 bursts         61             \-
Runs checked against a failed read           228            241
Records while the other half was open        105            99
===========================================  =============  ==========

The lead of a run is the cycles from its handover to the drainer's first read
of it. Both tests also passed on seeds 11 to 14, with least leads of 116 to
253 cycles at M = 16. A channel half that comes later than the
decomposition's own pace of 576 cycles still comes two tile times or more
before its tile's first launch, which is all that the launches need.

The read latency of the rate episodes was also raised in scratch runs of
dma_uplink. While the vector queue took a tile only after every run of the
tile before it had been handed over, runs at M = 16 were late from about
210 cycles of read latency on (11 cycles of waiting at 212, 292 at 250),
with a least lead of about 70 cycles at 200. Each tile's reads then took
nearly a tile time, and a tile that started late made the next one start
later. With the next tile taken once the reads of the last one are issued,
and vector bursts paced to the read channel, no run is late up to 400
cycles (least lead 84 cycles at 400). At 500 cycles the runs still land, but
a channel half of M = 16 comes less than two tile times ahead of its tile,
and at 400 cycles this happened on seed 3 as well, so dma_latency runs at
300 cycles.

rot_unit and rot_iterative (dv/unit/tb_ms_rot.sv) show a vector half with its
record and land its 14 runs later, writing the words of a run into the half
only when it lands, so a read ahead of the landing gives the wrong y'. Every
vector read must name a run that has landed, and the run it names must be
that of the launched vector. The landing phases hand runs over at random
times up to 900 cycles after the fill, in reverse order, and late enough that
a kill arrives while ms_rot waits for run 0, which must end the tile with a
marker. A last phase lands the runs out of order within 250 cycles and
checks 4 cycles a launch from the second tile on. The counts of one run of
each test, with its seed in dv/tests.mk, are listed in the following table.

============================  =============  ==========  ========  =============
Case                          dma_iterative  dma_uplink  rot_unit  rot_iterative
============================  =============  ==========  ========  =============
Runs ahead of an earlier run  990            1,144       125       114
Cycles with several runs      100            66          \-        \-
Reads unplaced                65             0           \-        \-
Launches right after landing  \-             \-          8         9
============================  =============  ==========  ========  =============

Every new check of the two testbenches and of the bound checkers of ms_dma
and ms_rot was shown to fail with its expectation reversed in a scratch
copy, on dma_iterative and rot_iterative. The checks added for 16 ports and
8 layers, the checks of the runs by half, the row bounds of the ms_dma
checker and the context strides and record sizes of the testbench were shown
to fail in the same way, on dma_uplink and dma_iterative.

2.20 Runs in CI and in the Regress Targets
------------------------------------------

CI runs make test, in which every test of dv/tests.mk runs once under the
simulator on its own seed, except the tests named in REGRESS_TESTS. The
tests named in VERILATOR_TESTS run under Verilator as well, on the same seed
and plusargs, and make coverage measures those runs (section 7). They are
listed in the following table.

=================  ==========================================================
Group              Tests under Verilator
=================  ==========================================================
Units              fifo_random, ram_macro, jobq_uplink, dma_iterative,
                   span_unit, rot_iterative, llr_uplink, llr_iterative,
                   llr_apri_in, sqrd_unit, tile_random, pack_uplink
Uplink build       top_apb, top_stats, top_reverse_fill_wide,
                   top_late_run_error_wide
Iterative build    iter_spill_rate_m16, iter_frames_killed
=================  ==========================================================

The runs of the table reach every line and cover property that the runs of
all tests reach, and every branch but one of each build (section 7). Each
of them reaches a line, branch or cover property that no other run of the
table reaches, except fifo_random, whose small build compiles the Verilator
runtime for the others, and top_late_run_error_wide, which keeps the fill
order bins of tiles of more than 8 ports in CI (section 2.23). A run that
adds only covergroup bins leaves the table and still runs under the
simulator in make test. The runs that left it in the release with 16 ports
are top_sweep_n2, top_sweep_n4, top_permute_n1, top_permute_switch,
top_permute_corners, top_permute_mix, top_validity, top_permute_invalid,
top_permute_kill (the one branch of each build), top_log_clear,
top_cmpl_last, iter_sweep_n2 and iter_decoder_stalls. The runs that left it
for the tests of eight layers are top_permute_reset, top_reverse_fill,
top_late_run_error, iter_streams_m16,
iter_stream_ring, and the model tests axi_mem_model and decoder_model, which
reach no RTL. Their bins (the descriptor kinds and statuses, the rings, the
crosses of N with M and of modulation with leaves, the PERMUTE launch
crosses, the log clear races, the root indices, the stream flags by port
count, the validity bins of the iterative build) are counted by make
regress, which runs every test under Verilator. Each reduction of the table
was checked on the data of the runs of the full one, with ``make -C
dv/coverage report COVERAGE_SKIP="..."``, which gave the same figures, the
same points never reached and the same cover properties.

Each test that runs only in the regress targets repeats the checks of a
shorter test of make test on more cycles or on another seed, with the same
testbench and plusargs otherwise. These tests are listed in the following
table.

=====================  ====  ==========================  ==========================
Test                   Seed  Run                         Same checks in CI
=====================  ====  ==========================  ==========================
fifo_long              7     40,000 cycles               fifo_random, 5,000 cycles
tile_long              5     20,000 cycles               tile_random, 6,000 cycles
pack_long              3     400 random jobs             pack_iterative, 40 random
                                                         jobs
span_long              7     1,200 vectors               span_unit, 400 vectors
sqrd_long              7     300 random tiles, no        sqrd_unit, 16 random
                             random start state          tiles after the planned
                                                         ones
llr_apri_in_long       9     24 epochs of 12 jobs        llr_apri_in, 6 epochs of
                                                         10 jobs
dma_latency            3     dma_uplink with 300-cycle   dma_uplink, 200-cycle
                             reads in the rate episodes  reads
iter_random_3          143   95,877 cycles               iter_random_1 and
                                                         iter_random_2
rot_unit_2             11    As rot_unit                 rot_unit, seed 3
rot_iterative_2        13    As rot_iterative            rot_iterative, seed 4
top_sweep_wide_n2_2    632   104 jobs of N = 2           top_sweep_wide_n2, seed 622
top_sweep_wide_n4_2    634   104 jobs of N = 4           top_sweep_wide_n4, seed 624
top_throughput_wide_2  635   Two 24-RB jobs              top_throughput_wide, seed
                                                         625
iter_spill_rate\_      173   24 RBs in each pass         iter_spill_rate_m16, 4 RBs
m16_long
iter_streams_m16\_     174   TVALID and TREADY 30%       iter_streams_m16, 45% and
seed2                                                    40%
iter_permute_wide      176   12 jobs: PERMUTE at N = 2   iter_permute_streams,
                             to 4 between stream jobs    iter_streams_m16
                             of 10 to 16 ports, a spill
                             and a reload at 16 ports
iter_sweep_n1 to n4    111   Cases of top_sweep_n1 to    top_sweep_n1 to n4,
                       to    n4 on the iterative build   iter_random_1 and
                       114                               iter_random_2
iter_sweep_n5 to n8    885   Cases of top_sweep_n5 to    top_sweep_n5 to n8,
                       to    n8 on the iterative build   iter_random_1 and
                       888                               iter_random_2
iter_sweep_wide_n1     641   Cases of top_sweep_wide_n1  top_sweep_wide_n1 to n4,
to n4                  to    to n4 on the iterative      iter_random_1 and
                       644   build                       iter_random_2
iter_spill_rate\_      183   24 RBs in each pass at      iter_spill_rate_n8, 4 RBs
n8_long                      N = 8
iter_streams_n8\_      184   TVALID and TREADY 30%       iter_streams_n8, 45% and
seed2                                                    40%
iter_validity          611   Case of top_validity on     top_validity,
                             the iterative build         iter_validity_flags
iter_err_clear         132   Sequence of top_err_clear   top_err_clear
                             on the iterative build
top_sweep_n1_long to   11    Cases of top_sweep_n1 to    top_sweep_n1 to n4, three
n4_long                to    n4 with five spanning       spanning vectors a
                       14    vectors a configuration     configuration
top_permute_n1_long    451   Two jobs a configuration    top_permute_n1, one job a
                                                         configuration
top_permute_n2_long    452   Four spanning vectors a     top_permute_n2 to n4,
to n4_long             to    configuration               three spanning vectors a
                       454                               configuration
iter_decoder_stalls\_  122   153 jobs, every M of the    iter_decoder_stalls, 105
long                         sweep at each N             jobs, two M at each N
top_sweep_n6,          806,  Every M from N to 16 at     top_sweep_n5, top_sweep_n8
top_sweep_n7           807   every modulation, N = 6     and top_mix_n8 (every N
                             and 7                       at every modulation)
=====================  ====  ==========================  ==========================

iter_random_2 stays in CI, because its seed found the fault of ms_pack
described in section 2.14. ``make regress`` runs the tests of this table
under the simulator, and then every test under Verilator, those of this
table included, and measures coverage on all of those runs. ``make regress-iter`` runs
iter_random on more seeds (section 2.14). Each long run of the tests of
eight layers keeps the seed and the case that its CI test had before it was
shortened, so it repeats that run exactly.

The checks of CI were timed one make target at a time on a clean clone with
an empty HOME, on the eight-core build machine, before the changes above
(revision e6a2eab, which other work was loading) and after them (the RTL of
this version, with the tests added since). CPU time is the user and system
time of every process that a target starts. The figures are listed in the
following table.

=========  ==========  ==========  ==========  ==========
Target     Wall        CPU         Wall        CPU
           before (s)  before (s)  after (s)   after (s)
=========  ==========  ==========  ==========  ==========
lint       63          63          69          69
test       1,009       6,104       752         5,231
elab       4           4           3           3
formal     335         336         160         305
mutants    1,070       3,200       157         634
coverage   3,208       8,236       5           4
Total      5,689       17,943      1,145       6,248
=========  ==========  ==========  ==========  ==========

The total CPU time fell from 299 to 104 minutes, so a machine of two cores
needs about an hour. With the 16-port units every top-level simulation
costs about twice as much. One .ci/run of a clean clone of that version,
after the moves to make regress above, took 1,617 s of wall time and
8,884 s (148.1 minutes) of CPU time, against a budget of 150 minutes. It was
timed as a whole, not target by target. In the run before, make test failed on the model
self-test alone, because py3gpp was installed under the HOME of the build
machine and the timing script did not install it as .ci/run does. The
self-test takes about a minute of CPU time. make coverage now only reads
the Verilator runs that make test made, and the mutants run against the
shortest test that kills each fault.

Every simulator run, Verilator build and Verilator run writes its user and
system time to cpu_time in its own folder, and the summary of make test and
make regress closes with the total and the 20 largest, so every CI log
shows where the time goes. A Verilator build shared by several runs is
counted once. A run without the file is named in the summary, and its
verdict does not change.

Before the tests of eight layers were added, make test was timed this way
on revision da1656e with three jobs, on the eight-core build machine while
other work loaded it. Its runs and builds took 6,646 s of CPU time (110.8
minutes): 3,933 s in 102 simulator runs and 2,713 s in 25 Verilator runs and
their 16 builds. The top-level Verilator builds took 395 s (uplink) and 525 s
(iterative), and sqrd_unit under Verilator 300 s. The shortened tests were
run on the same revision with their new cases, one at a time while that run
went on. Their figures are listed in the following table, with CPU time in
seconds.

===================  ===================  ===================
Test                 Before: jobs,        After: jobs,
                     cycles, CPU          cycles, CPU
===================  ===================  ===================
top_sweep_n1         160, 109,439, 67.6   96, 66,408, 56.4
top_sweep_n2         140, 95,910, 56.9    84, 58,255, 46.8
top_sweep_n3         120, 82,516, 63.0    72, 50,430, 65.2
top_sweep_n4         100, 69,132, 68.4    60, 42,326, 51.9
top_permute_n1       64, 44,939, 44.2     32, 23,489, 38.0
top_permute_n2       112, 153,089, 100.6  84, 115,456, 73.9
top_permute_n3       96, 196,674, 106.2   72, 148,155, 93.6
top_permute_n4       80, 218,752, 122.7   60, 165,043, 96.5
iter_decoder_stalls  153, 127,258, 89.9   105, 93,581, 76.3
===================  ===================  ===================

Every shortened test passed with every LLR bit-exact. The job covergroup
that the testbench prints at the end of a run kept its figure in six of
the nine tests, rose from 47.4% to 47.9% in top_sweep_n3, and fell from
49.1% to 48.6% in top_sweep_n2 and from 68.0% to 67.0% in
iter_decoder_stalls. Their long runs in make regress are the runs from
before, so make regress reaches the same bins as before. The shorter runs
take 121 s less, and the Verilator runs that left the table, with the
builds that only they used, took 494 s (span_unit 105, llr_uplink 102,
top_permute_reset 61, top_reverse_fill 53, top_late_run_error 52,
iter_streams_m16 48, iter_stream_ring 43, axi_mem_model 18 and
decoder_model 12). The evaluation code of the sqrd_unit model is compiled
at -O1 for its Verilator run, and the other models at -O0 as before. Built
and run both ways on the same revision once the machine was less loaded,
the model took 173 s to build and 236 s to run at -O0, and 287 s and 25 s
with that code at -O1, with the same coverage counts at every point. make
test therefore needs about 710 s (11.8 minutes) of CPU time less. CPU time
on the loaded machine varies a good deal from run to run (top_sweep_n3 took
63 s over 82,516 cycles and 65 s over 50,430), so the cycle counts are the
steadier measure of the shortened runs. make formal took 126 s of CPU time
on the same revision with one proof at a time, the tile proof included.
make mutants took 1,088 s with two jobs: 322 s in the 58 runs of faulty
copies, 110 s in the runs of the unchanged copies, which repeat runs of
make test, and the rest in the three eqy proofs and the elaboration of each
faulty copy. make lint took 86 s and the model self-test 63 s. Timed this
way, target by target and not as one .ci/run, the checks of CI took about
8,050 s (134 minutes) with elab and the coverage report, and the changes
above bring them to about 7,340 s (122 minutes), against the budget of 150.

The tests of eight layers were then added, and span_unit and llr_uplink
went back under Verilator, because each reaches lines of the search of
eight layers that no other run of the table reaches (without llr_uplink the
uplink build loses two lines and one branch). top_sweep_n6 and top_sweep_n7
run in make regress. One .ci/run of a clean clone of this version with an
empty HOME, on the eight-core build machine with nothing else running, took
1,650 s of wall time and 9,374 s (156.2 minutes) of CPU time (8,871.6 s user
and 502.8 s system), 6.2 minutes over the budget of 150. Its make test took
7,573 s (126.2 minutes) by the summary, whose largest items are the two
top-level Verilator builds (627 s iterative, 432 s uplink) and the sqrd_unit
build (300 s), and the other targets (lint, elab, formal, mutants with 72
rows and three eqy proofs, coverage and the model self-test) about 30
minutes. A later .ci/run of a clean clone, with the same simulated RTL and
an empty HOME, on the same kind of machine while it was also running
layouts, took 1,584 s of wall time and 6,992 s (116.5 minutes) of CPU time
(6,593.4 s user and 398.8 s system), and its make test 94.1 minutes by the
summary. The CPU time of CI therefore varies by more than the budget's
margin from one machine to another, which the README lists as a known
issue.

2.21 Rotation of Eight Layers over Sixteen Ports
------------------------------------------------

rot_unit and rot_iterative also run tiles of up to 8 layers and 16 ports
against the model's stage functions of that size (ms_model_qr_wide and
ms_model_rot_wide). The testbench packs the model's record into the R record
of 512 or 2,048 bits (architecture, section 5.5) and fills the tile's parts
by the wide-tile mapping of architecture section 4. It puts noise where
ms_rot must not look: the Q^H words of ports at or above M and of layers at or
above N, the R words of part 1 of a two-part tile, bits 2,047:1,280 of an
8-layer record, bits 31:20 of reloaded y' words and the words of levels 2N and
above. Every launch is compared with the model on all 16 levels of y' and with
all 2,048 bits of the R record. Every Q^H and R read must fall on a part of
the held tile and enable exactly the parts that the tile calls for, and a
vector of more than 8 words must be read in two reads of its own run. The
phases are listed in the following table.

=====  =========  ===============================================  ==========================
Phase  Build      Tiles (N, M)                                     Checks
=====  =========  ===============================================  ==========================
W1     Both       11 tiles of (8, 16), (4, 16), (6, 11), (3, 9),   Each launch 4 cycles after
                  (4, 8) and (5, 5) at full rate, with switches    the one before, 8 for N
                  of interval both ways                            above 4, exactly
                                                                   MS_SPAN_SPLIT_GAP for a
                                                                   launch of N up to 4
                                                                   behind one above 4, and
                                                                   whole tiles of 168
                                                                   intervals
W2     Both       13 tiles of (8, 16), (2, 13), (7, 8) and (4, 7)  All 12 parts held and the
                  killed by their record, after their parts were   store wrapped, the parts
                  taken and part way through, and one EMPTY, with  of every tile freed
                  slow fills and scarce credits
W3     Iterative  SPILL tiles of (8, 16), (5, 7) and (4, 16) and   No interval above the
                  RELOAD tiles of (6, 12) at full rate with the    tile's own, spill entries
                  spill queue always ready, then spill stalls and  of both formats at their
                  a SPILL tile of (8, 16) killed at vector 50      addresses, 336 vectors
                                                                   reloaded from 16-word
                                                                   records
=====  =========  ===============================================  ==========================

The figures of one run of each test are listed in the following table.

==================================  ========  =============
Figure                              rot_unit  rot_iterative
==================================  ========  =============
Launches                            15,062    19,531
Vectors of more than 4 layers       1,586     3,149
Whole tiles of more than 4 layers   9         18
Spill beats of 8-layer tiles        \-        3,224
Most parts held in phase W2         12        12
Vectors with a block exponent < 2   84        252
Switches to split at full rate      4         6
Switches to joined at full rate     4         5
==================================  ========  =============

Outside the steady phases every launch of up to 4 layers, a pass or a marker
behind a launch of more than 4 layers must still trail it by at least
MS_SPAN_SPLIT_GAP cycles, and the bound checker of ms_rot asserts the same
on the internal launch. In phase W3 the spill buffer held at most 11 of its 16 R records and 18 of
its 32 y' records, in the first tile of N = 4 behind a tile of N = 5, as
measured once with an instrumented copy of the spill checker. Each new check
of the testbench and of the bound checkers of ms_rot was shown to fail with
its expectation reversed in a scratch copy, on rot_unit or rot_iterative.
The mutants of ms_rot were run one at a time on this RTL against their unit
tests: rot_unit killed M31, M51 and M62, rot_iterative killed M44 and M45, and
the proof of M60 still holds. M27 left the table, because its line is gone.
make mutants was not run, since the whole build does not elaborate until
ms_tile and ms_sqrd take the new store ports.
=======
2.22 Decomposition Unit Test
----------------------------

tb_ms_sqrd runs ms_sqrd against a channel store and a decomposition store of
its own, both written from the interface specification, and takes every
expected R record and Q^H row from the model's wide decomposition, packed
into the 512-bit record for N up to 4 and the 2,048-bit record above. The
channel store has two halves of 193 rows with two cycles of read latency.
The decomposition store has twelve parts. It checks every take (its count
of 1, 2 or 4 parts, every part free), that every write lands in a part
taken, that no row is written twice and that the parts of a tile hold
exactly the rows of its decompositions by the wide-tile mapping, and the
record and PART_LAST of every fill_done. The bound checker asserts the same
take, write and handover rules, the held count, the rest interval of a
decomposition of more than 4 layers and that the survivors of the two lanes
never meet.

The plan runs every N from 1 to 8 with every M from N to 16 (every other M
above 8 ports or 4 layers, all with +full), the PERMUTE mode at every N and
M it allows, channels of every kind including rounding edges, RELOAD, killed,
EMPTY and late-killed tiles of both record formats, drains held back until
the store is full, random tiles, and a reset in mid-traffic. Groups of tiles
run back to back measure the interval from their handovers and the latency L
of every decomposed tile against the figures of the microarchitecture
specification. The figures of one run (seed 1) are given in the following
table.

=============================================  ===========================
Figure                                         sqrd_unit
=============================================  ===========================
Tiles, decomposed, PERMUTE                     278, 263, 71
Wide tiles (two or four parts)                 113
Interval at N = 4, M = 16 and M = 8            48.00 cycles
Interval at N = 8, M = 16 and N = 6, M = 11    96.00 cycles
L up to 4 layers, above 4 layers               739, 1,411 cycles
Checks                                         143,447
=============================================  ===========================

Each check that the 16-port and 8-layer decomposition added was seen to fail
once on a copy of the testbench or checker with its expectation reversed.
sqrd_long repeats the plan with every M and modulation and 300 random tiles.

2.23 Jobs of 9 to 16 Ports
--------------------------

The tests of this section run jobs of 9 to 16 ports on the uplink build with
the sequences of the tests at 8 ports and fewer. The case generator lays out
y rows of 12·M words per RB and H blocks of 12·M·N words per RB for every M
up to 16, and the model's job self-test checks that layout at 9, 13 and 16
ports (section 4.5). The tests are listed in the following table.

=======================  ======================================================
Test                     Case
=======================  ======================================================
top_sweep_wide_n1 to n4  N fixed, every M from 9 to 16 and every modulation
                         with all-ones, full (64 leaves or the most below) and
                         random spanning vectors, 96 jobs of 1 RB, and one job
                         of 3 RBs per M with random modulation and spans, at
                         random SNR and channel model, shuffled on a ring
                         that wraps
top_throughput_wide      Two 24-RB jobs, N = 4, M = 16, 256-QAM, 64 leaves.
                         Every read takes 200 to 250 cycles at random, bursts
                         return in any order across IDs and interleaved beat
                         by beat, and every ready and valid of the memory is
                         high
top_reverse_fill_wide    Seven jobs of 1 or 2 RBs on two rings, five of them
                         with M from 9 to 16, one with M of 8 and one PERMUTE
                         job, every y run returned in reverse run order
top_late_run_error_wide  SLVERR on symbol 13 of tile 0 at N = 4, M = 16 and
                         DECERR on symbol 11 of tile 1 at N = 2, M = 12, held
                         while the earlier symbols launch, each followed by a
                         good job of 16 and 10 ports
top_abort_wide           Abort of ring 0 with 32 reads in flight, four 4-RB
                         jobs at N = 4, M = 16 whose runs cross pages, then
                         five jobs of 12 and 16 ports on ring 1 and the rest
                         of ring 0
=======================  ======================================================

iter_sweep_wide_n1 to n4 run the cases of top_sweep_wide_n1 to n4 on the
iterative build, with every job required to complete OK and bit-exact.

top_throughput_wide counts launches as top_throughput does (section 1.6). The
interval before the last pass of every vector must be at most 4 cycles, and
every vector of the two jobs must be launched, which gives 4.000 cycles per
vector across the tile and job switches. With reordered, the memory must
also have completed reads out of their order and switched bursts beat by
beat, so the rate is measured under reordering and not only under latency.
top_throughput is unchanged and keeps its fixed latency of 200 cycles at 8
ports.

A test of this section must not pass on INVALID records while the descriptor
check refuses the jobs. The sweeps and top_reverse_fill_wide therefore take
all_ok, so every job must complete OK. top_throughput_wide needs every
vector launched, top_late_run_error_wide needs its READ_ERROR records, and
top_abort_wide needs 32 reads in flight. The two fill tests take wide_tiles,
so a tile of more than 8 ports must land whole, in reverse run order in
top_reverse_fill_wide.

cg_wide_job samples every OK record of more than 8 ports by N, M and
modulation. cg_fill_order samples, at the end of either fill sequence,
every grouped tile whose 14 runs all landed, by its order (reverse, or any
other) and by whether its job has more than 8 ports, crossed. Both fill
tests of this section run under Verilator as well, so make coverage reads
the bins of tiles of more than 8 ports.

The tests need the 16-port data path and MS_JOB_MAX_PORTS of 16. While the
descriptor check accepts 8 ports, every job of more than 8 ports completes
INVALID and each of these tests fails, so all of them are listed in
dv/known_issues.txt until the limit is raised. They were run on the RTL of
this version with MS_JOB_MAX_PORTS raised to 16, where every test passed.
The figures of those runs are listed in the following table, with the CPU
time of each run on a loaded 8-core machine.

=======================  ======================================================
Test                     Result at 9 to 16 ports
=======================  ======================================================
top_sweep_wide_n1 to n4  104 of 104 jobs OK and bit-exact in each, 82,584 to
                         82,847 cycles, 43 to 67 s
top_throughput_wide      8,064 vectors at N = 4, M = 16, 977 reads completed
                         ahead of an older one and 13,218 burst switches,
                         largest interval 4 cycles, 4.000 cycles per vector,
                         34,710 cycles, 52 s
top_reverse_fill_wide    10 of 10 tiles returned from symbol 13 down, 8 of
                         them of more than 8 ports, 1,848 launches checked
                         against their runs, 9,328 cycles, 25 s
top_late_run_error_wide  24 and 192 vectors launched while the failing run was
                         held, both READ_ERROR with the model's burst, the good
                         jobs bit-exact, 739 launches checked, 10,393 cycles,
                         22 s
top_abort_wide           Abort with 32 reads in flight, 4 of 4 jobs of ring 0
                         fetched before it, every later job bit-exact, 15,047
                         cycles, 24 s
top_validity             11 jobs of 9 to 16 ports accepted and bit-exact, the
                         4 jobs of N 5 to 8 refused, 248,609 cycles, 83 s
Regress seeds            top_sweep_wide_n2_2 and n4_2 with 104 jobs each
                         bit-exact, top_throughput_wide_2 at 4.000 cycles per
                         vector with 1,027 reads out of order
=======================  ======================================================

The cases of top_b2b_rings, top_errors_mixed, top_read_hold,
top_backpressure, top_corners, top_pages, top_noise_per_rb, top_stats,
top_write_error and top_read_error, with M raised by 8 in every group that
is not PERMUTE and stays within 16 ports, were also run once on that RTL
with their own sequences and plusargs. Each passed, with 129 jobs of 9 to 16
ports OK and bit-exact and 15 killed by their injected errors with the
expected records. These cases are not part of the suite.

On the same RTL before its integration, three more seeds of the sweeps,
three of the rate test (one with 150 to 300 cycles of read latency, 1,248
reads out of order, still 4.000 cycles per vector), two each of the reverse
fill and the abort, and one of the late run error passed as well, and
top_throughput, top_reverse_fill and top_late_run_error passed unchanged.
Under Verilator,
top_reverse_fill_wide and top_late_run_error_wide passed in 32 s and 24 s of
CPU time and hit the bins of cg_fill_order of tiles of more than 8 ports,
the reverse order in the first and the other in the second. With M lowered
by 8 in every case, the sequences also passed on the RTL of release 1.1,
where top_throughput_wide held 4.000 cycles per vector at M = 8 under the
same random latency.

With MS_JOB_MAX_PORTS of 16 in the testbench against the RTL of release 1.1,
whose check accepts 8 ports, top_validity failed on each job of 9 to 16
ports ("status INVALID, model OK") and top_sweep_wide_n4 on every job.
Every new check of the testbench and of the model's self-test was shown to
fail with its expectation reversed, in a copy with the error limit raised:
the PERMUTE reach of the descriptor check, the cases of top_validity (a
job of the "any" cases valid at some limit, a job of the "build" cases that
breaks another rule), the status that the limits give a job of the "build"
cases, all_ok, the model's limits refused, and in the self-test the LLR
bytes, counts, limits and PERMUTE reach of test_job_wide and
test_descriptor_fields. The wide_tiles and reordered checks failed with
their expectations reversed at 16 ports, and also as they are in the runs
with M lowered, where no tile has more than 8 ports, and on top_throughput,
whose fixed latency keeps reads in order.

2.24 Jobs of 5 to 8 Layers, Uplink Build
----------------------------------------

The tests of this section run jobs of 5 to 8 layers, which the search takes
in joined mode, on the uplink build. Their cases are listed in the following
table. Every case is generated from its seed, and the model gives every
expected LLR, record and count.

=====================  ========================================================
Test                   Case
=====================  ========================================================
top_sweep_n5 to n8     N fixed, every M from N to 16 and every modulation with
                       a random spanning vector, M = N and M = 16 at every
                       modulation with full spans (64 leaves), and two jobs
                       with all-ones spans and noise in the span bytes above
                       level 2N, at random M. Jobs of 1 RB at random SNR and
                       channel model, shuffled on a ring that wraps
top_throughput_n8      One 24-RB job, N = 8, M = 16, 256-QAM, 64 leaves, with
                       200 to 250 cycles of read latency, reordering and
                       interleaving as in top_throughput_wide
top_switch_n8          On one ring: N = 8 (4 RBs), N = 4 (3 RBs), N = 8
                       (6 RBs), then PERMUTE N = 4 (1 RB), 256-QAM, 64
                       leaves, at a fixed read latency of 200 cycles
top_rate_after_n8      On one ring: N = 8, M = 16 (1 RB), then N = 4, M = 8
                       (12 RBs), 256-QAM, 64 leaves, with the memory
                       settings of top_throughput
top_mix_n8             Every N from 1 to 8 at every modulation with random M,
                       PERMUTE jobs of 1 to 4 layers, and jobs of 2 and 3 RBs
                       of 5, 8, 2 and 4 layers, 40 jobs shuffled on one ring
top_read_error_n8      SLVERR on a y run of tile 1 of a 3-RB job at N = 8,
                       M = 16 and DECERR on the noise read of tile 1 at N = 6,
                       M = 9, each followed by a job of 8 layers on its ring
top_abort_n8           Abort of ring 0 with 32 reads in flight, four 3-RB jobs
                       at N = 8, M = 16 whose runs cross pages, then jobs of
                       5 and 8 layers over 12 ports on ring 1
top_backpressure_n8    The hold-offs of top_backpressure over eight jobs of 5
                       to 8 layers on three rings, with a read error at N = 6
top_reset_n8           Reset with jobs of 8 and 5 layers over 16 ports in
                       flight on two rings, from a random start state, then
                       jobs of 8 layers
top_corners_n8         A zero column in H (layer 0 at N = 8, layer 5 at
                       N = 6), N = M = 8 with QPSK at -5 and 40 dB, y 40 times
                       beyond the constellation and 20 % outliers, spans that
                       leave bits without a counter-hypothesis with CLIP of 1
                       and 127, the modulation changing at every job of a
                       back-to-back run, and the last RB of the carrier
top_validity_n8        N from 9 to 15 and PERMUTE at 5, 6 and 8 layers, each
                       refused alone, jobs of 5 to 8 layers over 13 and 16
                       ports, 8 release 1.1 descriptors, and six jobs of both
                       kinds back to back
=====================  ========================================================

A test of this section must not pass on INVALID records while the descriptor
check refuses jobs of more than four layers. The sweeps, top_switch_n8,
top_mix_n8 and top_corners_n8 take all_ok. The fault tests take
none_invalid, so every job that completes must have been accepted, and
top_validity_n8 takes all_limits, so every job of 5 to 8 layers must be
accepted. top_throughput_n8 needs every vector launched.

The sweeps, top_switch_n8 and top_mix_n8 take llr_count, which counts the
LLR bytes written for every vector of every OK job and requires exactly
2N log2 P of them (P the PAM size), as the missing and stray checks of the scoreboard also
imply. The model checks its own invariants on every vector at every N (a
distance never falls along a path, every leaf distance equals the one
recomputed from R and y', and slot 0 is the successive-cancellation point),
and the scoreboard requires that it counted no violation.

In top_throughput_n8 every job has more than four layers, so the launch
monitor allows 8 cycles before each vector, and the mean interval must be
8.000 cycles within 0.0005. A rate case with jobs of both search modes is
refused.

The layer_switch sequence maps the launched tiles to the jobs of the case,
in order and with their tags, and requires every tile to launch all its
vectors. At each change between two accepted jobs it reports the cycles
between the last launch of the first job and the first launch of the next,
and the idle cycles of the search, which are those cycles less the slot of
the later launch (4 cycles split, 8 joined). The checks are listed in the
following table.

==================  ===========================================================
Change              Check
==================  ===========================================================
Any                 The launches are at least one slot of the later job apart
Joined to split     The split launch comes at least MS_SPAN_SPLIT_GAP cycles
                    after the last joined one. With switch_bound and a normal
                    later job it comes exactly MS_SPAN_SPLIT_GAP cycles after
                    it
Split to joined     With switch_bound, the joined launch comes exactly 8
                    cycles after the last split one (full rate)
Joined to PERMUTE   With permute_gap, the first PERMUTE launch comes at most
                    that many cycles after the last joined one
==================  ===========================================================

With last_rate the layer_switch sequence also measures the launch rate of
the last job of the case, which must be a normal job of up to four layers
behind jobs of 1 RB. The launch monitor starts at the first launch of tile 1,
so the earlier jobs and the first tile of the last job, which carries the
mode-change cost, are left out. Tile 1 must launch 4 cycles after the last
vector of tile 0, no later interval may exceed 4 cycles, and the launches
must span exactly 4 cycles per interval (4.000 cycles per vector). The
sequence also reports the period of every tile, which is 672 cycles at full
rate. top_rate_after_n8 takes last_rate and switch_bound. Its 12 RBs are
enough for the decompositions that run ahead during the job of 8 layers to
be used up, so a slow decomposition pace shows in the launches.

The figures are those of the mode changes in the interface specification
(section 8.5): 39 cycles from the last vector of more than four layers to
the first of up to four, no cost from fewer layers to more, and about 130
cycles before the first PERMUTE vector behind a long job of more than four
layers, which top_switch_n8 takes as at most 150. top_switch_n8 takes
switch_bound, because each later job is ready when the earlier one ends.
top_mix_n8 checks only the lower bounds, because its jobs of 1 RB leave the
decomposition unit no time to run ahead.

cg_joined_job samples every OK record of 5 to 8 layers by N, M, modulation
and leaves, with N crossed with the modulation.

The tests were run on the RTL with MS_JOB_MAX_LAYERS of 8. The results are
listed in the following table, with the CPU time (user and system) of each
run on a shared 8-core machine.

=====================  ========================================================
Test                   Result
=====================  ========================================================
top_sweep_n5           58 of 58 jobs OK and bit-exact, 9,744 vectors and
                       243,600 LLRs, 81,239 cycles, 73 s
top_sweep_n6           54 of 54 jobs OK and bit-exact, 76,058 cycles, 61 s
top_sweep_n7           50 of 50 jobs OK and bit-exact, 70,843 cycles, 80 s
top_sweep_n8           46 of 46 jobs OK and bit-exact, 7,728 vectors and
                       309,120 LLRs, 65,488 cycles, 53 s
top_throughput_n8      4,032 vectors, largest interval 8 cycles, 8.000 cycles
                       per vector, 614 reads completed ahead of an older one
                       and 8,497 burst switches, 36,151 cycles, 55 s
top_switch_n8          Fails. All four jobs OK and bit-exact. Joined to split
                       39 cycles (35 idle), as specified. Split to joined 21
                       cycles (13 idle) against the plan's 8, joined to
                       PERMUTE 769 cycles (765 idle) against the plan's at
                       most 150, 22,521 cycles, 54 s
top_mix_n8             40 of 40 jobs OK and bit-exact, 39 changes: every
                       joined to split change 39 cycles, split to joined 8 to
                       1,029 cycles, joined to PERMUTE 39 to 974 cycles,
                       63,219 cycles, 67 s
top_read_error_n8      Both jobs READ_ERROR as the model, the jobs behind them
                       bit-exact, 8,656 cycles, 26 s
top_abort_n8           Abort with 32 reads in flight, 4 of 4 jobs of ring 0
                       fetched before it, every later job bit-exact, 15,018
                       cycles, 33 s
top_backpressure_n8    AW, W and B held off 64, 61 and 60 times (at least 13,
                       11 and 13 per job), every job bit-exact, 267,079 cycles,
                       91 s
top_reset_n8           Reset with 4 reads in flight after 183 write beats, ID
                       read in the first cycle after it, the jobs behind
                       bit-exact, 10,392 cycles, 33 s
top_corners_n8         29 of 29 jobs OK and bit-exact, 42,338 cycles, 55 s
top_validity_n8        10 jobs refused alone, 5 of 5 jobs of 5 to 8 layers
                       accepted, 8 release 1.1 descriptors and 6 jobs back to
                       back bit-exact, 102,791 cycles, 61 s
top_switch_n8_long     Fails as top_switch_n8 (regress). Split to joined 443
                       cycles behind 8 RBs of 4 layers, joined to PERMUTE
                       817 cycles behind 24 RBs of 8 layers, 43,810 cycles,
                       58 s
top_rate_after_n8      Both jobs OK and bit-exact, joined to split 39 cycles
                       (35 idle) as specified. 1,848 vectors after the first
                       tile at 4.000 cycles per vector, largest interval 4
                       cycles, every tile period 672 cycles, 13,011 cycles,
                       45 s
Regress seeds          top_sweep_n8_2 with 46 jobs bit-exact (51 s),
                       top_throughput_n8_2 at 8.000 cycles per vector with 593
                       reads out of order (39 s), top_mix_n8_2 with 40 jobs
                       bit-exact and every joined to split change 39 cycles
                       (53 s)
=====================  ========================================================

top_read_error_n8 also passed under Verilator, so the sequences of this
section run in both simulators. None of these tests is in VERILATOR_TESTS.

top_switch_n8 and top_switch_n8_long check the mode-change targets of the
architecture plan (a joined launch 8 cycles after a split one, a PERMUTE
launch at most 150 cycles after a joined one). The design misses both, and
the interface specification (section 8.5) states the measured costs, so the
two tests are listed in dv/known_issues.txt. On the first runs the misses
were larger (549 and 1,537 cycles), because behind 8-layer work the
decomposition unit admitted decompositions of up to 4 layers every 64 cycles
instead of 48. top_rate_after_n8 was written for that fault and failed on
it, at 4.265 cycles per vector with tiles of 768 cycles once the
decompositions that ran ahead were used up. With the lane turn of ms_sqrd
passed on in idle intervals (muleshoe-lsd Microarchitecture, section 7) it
passes. A copy of the case with
a 1-RB job of 4 layers in front instead of the job of 8 layers passed every
check of last_rate, with 1,848 vectors at 4.000 cycles per vector, every tile
period 672 cycles and a largest interval of 4 cycles (10,947 cycles, 30 s).
Its check therefore needed no run with the expectation reversed.

Every new check of this section was shown to fail with its expectation
reversed, in a copy of the testbench outside the repository with the error
limit raised, on the RTL of release 1.1 with the jobs of up to four layers
of scratch cases. For the checks of a change from joined to split the copy
counted jobs of 4 layers as joined, and for the rate check it took the mean
of top_throughput against both intervals. The checks are the mode of a rate
case, the mean interval, the LLR count, none_invalid, the ring and the tile
order of layer_switch, the slot, the split-launch gap (least and exact), the
PERMUTE bound, the case checks of layer_validity (refused, limited and
release 1.1 roles), the status of the jobs back to back and all_limits.

2.25 Eight Layers on the Iterative Build
----------------------------------------

A job of 5 to 8 layers searches one vector every 8 cycles, writes a context
of 13,824 bytes per tile (12 R records of 256 bytes, then 168 y' records of
64 bytes at offset 3,072) and carries frames of 21 N Q beats on both streams,
1,344 at N = 8 and 256-QAM. The tests of this section run such jobs on the
iterative build with the sequences of section 2.23. They are listed in the
following table.

=========================  ===============  ==================================
Test                       Sequence         Case
=========================  ===============  ==================================
iter_spill_rate_n8         iter_spill_rate  A 4-RB SPILL pass and a RELOAD
                                            pass of its context with the same
                                            search, N = 8, M = 16, 256-QAM,
                                            64 leaves, reads of 200 to 250
                                            cycles reordered and interleaved,
                                            decoder never stalling
iter_streams_n8            iter_stalls      12 shuffled jobs with APRIORI,
                                            STREAM_OUT or both, 10 of them of
                                            N = 5 to 8 over 8 to 16 ports
                                            (one N = 8, M = 16, 256-QAM over 2
                                            RBs) and two of N = 2 and 4 over
                                            16 ports, so that the search mode
                                            changes both ways between stream
                                            jobs, TVALID 45% and TREADY 40%
iter_validity_flags        iter_validity\_  The probes of section 2.12, with
                           flags            a RELOAD of the 6-layer spill,
                                            APRIORI and STREAM_OUT alone at
                                            N = 5 and 8, and PERMUTE at N = 5
                                            and 8 over 8 ports, alone and back
                                            to back
iter_random_1 to 3         iter_random      Jobs of 5 layers up to the layer
                                            limit on 25% of the draws
                                            (section 2.14)
=========================  ===============  ==================================

The rate passes count the launches of the last pass of every vector with
their own monitor, because the shared monitor allows 4 cycles a pass
whatever N. The interval allowed is 8 cycles when every job of the pass has
more than 4 layers and 4 cycles when none has, and a pass that mixes the two
is refused as a fault of the case. Every vector of the pass must be
launched, no interval may exceed the allowed one, and the mean interval from
the first launch to the last must equal it within 0.0005 cycles, so a pass
at N = 8 must launch at exactly 8.000 cycles per vector. The spilled context
is compared byte by byte with the model's image in the layout of N, and the
reload must give the spill's LLRs. The y' records of every spilled tile are
also checked by their layout alone (interface specification, section 6.2).
The word of each level below 2N must hold a sign-extended 20-bit value, and
every word above must be zero. iter_validity_flags applies the same check
to its SPILL probes at N = 2, 4 and 6. ``+min_layers`` refuses a case that holds
a job of fewer layers, as ``+min_ports`` does for ports.

iter_stalls also checks the length of every extrinsic frame without the
model. Each STREAM_OUT job owns one frame per RB of 21 N Q beats, in the
order in which the jobs were posted on ring 0, and the sequence compares the
beat count of every frame closed by TLAST with that list.

iter_validity_flags counts the jobs above 4 layers by their flags. PERMUTE
above 4 layers must be refused at every layer limit. Once MS_JOB_MAX_LAYERS
is above 4, at least one job above 4 layers must complete OK and bit-exact
with each of SPILL, RELOAD, APRIORI and STREAM_OUT. While the limit is 4,
every probe above 4 layers must be refused.

iter_random draws N from 5 to MS_JOB_MAX_LAYERS on 25% of its jobs once
that limit is above 4, with 1 or 2 RBs in place of 1 to 3 so that the run
keeps its length. PERMUTE is drawn only for jobs of up to 4 layers, and the
broken N of an INVALID job is one above the layer limit. With the
limit at 4 none of these draws is made, so each seed draws the jobs that it
drew before. The case that iter_random_1 writes at the limit of 4 was
compared with the one that the sequence wrote before these draws were added,
and the two are equal.

The tests that repeat these checks in the regress targets are
iter_spill_rate_n8_long (seed 183, 24 RBs in each pass) and
iter_streams_n8_seed2 (seed 184, TVALID and TREADY 30%).

The tests need MS_JOB_MAX_LAYERS of 8, which this version has. With a limit
of 4 every job of 5 to 8 layers completes INVALID, and iter_spill_rate_n8
then fails on its first pass with no vector launched. The runs on this
version all passed. Their figures are listed in the following table, with the
CPU time of each run, compilation included, on a loaded 8-core machine.

=========================  ===================================================
Test                       Result at 8 layers
=========================  ===================================================
iter_spill_rate_n8         672 vectors in each pass, every interval 8
                           cycles, 8.000 cycles per vector, 55,296 context
                           bytes equal to the model's, reload equal to the
                           spill, 16,810 cycles, 41 s
iter_streams_n8            12 jobs OK, 8,904 extrinsic beats equal to the
                           model's in 11 frames (4 of 1,344 beats), 7,056
                           a-priori beats in 10 frames, 8,699 and 13,233
                           cycles of stalls, 29,555 cycles, 42 s
iter_validity_flags        10 probes above 4 layers OK and bit-exact (SPILL
                           1, RELOAD 1, APRIORI 8, STREAM_OUT 8), 3 PERMUTE
                           jobs above 4 layers refused, 123,044 cycles, 83 s.
                           With the limit at 4 the same probes are refused,
                           90,408 cycles, 77 s
iter_random_1              31 jobs, 6 of them above 4 layers (3 OK, one
                           ABORTED, one READ_ERROR, one WRITE_ERROR), 71,416
                           cycles, 70 s
iter_random_2              38 jobs, 8 of them above 4 layers (2 OK, 3
                           READ_ERROR, one WRITE_ERROR, one ABORTED, one
                           INVALID), 93,991 cycles, 80 s
decoder_model              25 jobs of 1 to 8 layers, 19,908 beats compared,
                           16 planted faults found, 3 s
iter_spill_rate_n8_long    4,032 vectors in each pass, every interval 8
                           cycles, 8.000 cycles per vector, 70,571 cycles,
                           69 s
iter_streams_n8_seed2      12 jobs OK, 16,569 and 20,364 cycles of stalls,
                           36,191 cycles, 57 s
iter_sweep_n5 to n8        58, 54, 50 and 46 jobs OK and bit-exact, 70,473
                           to 81,426 cycles, 55 to 64 s, with the uplink
                           cases of 5 to 8 layers and their case generator
                           merged in a copy
iter_random_3 and seeds    Passed, with 22 jobs above 4 layers in
901 to 903                 iter_random_3 (14 OK, one FRAMING_ERROR) and 6 to
                           11 in each seed, on the RTL before the last change
                           of the search latencies with the limit raised in
                           a copy
=========================  ===================================================

The cases of iter_reset, iter_reset_alone, iter_backpressure,
iter_frames_killed, iter_tlast_early, iter_torn_abort,
iter_reload_read_error and iter_spill_write_error, with N raised by 4 and M
by 8 (to at most 16) in every group, were also run once on this version
with their own sequences and plusargs. Each passed, with 42 jobs of 5 to 8
layers OK and bit-exact and 22 killed by their injected faults, aborts and
framing errors with the expected records and frames. These cases are not
part of the suite.

Each new check was run once with its expectation reversed, in a copy, and
each then failed: the launch count, the longest
interval and the mean interval of a rate pass (at twice and at half the
interval of N), ``+min_layers``, the y' words below and above level 2N,
the extrinsic frame lengths, the PERMUTE
refusal above 4 layers, the flags taken above 4 layers, and the frame of
1,344 beats of the decoder self-test.

3 Test Plan
===========

3.1 Requirements
----------------

The requirements and the tests that cover them are listed in the following
table.

=============================================  ================================
Requirement                                    Tests
=============================================  ================================
Sorted QR bit-exact at every N to 8 and M      sqrd_unit, sqrd_long
to 16, at 48 cycles (96 above 4 layers) and
L within 816 cycles (1,632)
Every LLR bit-exact over N, M, modulation and  top_sweep_n1 to top_sweep_n4
spanning vectors up to 64 leaves
One vector every 4 cycles at the acceptance    top_throughput
job
Read and write errors write the right record   top_read_error, top_write_error,
and the next job is bit-exact                  top_write_error_last,
                                               top_errors_mixed
Completion write errors halt the ring, and     top_cmpl_error
the next jobs are bit-exact
A completion write error on the last job of a  top_cmpl_last
ring, DONE held through a re-enable
Long output backpressure with a read error,    top_backpressure
no hang, every LLR bit-exact
Long read hold-offs with reads of several      top_read_hold
jobs in flight, no hang, every LLR bit-exact
Abort with 32 reads in flight                  top_abort
Zero column, N = M = 1 QPSK, eps beyond the    top_corners, top_stats
edge, bit with no counter-hypothesis
VECTORS, CLIPPED and MISSING of every job,     Scoreboard in every test,
killed jobs included                           top_stats, iter_frames_killed,
                                               iter_stream_counts,
                                               iter_stream_counts_framing
Modulation changing between back-to-back jobs  top_b2b_rings, sweeps,
                                               iter_modulation
Second pass from spilled context bit-exact     iter_spill_reload,
                                               iter_reload_read_error
Extrinsic LLRs match the model under random    iter_decoder_stalls,
decoder stalls                                 iter_random_1 to 3
Every job kind of the iterative build on all   iter_random_1 to 3
rings with read, write, record and framing
errors, aborts, memory latency and stalls
Stream frames kept by killed and INVALID       iter_frames_killed,
jobs, a-priori framing errors                  iter_tlast_early,
                                               iter_stream_ring
One vector every 4 cycles in both passes of    iter_throughput,
the iterative build                            iter_spill_rate_m16
Spill and reload of 4 layers over 16 ports     iter_spill_rate_m16,
bit-exact, the context laid out by N           iter_spill_rate_m16_long
Extrinsic LLRs over 9 to 16 ports match the    iter_streams_m16,
model under decoder stalls                     iter_streams_m16_seed2
Descriptor check of the iterative build with   iter_validity_flags
M up to 16, N up to 8 and PERMUTE past 8
ports
Reset in mid-traffic, access in the first      top_reset, top_reset_points,
cycle after reset, random initial state        top_apb_reset, iter_reset
Reset of the block alone with the decoder in   iter_reset_alone
the middle of a frame, access in the first
cycle after it
Reset inside an APB setup or access phase      top_apb_reset
Registers and their access rules               top_apb
Descriptor fetch error with younger            top_fetch_error
prefetched descriptors
Bursts never cross 4 KB or exceed 16 beats     AXI model checks in every test,
                                               top_pages
40-bit addresses across a 2^32 boundary        top_pages
Per-RB noise reaches the LLR scaling           top_noise_per_rb
PROD write during a fetch, abort during a      top_concurrent
record write, error and abort on one job,
several errors in one job, event and W1C
clear in one cycle, FENCE job
Abort with a record W beat held, event and     top_races
W1C clear on ABORT_DONE, HALTED and ERROR,
error and ERR_CLEAR in one cycle
Read, write and framing errors and ERR_CLEAR   top_err_clear,
in one cycle and one cycle either side         iter_err_clear
FENCE waits for the write response of every    top_fence
earlier record
Write to a locked ring register                top_apb
Jobs of several rings in the pipeline          top_b2b_rings, top_errors_mixed
Weighted round robin                           jobq_uplink, top_wrr
Descriptor fields of this release: N from      jobq_uplink, jobq_iterative
bits 3:0, M with bit 10, words 14 and 15
ignored at N of 4 and below and read as
SPAN[8] to SPAN[15] above
ERR_CLEAR with the count read, an error in     jobq_uplink, jobq_iterative
the clear cycle, a saturated COUNT
Work arriving mid-round, weight change         top_wrr_change
between two grants
An LLR run written whole or not at all, and    iter_torn_abort,
counted as written, when an APRIORI job is     iter_torn_read_error
killed while its a-priori stream is starved
EXOKAY taken as OKAY on descriptor fetches,    top_exokay
tile reads, LLR writes and completion records
Layer-permutation mode bit-exact over N, M,    top_permute_n1 to
modulation and lower spans up to the leaf      top_permute_n4
limit, MISSING zero in every PERMUTE record    Scoreboard in every test
PERMUTE and normal jobs back to back with N,   top_permute_mix,
M and modulation changing, the nine parts      top_permute_switch,
wrapping                                       top_b2b_rings, top_errors_mixed
PERMUTE with a zero column, N = M = 1 QPSK     top_permute_corners
and y far beyond the constellation edge
PERMUTE descriptor rules                       top_permute_invalid
Kill of a PERMUTE job after ms_sqrd took its   top_permute_kill
next tile, by a read error and by an abort
PERMUTE with an abort of 32 reads in flight,   top_permute_abort,
output backpressure, reset in mid-traffic      top_permute_backpressure,
and between passes or parts                    top_permute_reset,
                                               top_permute_reset_points
One vector every 4 N cycles in the mode, the   top_permute_rate_n4,
passes of a vector 4 cycles apart              top_permute_rate_n2
Idle cycles of the search when a PERMUTE job   top_permute_switch
follows a normal job
N in bits 3:0, M with bit 10 and SPAN[8] to    top_validity, iter_validity
SPAN[15] decoded, the range of this release
refused, SPAN[8] to SPAN[15] ignored, release
1.1 descriptors unchanged
Error log cleared by the count read, a newer   top_log_clear, iter_random_1
error kept, and a named count of 0             to 3
Vector store filled run by run in any order    top_reverse_fill,
of runs, a read error on a run not landed      iter_reverse_fill,
while earlier symbols launch                   top_late_run_error
Every LLR bit-exact over N 1 to 4, M 9 to 16,  top_sweep_wide_n1 to
every modulation and spanning vectors up to    top_sweep_wide_n4
64 leaves
One vector every 4 cycles at N = 4, M = 16     top_throughput_wide
under random read latency and reordering
Vector store at 16 ports filled in reverse     top_reverse_fill_wide,
run order, a read error on a run not landed    top_late_run_error_wide
Abort with 32 reads in flight at 16 ports      top_abort_wide
N 5 to 8 and M 9 to 16 judged by the limits    top_validity
of the build, M above 16 with bits 7:4 below
N refused
=============================================  ================================

3.2 Cover Points
----------------

The bound port checker and the covergroups of the sequences of section 2.18
cover the events in the following table. The sequences also check that
their own bins were hit. A covergroup in the top samples every completion record by N, M,
modulation, leaf count (1, 2 to 15, 16 to 63, 64, per pass for a PERMUTE
job), status, ring, RB count and PERMUTE, with the crosses N by M, N by
modulation, modulation by leaf count, PERMUTE by N and PERMUTE by
modulation.

=======================  ======================================================
Cover point              Event
=======================  ======================================================
cg_descriptor            Each case of top_validity, SPAN[8] to SPAN[15] set on
                         a good job, a release 1.1 descriptor
cg_wide_job              An OK job of each M from 9 to 16, of each N and of
                         each modulation over more than 8 ports
cg_fill_order            A tile landed in reverse run order and one in any
                         other order, each with 8 ports or fewer and with more
cg_log_clear             A clear emptied by 0, emptied and partial, and a newer
                         error before, in and after the clear cycle
cg_fill                  A tile returned in full reverse run order, and a late
                         run failed while its tile launched
cg_iter_ports            A job completed OK with SPILL, RELOAD, APRIORI and
                         STREAM_OUT, each over up to 8 ports and over 9 to 16
cg_iter_validity         Probes of iter_validity_flags by kind (over 8 ports, over 4
                         layers, PERMUTE, stream flags off ring 0) and by
                         flag set, each OK or INVALID
c_aw_stall, c_w_stall,   A valid held against a low ready on AW, W and AR,
c_ar_stall, c_b_stall    and BREADY waiting for a response
c_partial_strobes        A write beat with partial strobes
c_write_to_page_end      A write burst ending on a 4 KB boundary
c_read_to_page_end       A read burst ending on a 4 KB boundary
c_read_error             A read beat with SLVERR or DECERR
c_read_error_mid_burst   An error on a beat other than the last
c_write_error            A write response with SLVERR or DECERR
c_irq                    A rising edge of irq
c_apb_error              An APB access answered with PSLVERR
=======================  ======================================================

3.3 Mutants
-----------

dv/mutants/draw.sh draws one-line faults on RTL lines chosen with shuf, half
in control logic (conditions, comparisons, flags) and half in data logic
(signs, constants, bitwise operators, shifts, dropped terms), with a limit on
the faults of a class per unit. A later draw only adds rows, and takes only
lines whose text is unique in their file and not yet in the table, because
the runner finds a moved line by its text. Each row of dv/mutants/table.rst
names the test that must fail on the fault, reads eqy for a fault proved
equivalent by an eqy script in dv/mutants/proofs, or reads waived. At most
two rows may be waived, each with a reason in the table. The faults are
deliberate test bugs, applied to copies and never to the product.

A default draw takes every RTL file except those of the iterative build
only. ``draw.sh --iterative`` takes exactly the logic of the iterative build:
the files that only that build holds (ms_top_iterative.v, ms_llr_apri.v,
ms_llr_apri_in.v, ms_llr_apri_unpack.v, ms_rot_spill.v, ms_pack_stream.v),
and in ms_rot.v, ms_rot_issue.v and ms_dma_wr.v the lines of the
``ITERATIVE != 0`` generate blocks, the lines that name the spill, reload or
a-priori logic, and the lines that continue such a statement. Its faults in
ms_rot and ms_dma are given iter_spill_reload, and the others
iter_decoder_stalls. ``draw.sh --changed REV`` takes only the lines that
were added or changed since revision REV, in the files of either build, and
gives its faults top_permute_mix, or jobq_uplink in ms_jobq.

dv/mutants/run.sh first runs every named test on an unchanged copy. It then
applies each fault to its own copy of the repository, elaborates every build
whose file list holds the file, so that a line generated only with
ITERATIVE = 1 is elaborated too, and runs the named test. A failed test, a
failed assertion or the cycle watchdog is a kill. A wall-clock time-out is
not, and neither is a run whose testbench never printed its first line,
which is how a build error of the simulator shows. A row that reads eqy is
proved instead: its script compares the faulty copy with the unchanged RTL,
and only a completed proof of equivalence counts. ``make mutants`` runs
every row with one job per core and fails on a survivor that is not waived,
a test that fails without its fault, a time-out, a fault that does not
build, a row whose line is gone and more than two waivers.

The table holds 72 rows, 37 of them in control logic. The first draw gave
M01 to M30, a second draw added M31 to M34, and a third draw (``draw.sh
--iterative 10 3 2``, seed 3, at most two faults of a class per unit) added
M35 to M44 from the iterative build, five of them in control logic, as listed
in the following table. The fifth draw (``draw.sh --changed e6a2eab 12 5 1``)
added M56 to M65 over the lines of the descriptor fields, the error log clear
by count and the run-by-run vector store. M60, which survived rot_unit, is
proved equivalent by eqy (muleshoe-lsd Mutants, section 1). Rows leave the
table only when their lines are gone: M04, M06, M17 and M26 with the first
rewrites, M13, M49 and M65 with the rewrite of ms_sqrd for 16 ports and 8
layers, M27 with that of ms_rot_issue.v, M50 with the side-by-side reads of
the decomposition store, M56 and M61 when the run handover of ms_dma moved
into ms_dma_runs.v, and M64 when ms_tile_own began to count each run pulse in
the half that it names.

A sixth draw (``draw.sh --changed 2a5cdd7 12 6 1``, seed 6, at most one fault
of a class per unit) took the lines that the 16-port stores, the
decomposition and rotation of 8 layers over 16 ports and the two-half vector
fill changed, and gave M66 to M75, five of them in control logic, each run
against the unit test of its unit (jobq_uplink, dma_uplink, dma_iterative,
tile_random, sqrd_unit, rot_unit, pack_uplink). All ten were killed.

A seventh draw (``draw.sh --changed da1656e 12 7 1``, seed 7) took the lines
that the search of eight layers changed and gave M76 to M84, five of them in
control logic, each run against the unit test of its unit (span_unit,
llr_uplink, pack_uplink, rot_unit, jobq_uplink). All nine were killed.

=====  =====================  ======================  =====================
Fault  Location               Change                  Test
=====  =====================  ======================  =====================
M35    ms_llr_apri_in.v       Frame-done slot match   iter_decoder_stalls
                              inverted
M36    ms_llr_apri.v          Group-0 stage-1 enable  iter_decoder_stalls
                              taken on any valid
M37    ms_dma_wr.v            Spill source pick       iter_spill_reload
                              inverted
M38    ms_dma_wr.v            Spill end of the job    iter_spill_reload
                              pair inverted
M39    ms_pack_stream.v       TLAST beat count test   iter_decoder_stalls
                              inverted
M40    ms_pack_stream.v       Emitted beat added to   iter_decoder_stalls
                              the byte count
M41    ms_llr_apri.v          Saturated term loses    iter_decoder_stalls
                              its sign bit
M42    ms_pack_stream.v       Room test subtracts     iter_decoder_stalls
                              the vector bytes
M43    ms_llr_apri.v          Level sum drops its     iter_decoder_stalls
                              fourth term
M44    ms_rot_issue.v         APRIORI flag ORed with  iter_spill_reload
                              the not-EMPTY term
=====  =====================  ======================  =====================

The third draw was first run with ``make mutants JOBS=1`` on the shared
build machine, in 8 minutes 41 seconds: 37 rows were killed, M10 and M34
were waived and M36 survived. M34 was then proved equivalent by
dv/mutants/proofs/M34.eqy (about three minutes with four jobs), which
freed a waiver for M36. The same proof with the pointer reset to one instead
fails.

Every fault of the third draw except M36 was killed by the test drawn for
it. M35 and M42 stop the a-priori frames or the extrinsic beats, so the ring
stays full until the testbench check fires, M37, M38 and M44 break the
spilled context or the job end, and the others change an extrinsic beat or a
CLIPPED count that the scoreboard compares with the model.

The layer-permutation mode moved the lines of M11 into ms_jobq_ring.v and
those of M27, M31 and M44 into ms_rot_issue.v, and their Location now names
the new file. Every other row kept its text in its own file. A fourth draw
(``draw.sh --changed f64aa10 12 4 1``, seed 4, at most one fault of a class
per unit) took only the lines that the mode added or changed, and added M45
to M55, six of them in control logic, as listed in the following table.
ms_llr had no changed line for a data fault, so the draw gave 11 of the 12
rows asked for.

=====  =====================  ======================  =====================
Fault  Location               Change                  Test
=====  =====================  ======================  =====================
M45    ms_rot_issue.v         R records spilled       iter_spill_reload
                              after the first symbol
M46    ms_jobq_ring.v         Ring abort never        jobq_uplink
                              entered
M47    ms_llr.v               Layer order takes the   top_permute_mix
                              non-matching position
M48    ms_span.v              Root cross on every     top_permute_mix
                              layer but the root
M50    ms_tile.v              Q^H part select         top_permute_mix
                              inverted
M51    ms_rot_issue.v         Vector index counts     top_permute_mix
                              down
M52    ms_jobq_ring.v         Reset constant two      eqy
                              bits wider
M53    ms_span.v              Root cross for every    top_permute_mix
                              normal vector
M54    ms_sqrd.v              Part record ANDed with  top_permute_mix
                              the kill flag
M55    ms_tile_own.v          Part fill taken         top_permute_mix
                              without its done pulse
=====  =====================  ======================  =====================

The fourth draw gave its faults top_permute_mix, and those of ms_jobq
jobq_uplink. M45 changes the R spill of the iterative build, which the
uplink build never runs, so it survived top_permute_mix and was given
iter_spill_reload, where the spill checker fails on it. M52 widens the reset
value of the incremented ring index by two zero bits, which the assignment
cuts off again, so it survived jobq_uplink. dv/mutants/proofs/M52.eqy proves
it equivalent to the unchanged ms_jobq_ring, and the same proof with the
reset value set to two instead fails. The other nine were killed by the test
drawn for them, by a MISSING count, a checker of ms_span, ms_sqrd, ms_rot or
the decomposition store, or a status that the job queue testbench did not
expect.

M50 has since left the table, because its line went when the read select of
the decomposition store was rebuilt for reads of several parts side by side.
The outcome of the table as it stands is given in the following table, and
the CI run of ``make mutants`` repeats it.

========  =====  ==============================================================
Outcome   Rows   Faults
========  =====  ==============================================================
Killed    58     Every row not listed below
Proved    3      M34, M52, M60
Waived    2      M10, M36
========  =====  ==============================================================

Every row that its draw gave a top-level test was later run against the
unit tests of its unit, shortest first, and then against one or two
top-level tests shorter than its own. It now names the first of them that
killed it, so that make mutants runs each fault against the shortest test
that kills it. 41 rows moved to a unit test in this way, as listed in the
following table, and the Test columns of the draw tables above keep the
tests that the draws gave.

==============  ==================================
Test            Rows
==============  ==================================
dma_uplink      M02, M05, M07, M08, M28, M29, M32
dma_iterative   M16, M37, M38
jobq_uplink     M03, M09, M15, M25
llr_uplink      M01, M12, M21, M47
llr_iterative   M41, M43
llr_apri_in     M35
pack_uplink     M20, M22, M23
pack_iterative  M39, M40, M42
rot_unit        M31, M51
rot_iterative   M44, M45
span_unit       M14, M33, M48, M53
sqrd_unit       M30, M54
tile_random     M55
==============  ==================================

M24 keeps top_pages, because its fault changes only the carry of a read run
across a 4 GB boundary, and neither unit test of ms_dma nor top_fetch_error
or top_read_error failed on it. The rows already on a unit test (M11, M18,
M19 and M46) keep theirs.

With the fourth draw, ``make mutants JOBS=3`` ran the whole table on the
shared build machine in 10 minutes. The proof of M34 took 6 minutes 34
seconds of it, that of M52 about a minute, and each simulated fault less
than half a minute. The proof of M34 then split ms_llr into about 6,250
partitions and took 878 seconds of CPU time. Its script now joins the
matched nets, which leaves about 1,200 partitions and took 328 seconds,
and the same script still fails with the pointer reset to one instead.

Nine faults survived the tests first named for them. Their resolutions are
listed in the following table.

=====  ======================  ================================================
Fault  Change                  Resolution
=====  ======================  ================================================
M02    dma_wr_busy inverted    Killed by top_b2b_rings. An INVALID job writes
                               no LLR, so the inverted flag holds its
                               completion until the watchdog fires. The jobs
                               of top_pages always have writes in flight when
                               they end.
M11    Arbiter state taken     Killed by jobq_uplink, which checks the ring of
       without a grant         48 grants against weighted round robin.
                               top_wrr, added later, checks the grant order
                               too and was not run against this fault.
M18    Marker runs two groups  Killed by llr_uplink, whose checker requires
       instead of four         every output 15 cycles after its group 0.
M19    Layer 0 enables all     Killed by llr_uplink, which compares all 32
       eight bits              bits of a vector with the model, unused bits
                               included. ms_pack masks those bits, so no
                               top-level test sees them.
M10    ent_aborted_q reset     Waived. Every entry is written on allocation
       to 1                    before it is read, so the reset value is never
                               seen.
M34    Reset value of          Proved equivalent by eqy, with the submodules
       llr_rec_rd_q 2 bits     of ms_llr as black boxes. The narrower zero is
       wide                    extended to the same value.
M36    Group-0 stage-1 enable  Waived. The three registers it loads are read
       of the a-priori terms   only in the cycle after a group-0 stage-1
       taken on any valid      cycle, which loads them in both versions, so
                               the extra loads are never seen. No proof
                               finished: eqy did not finish partitioning
                               ms_llr_apri behind the stage registers of
                               ms_llr_metric in 11 minutes, and a
                               k-induction of depth 3 on the Yosys
                               equivalence miter did not finish in 15
                               minutes.
M45    R records spilled       Killed by iter_spill_reload, whose spill
       after the first symbol  checker fails on it. top_permute_mix runs the
                               uplink build, which never spills.
M52    Reset value of          Proved equivalent by eqy. The two extra zero
       ring_fetch_plus_q 2     bits are cut off by the assignment.
       bits wider
M60    Reset value of the run  Survived rot_unit. Proved equivalent by eqy.
       bit of ms_rot_issue     The value holds for one cycle after reset, in
       set to 1                which no issue is open. The same proof fails
                               on a reset value of the symbol counter.
=====  ======================  ================================================

3.4 Not Covered Yet
-------------------

The rule that an error wins over an abort in the same cycle holds at the
slot status inside the block and cannot be checked at the ports, where the
order is free within 8 cycles. top_concurrent takes a job as completed for
FENCE once its record is written, and top_fence checks the record's write
response.

The rule that apri_tready stays low while no frame is owed is checked only
after a reset of the block alone (iter_reset_alone).

The costs of jobs without a tile to run (interface specification, section 8.5)
were measured only by the runs outside the suite of section 2.11. No test of
make test or make regress checks them.

4 Reference Model
=================

The reference model is a bit-exact C99 transaction model of the block,
written from the interface specification and section 5 of the
microarchitecture specification. It is built as a shared library for Python
and compiled straight into simulator runs, where the testbench imports it
through dv/model/ms_model_dpi.svh. Every exported function takes only int,
unsigned int, uint64_t and pointers to them, so fixed-size SystemVerilog
arrays pass as they are. The sources are listed in the following table.

=======================  ======================================================
File                     Content
=======================  ======================================================
ms_model.h               Exported functions and array layouts
ms_model.c               Stage functions, saturation counters, invariants
ms_model_job.c           Sparse memory, read error marks, streams, whole job
ms_model_permute.c       Stage functions of the layer-permutation mode
ms_model_int.h           Rounding, saturation and record field helpers
ms_model_dpi.svh         DPI-C imports for the testbenches
dv/py/ms_model.py        ctypes wrapper, builds the library when stale
=======================  ======================================================

The library is built with
``gcc -std=c99 -O2 -fPIC -shared -o build/model/libms_model.so
dv/model/ms_model.c dv/model/ms_model_job.c dv/model/ms_model_permute.c``. The sources also compile as
C++, which Verilator uses for DPI-C files.

4.1 Stage Functions
-------------------

Each stage function implements one subsection of the arithmetic contract, as
listed in the following table.

=====================  ============================  ==========================
Function               Result                        Microarchitecture section
=====================  ============================  ==========================
ms_model_qr            R record and Q^H, block       5.1 to 5.5
                       exponent as return value
ms_model_qr_full       Also the sigma-row block of   5.3
                       Q^H
ms_model_recip         Guarded reciprocal and lz     5.4
ms_model_rot           Eight y' levels               5.6
ms_model_eps           eps of one level              5.7
ms_model_slice         Point of one rank             5.7
ms_model_level         Point and distance of one     5.7
                       level
ms_model_search        64 slots of symbols,          5.7
                       distances and valid flags
ms_model_llr           Extrinsic LLRs, clip and      5.8
                       miss flags per position
ms_model_detect        QR, rotation, search and      5.1 to 5.8
                       LLRs of one vector
ms_model_qr_root       Decomposition with a forced   5.3
                       root layer (-1 for none)
ms_model_search_root   One PERMUTE pass with the     5.7
                       root cross
ms_model_llr_permute   LLRs of a PERMUTE vector      5.8
                       merged over its passes, in
                       layer order
ms_model_detect\_      Whole PERMUTE detection of    5.1 to 5.8
permute                one vector
ms_model_leaves\_      Leaves per pass, -1 when the  Interface 5.2
permute                spans fail the PERMUTE rules
=====================  ============================  ==========================

ms_model_search computes every slot from its mixed-radix digits, including
slots at or above the leaf count, which are marked invalid. Only valid slots
should be compared with ms_span.

The functions above take the arrays of the 512-bit R record and accept up to
4 layers over 8 ports. Every stage also runs up to 8 layers over 16 ports on
wider arrays and on a wide record that belongs to the model alone (96 words
of one field value each, laid out in ms_model.h), which is not the memory
format of the 8-layer R record. Both sets share one implementation, so a
stage of up to 4 layers over 8 ports gives the same integers through either.
The wide functions are listed in the following table.

=====================  ============================  ==========================
Function               Result                        Microarchitecture section
=====================  ============================  ==========================
ms_model_qr_wide       Wide record, Q^H (8 by 16)    5.1 to 5.5
                       and its sigma-row block,
                       forced root or -1
ms_model_rot_wide      Sixteen y' levels             5.6
ms_model_leaves_wide   Leaf count of 16 spans, -1    5.7
                       when out of range
ms_model_search_wide   64 slots over 16 levels       5.7
ms_model_llr_wide      Up to 64 extrinsic LLRs with  5.8
                       clip and miss flags
ms_model_pack_wide     The LLRs of one vector in     Interface 6.1
                       codeword order, as ms_pack
                       writes them
ms_model_detect_wide   QR, rotation, search and      5.1 to 5.8
                       LLRs of one vector
ms_model_widen_rrec    Wide record of a 512-bit R    5.5
                       record
ms_model_qr_record     R record in the memory        5.1 to 5.5
                       format of N (64 words), Q^H
                       and its sigma-row block
ms_model_pack_record   Memory R record of N from a   5.5
                       wide record
ms_model_unpack\_      Wide record of a memory R     5.5
record                 record of N
=====================  ============================  ==========================

The memory R record is the 512-bit record in words 0 to 15 for N up to 4
and the 2,048-bit 8-layer record for N above 4, with zero in every word
above it. The narrow functions keep their arrays of 8 ports, so a stage
over 9 to 16 ports runs through the wide functions, and the job model and
ms_model_qr_record call the wide core directly.

ms_model_qr_peak gives the largest CORDIC word seen since
ms_model_qr_peak_reset, and ms_model_set_truth_wide sets the transmitted
symbols of 16 levels.

4.2 Job Model
-------------

ms_model_run_job reads a descriptor from the model's memory, applies the
validity rules of the interface specification (section 5.2) with the ring
and the build set by ms_model_set_build, runs every tile and writes the LLR
bytes, the spilled context and the completion record into the same memory.
Bytes never written read as zero. A-priori beats are queued with
ms_model_apri_push and extrinsic beats are taken with ms_model_extr_pop.
After a job, ms_model_job_wrote tells whether the job wrote a byte,
ms_model_job_fail_tile gives the first tile that is never written,
ms_model_job_err_burst lists every burst of the job's reads that holds a
marked beat, and ms_model_job_vector_counts gives the clip and miss counts
of one vector of the job, or reports that the job did not run it. A PERMUTE
job runs N decompositions per subcarrier and N passes per vector, and
writes, streams and counts its vectors as a normal job does.

The descriptor is decoded with N from word 1 bits 3:0, M from word 1 bit 10
and bits 7:4, and SPAN[8] to SPAN[15] from words 14 and 15. The job check
accepts N from 1 to 4 and M from N to 8 unless ms_model_set_job_limits gives
it other limits, up to 8 layers and 16 ports, and the testbench gives it
MS_JOB_MAX_LAYERS and MS_JOB_MAX_PORTS of ms_defs.vh. A PERMUTE job is
refused above 4 layers or 8 ports at any limits. A job of up to 4 layers
reads its y and H words for every M up to 16 by the layout of the interface
specification (section 6.1) and never reads the spans of levels 8 to 15.
Spill and reload lay the context out by N: 12 R records of 64 bytes and 168
y' records of 32 bytes from 768 in a tile of 6,144 bytes for N up to 4, and
R records of 256 bytes and y' records of 64 bytes from 3,072 in a tile of
13,824 bytes above.

The read bursts are formed as the interface specification describes them:
each run is read as whole 32-byte beats from its first beat, cut at 16 beats
and at every 4 KB boundary. A tile's runs are the H block, the noise word and
the 14 y runs, or on reload the R records and the y' records. A burst's
response is that of its first marked beat.

When the timing of the block decides the outcome, the model writes every
byte that may be written and reports the upper bound of the counts. A
testbench can check a failed job as listed in the following table.

===============  ==============================================================
Status           What the model guarantees
===============  ==============================================================
OK, INVALID      Record and every written byte are exact.
READ_ERROR       Tiles from ms_model_job_fail_tile on are never written. Every
                 other LLR and context byte holds either the model's value or
                 its value before the job. ERR_ADDR and ERR_RESP are one of
                 the bursts from ms_model_job_err_burst. The model's record
                 holds the first of them in tile order (channel reads before
                 vector reads), which is exact when the job has one marked
                 burst. VECTORS, CLIPPED and MISSING are at most the model's.
FRAMING_ERROR    As for READ_ERROR. On an early TLAST the failing tile may
                 hold the vectors whose a-priori LLRs had arrived, which the
                 model writes. ERR_ADDR and ERR_RESP are zero.
Any failed job   Every extrinsic LLR is the model's value or zero. Frames of
                 killed tiles are zero, and every tile has exactly one frame.
===============  ==============================================================

ABORTED and WRITE_ERROR depend on timing alone and are not modelled. The
outcome of a job that has both a read error and a framing error depends on
which is seen first, so tests inject one kind per job.

4.3 Readings of the Specification
---------------------------------

Where the specification leaves a choice, the model takes the readings below.

* Each a-priori term La·SIG2·INVA2 >> 6 is saturated to 21 bits, the terms
  and the metric are summed exactly, and the sum is saturated to 21 bits.
* A STREAM_OUT job sends its LLRs on the extrinsic stream and writes none to
  memory. VECTORS counts the vectors sent.
* A reloaded y' level is bits 19:0 of its word, sign-extended.
* ms_model_llr takes the a-priori LLRs by codeword layer (la[8 n + b]) and
  returns LLRs by position (llr[8 k + b]), as ms_llr sees them.

4.4 Invariants
--------------

The model checks the following on every vector, counts each failure in
ms_model_invariant_errors and prints the first 20:

* the distance of every slot never decreases from one level to the next;
* every slot's distance equals the distance recomputed level by level from
  the real-valued R~ and the slot's symbols, in the contract's arithmetic,
  by code that shares no state with the search;
* slot 0 is valid and equals the successive-cancellation point;
* every vector sends exactly 2N·log2(P) LLRs, the permutation covers every
  layer once, and no LLR byte of a job is written twice;
* no column norm leaves 32 bits, no CORDIC word leaves 22 bits and no e
  leaves 24 bits;
* every pass of a PERMUTE vector passes the checks above, the N
  decompositions of a subcarrier have their root at the last position and
  share EXP, SIG2 and NOISE, and no bit of a PERMUTE vector lacks a
  counter-hypothesis.

With ms_model_set_truth the model also evaluates the transmitted leaf of
every vector and counts, in ms_model_truth_stats, the vectors whose
transmitted leaf saturates the distance or a difference, or is missing from
the list. ms_model_sat_stats counts every saturation of y', e, eps, the
difference and the distance.

4.5 Self-Test
-------------

dv/py/test_model.py checks the model against independent NumPy computations
and py3gpp, and exits nonzero on any failure. It is run with ``make
test-model`` and took 51 seconds of CPU time (61 seconds) on a shared 8-core
machine, of which test_joined_search and test_job_joined take about 5
seconds. Its checks are listed in the following table.

=================  ============================================================
Test               Check
=================  ============================================================
test_recip         Every r from 0 to 32767: lz exact, recip within 2 LSB of
                   2^31 / d (worst 0.99 LSB)
test_slicer        Every eps from -(P + 3) 1024 to (P + 3) 1024 and the 16-bit
                   extremes, for P = 2 to 16: all ranks equal a sort of the
                   PAM points by distance, the larger point first on a tie.
                   eps within 1 LSB of 1024 e / r
test_qr            600 channels of random N, M, modulation and level, some with
                   a zero column: block exponent, column order against a float
                   sorted QR (ties within 1 %), abs(diag R) and R against
                   numpy.linalg.qr, Q^H R against H_ext below -45 dB
test_rot           y' within 0.5 LSB of the float Q^H y
test_search_llr    1,500 vectors of random N, M, modulation, spanning vector,
                   SNR, clip and a-priori LLRs: leaf distances against a float
                   ||y' - R~ x||^2, LLRs and miss flags against a float max-log
                   over the same leaf list, no invariant error
test_gray          Every point of every modulation: the model's bits equal the
                   TS 38.211 section 5.1 formula, which equals py3gpp's
                   nrSymbolModulate
test_single_layer  LLR signs of N = M = 1 QPSK and 16-QAM with full lists equal
                   those of py3gpp's nrSymbolDemodulate
test_ml            The fast exhaustive ML of dv/py/float_ref.py equals the
                   plain distance search
test_job           A 3-RB job: every LLR byte at the interface layout equals the
                   stage functions, completion record, read error (status,
                   burst, untouched tiles), 14 invalid descriptors, spill then
                   reload, extrinsic frames, a-priori of zeros, early TLAST
test_corners       N = M = 1 QPSK with zero and full-scale channels, eps beyond
                   the edge
test_permute_qr    631 forced-root decompositions: root last, shared EXP, SIG2
                   and NOISE, column order against a float version of the
                   rule (ties within 1 %), Q^H R against H_ext in that order
                   below -45 dB, abs(diag R) against numpy.linalg.qr
test_root_cross    492 passes over every modulation and N: every slot against
                   a separate Python reading of the rule, both values of every
                   root bit in each pass, eps far beyond the edge included
test_permute_llr   500 vectors: merged LLRs against a float max-log over the
                   union of the passes' leaf lists, no missing bit,
                   ms_model_detect_permute equal to the stage functions
test_permute\_     3,000 random vectors, zero columns and extreme gains
missing            included: no bit without a counter-hypothesis
test_permute_job   A PERMUTE job against the stage functions, its counts, the
                   three PERMUTE validity rules, SPILL and RELOAD, a read
                   error, a-priori and extrinsic frames
test_maxlog_ref    The float max-log reference against a brute-force sum
test_wide_narrow   150 vectors of up to 4 layers over 8 ports: every wide
                   function equals its 512-bit record counterpart, forced
                   roots included
test_wide_qr       200 channels of N 5 to 8, or N up to 4 over M 9 to 16, some
                   with a zero column: block exponent, column order against
                   the float rule (ties within 1 %), abs(diag R) within
                   4 + 4e-4 abs(diag R) and R against numpy.linalg.qr, Q^H R
                   against H_ext below -45 dB. 24 full-scale channels at 8 by
                   16, 4 by 16 and 8 by 8 whose normalized entries reach
                   4,096: the same checks, and every CORDIC word within 22 bits.
                   Forced roots at N up to 4 over 9 to 16 ports: root last,
                   shared EXP, SIG2 and NOISE, Q^H R below -45 dB
test_wide_rot      150 vectors up to 16 ports, some near full scale: y' within
                   0.5 LSB of the float Q^H y, levels at or above 2N zero
test_wide_search   48 vectors up to 8 layers: every slot's symbols, distance
                   and valid flag equal a separate Python reading of section
                   5.7, and the spanning vector rule over 16 levels
test_wide_llr      300 vectors of 5 to 8 layers with random spans, clip and
                   a-priori LLRs: LLRs, miss and clip flags against a float
                   max-log over the same leaf list with the format's limits,
                   LLRs beyond N Q zero
test_wide_ml       40 vectors each of 8 by 8 QPSK at 16 dB and 8 by 16 QPSK at
                   10 dB with 64 leaves: the float exhaustive max-log over all
                   65,536 candidates against a brute-force sum, the model's
                   hard decision equal to exhaustive ML on at least 90 % of
                   the vectors, and the sign of every bit whose exhaustive
                   LLR exceeds 8 equal to the model's
test_wide_mapping  Bits of 8 by 16, 8 by 8, 4 by 16 and 6 by 11 vectors of
                   every modulation, mapped by py3gpp's nrSymbolModulate and
                   detected noise-free, equal the model's LLR signs in
                   codeword order, and ms_model_pack_wide gives that order
test_job_wide      Jobs at 4 by 16 (2 RBs, 256-QAM, 64 leaves), 2 by 13 and 1
                   by 9 with the limit of 16 ports: every LLR byte at the
                   interface layout equals the wide stage functions, clip
                   and miss counts, no write outside the LLR rows, and an H
                   read error in tile 1 at 16 ports reported at the second
                   burst of the tile's H block
test_descriptor\_  N from word 1 bits 3:0 and M with bit 10: N 5 to 15, M 9
fields             to 31 and M 16 INVALID, word 1 bits 3 and 10 decoded as N
                   and M bits, words 14 and 15 and the spans above 2N ignored,
                   a release 1.1 descriptor unchanged, PERMUTE with M = 16
                   INVALID. With the limit of 16 ports: every N up to 4 with
                   M 9 to 16 valid, N 5 to 15, M 17 to 31 and M below N
                   INVALID, PERMUTE valid at 8 ports and INVALID at 9, 12
                   and 16, limits beyond 8 layers or 16 ports refused
test_record\_      200 decompositions of every shape up to 8 by 16, forced
format             roots included: the memory R record of ms_model_qr_record
                   equal to one packed in Python from the field tables of the
                   specification and the wide record, zero above the record,
                   pack and unpack inverse, and the 512-bit record equal to
                   ms_model_qr's up to 4 by 8
test_context\_     SPILL then RELOAD at 4 by 16, 2 by 11, 6 by 12 and 8 by
by_n               16: every R record and y' record of the image at the
                   offsets of its N against records built in Python from
                   the wide stage functions, nothing written outside the
                   tiles, spill LLRs against ms_model_detect_wide, reload
                   equal to the spill from the model's image and from the
                   image written back, a changed image giving other LLRs,
                   and a context read error in the last tile
test_job_limits    M 9, 12 and 16 at N 1 and 4 with each flag set refused at
                   8 ports and taken at 16, N 5 to 8 refused at 4 layers and
                   taken at 8, PERMUTE above 8 ports or 4 layers refused at
                   every limit, stream flags off ring 0 refused
test_joined\_      160 vectors of 5 to 8 layers over up to 16 ports and every
search             modulation, with spans at random, on levels 8 and above
                   alone, below 8 alone and across level 8, zero columns and
                   y' far beyond the edge included: every slot against a
                   Python reading of section 5.7 with the slicer by its
                   formula, distances recomputed from R~ never decreasing
                   from level to level, one leaf per vector replayed through
                   ms_model_level, slot 0 the SC point, the valid leaves
                   distinct, and the LLRs, clip and miss flags in codeword
                   order against a Python reading of section 5.8, exactly
                   N Q of them
test_job\_joined   Uplink jobs at 8 by 16 (256-QAM, 64 leaves on levels 8 to
                   13), 5 by 7 (2 RBs) and 7 by 9 (64-QAM, 8 by 8 on levels
                   6 and 7), with SPAN 3 above level 2N, and iterative jobs
                   with APRIORI and STREAM_OUT at 8 by 16 (QPSK, 2 RBs) and 6
                   by 12 (256-QAM). Every LLR byte or extrinsic LLR against
                   the Python search and LLR steps on the model's own
                   decomposition and rotation, CLIPPED and MISSING, N Q bytes
                   written per vector and none between the rows, frames of
                   21 N Q beats with TLAST on the last, and a frame with
                   TLAST one beat early or late ending the job with
                   FRAMING_ERROR, the late one with its extra beat dropped
=================  ============================================================

In test_wide_ml the model detected all 80 vectors as exhaustive ML did and
agreed on all 1,280 strong signs.

test_joined_search and test_job_joined hold a second model of the search and
LLR steps, written in NumPy from sections 5.7 and 5.8 of the microarchitecture
and sharing no code with the C model. It takes the decomposition and y' from
the C model, which test_wide_qr and test_wide_rot check against NumPy. Every
check of the two tests failed once with its expectation reversed, and each of
three faults planted in a copy of the model was found: the a-priori term
summed over four layers only, the permutation cut to 2 bits in the job, and e
off by one on levels 8 and above.

Vectors in test_search_llr whose MMSE bias reaches 2^20 - 1 are skipped
(25 of 1,500, all at low SNR with 64- or 256-QAM), because the contract
saturates the bias there and the float reference does not.

5 Accuracy
==========

dv/py/accuracy.py measures the fixed-point model against floating-point
exhaustive ML and against the float reconstruction of H_ext, in the normal
mode and in the layer-permutation mode. It runs outside CI with ``make
accuracy`` (``python3 dv/py/accuracy.py``), and ``make accuracy-layers8`` runs
the 8-layer cases of section 5.5 alone. The BER cases of sections 5.1 and 5.4
took 9 minutes with three threads on a shared 8-core machine, and the other
sections give the command and run time of their own figures. A case is named
by its layers and ports (N x M). In CI only test_wide_ml of the self-test
(section 4.5) compares the model with exhaustive ML at 8 layers.

5.1 Bit Error Rate
------------------

Each case has 20,000 vectors with i.i.d. Rayleigh channels of unit variance
per entry, uniform NR symbols of unit energy and complex Gaussian noise of
variance sigma^2 per receive sample. The SNR is 1/sigma^2. H and y are
quantized to 16 bits at 2048 sample units per unit amplitude, and the noise
word is formed from sigma in the same units. The SNR at which exhaustive ML
(every one of the 65,536 candidate vectors) gives a BER of 1e-2 is found by
bisection on the same vectors. The model then detects them at that SNR with
clip level 127, and a bit is decided as 1 when its LLR is negative. The
results are listed in the following table.

===========  ===============  ======  =======  =======  =======  =====  ======
Case         Spanning vector  Leaves  SNR      ML BER   Model    Ratio  Target
             (level 0 first)          (dB)              BER
===========  ===============  ======  =======  =======  =======  =====  ======
4x4 16-QAM   1 1 2 2 2 2 2 2  64      12.81    0.00982  0.01066  1.085  met
2x2 256-QAM  1 1 8 8          64      30.16    0.01003  0.00998  0.995  met
===========  ===============  ======  =======  =======  =======  =====  ======

The spanning vectors were chosen from a few candidates with 64 leaves. For
4x4 16-QAM, 1 1 1 1 2 2 4 4 missed the target (ratio about 1.22), because a
branch of two at every level below the top two keeps the transmitted leaf
more often than four branches at the top layer alone.

The transmitted leaf was checked on every vector with ms_model_set_truth.
The counts are listed in the following table.

============  ========  =======  ==========  ==========  ==========
Case          Vectors   In list  Distance    Difference  Largest
                                 saturated   saturated   distance
============  ========  =======  ==========  ==========  ==========
4x4 16-QAM    20,000    19,440   0           0           53,740
2x2 256-QAM   20,000    19,511   0           0           87,721
============  ========  =======  ==========  ==========  ==========

No transmitted leaf saturates its distance, so the distance format of section
5.7 of the microarchitecture holds at both operating points.

5.2 Reconstruction Error
------------------------

10,000 channels of each case (4 layers over 8 ports, 4 over 16 and 8 over
16) are built as U S V^H with random unitary U and V and singular values
spread evenly on a log scale from 1 down to 1/c, with c drawn log-uniformly
from 1 to 1,000 (the first ten at 1,000). The peak sample is 2^8 to 2^14.5,
the SNR 0 to 30 dB, and the modulation cycles through all four.
ms_model_qr_wide gives R and the whole Q^H, and the error is
||[Hn; sn I] P - Q R|| / ||[Hn; sn I]|| (Frobenius norms, P the model's
column order) against the normalized input of the contract. The figures
below come from ``python3 dv/py/accuracy.py --skip-ber --survey 0``, which
took 74 seconds. The results are listed in the following table, with the
largest CORDIC word of each case.

====  ========  ===========  ========  ==========  ========  =======  ======
Case  Channels  Condition    Worst     99.9th      Mean      CORDIC   Result
                numbers                percentile            peak
====  ========  ===========  ========  ==========  ========  =======  ======
4x8   10,000    1 to 1,000   -57.9 dB  -60.3 dB    -68.1 dB  431,694  met
4x16  10,000    1 to 1,000   -57.5 dB  -59.1 dB    -66.9 dB  431,694  met
8x16  10,000    1 to 1,000   -55.9 dB  -57.9 dB    -65.0 dB  431,700  met
====  ========  ===========  ========  ==========  ========  =======  ======

The target is -45 dB in every case. The 4x8 figures equal those of release
1.1, because the widened model gives the same integers. The largest word is
a Q-part word (2^18 times the CORDIC gain). The full-scale channels of
test_wide_qr reach 610,820 in the H part, against the 22-bit limit of
2,097,151.

The error is measured against the normalized input, so the quantization of H
to 16 bits and of the normalized entries to integers is not part of it.

5.3 y' Width at 256-QAM
-----------------------

An earlier contract saturated y' to 18 bits, which 256-QAM with two or more
layers exceeds (3 % of the vectors at 4x8 and 30 dB, with a BER floor of
about 1.7e-3). y' is now 20 bits wide (sections 5.6 and 5.7 of the
microarchitecture). The run counts, over 5,000 vectors of each case at 30 dB,
the vectors with a saturated y' level and the model's BER with 64 leaves, as
listed in the following table.

============  =========  =========
Case          Saturated  Model BER
============  =========  =========
2x2 256-QAM   0.00 %     0.01057
4x4 256-QAM   0.00 %     0.00114
4x8 256-QAM   0.00 %     0.00000
============  =========  =========

5.4 Layer-Permutation Mode
--------------------------

The vectors of section 5.1 are detected again in the layer-permutation mode
(interface specification, section 8.4) at the same SNR and clip level. Every
pass takes the root cross on its two top levels and the lower spans below
it, chosen so that a pass stays within 64 leaves. The results are listed in
the following table.

===========  ===========  ======  =======  =======  =====  ======
Case         Lower spans  Leaves  ML BER   Model    Ratio  Target
             (level 0     per              BER
             first)       pass
===========  ===========  ======  =======  =======  =====  ======
4x4 16-QAM   3 2 2 1 1 1  60      0.00982  0.01006  1.024  met
2x2 256-QAM  3 1          51      0.01003  0.01024  1.022  met
===========  ===========  ======  =======  =======  =====  ======

On a separate set of 5,000 vectors per case, the chosen spans gave ratios of
1.018 and 1.027, and seven other lower spans of 60 leaves for 4x4 16-QAM
(2 2 3 1 1 1 and 1 1 2 2 3 1 among them) and three others for 2x2 256-QAM
gave 1.016 to 1.038, so the choice matters little.

The LLRs are compared with floating-point exhaustive max-log LLRs of the same
vectors. The float LLR of a bit is the smallest ||y - H s||^2 over the
candidates with the bit at 1, less the smallest over those with the bit at 0,
divided by sigma^2. The model's LLRs are divided by 4 (interface
specification, section 6.3), and both are limited to 127/4 = 31.75. The
absolute difference over every bit of every vector is listed in the following
table, with the normal mode of section 5.1 for comparison.

===========  =======  =========  ===============  ==========================
Case         Mode     Mean       99th percentile  Bits without a
                                                  counter-hypothesis
===========  =======  =========  ===============  ==========================
4x4 16-QAM   Normal   2.34       22.3             Not counted
4x4 16-QAM   Permute  0.47       9.8              0 of 320,000
2x2 256-QAM  Normal   1.33       23.6             Not counted
2x2 256-QAM  Permute  0.15       4.3              0 of 320,000
===========  =======  =========  ===============  ==========================

The normal mode gives a bit without a counter-hypothesis the clip level,
whatever its float LLR. In the mode no transmitted
leaf saturated its distance or a difference in any of the 80,000 and 40,000
passes, and the model reported no invariant error.

5.5 Eight Layers of QPSK
------------------------

Exhaustive ML is feasible for 8 layers of QPSK (65,536 candidate vectors), so
the run also measures 8x8 and 8x16 QPSK with 64 leaves, in the same way as
section 5.1 and on 20,000 vectors per case. The SNR of each case is bisected
within a bracket of 10 dB around it. The mission states no accuracy figure
for 8 layers, so the ratios are reported as measured and not held to a bound.
Both cases take SPAN 1 on levels 0 to 9 and 2 on levels 10 to 15, which
branches on the first three layers searched. The figures come from ``make
accuracy-layers8``, which took 7.2 minutes of CPU time for 8x8 and 10.3
minutes for 8x16 (11 and 15 minutes on a shared and heavily loaded 8-core
machine, one case per process with ``--wide-case``). They are listed in the
following table.

=========  ======  =======  =======  =======  =====
Case       Leaves  SNR      ML BER   Model    Ratio
                   (dB)              BER
=========  ======  =======  =======  =======  =====
8x8 QPSK   64      0.69     0.01004  0.01644  1.637
8x16 QPSK  64      -3.73    0.00992  0.01227  1.237
=========  ======  =======  =======  =======  =====

An earlier run of 4,000 vectors per case gave ratios of 1.598 and 1.191. On a
separate set of 2,000 vectors of 8x8 QPSK this spanning vector gave a ratio
of 1.68, against 1.86 and 2.06 for two others of 64 leaves that branch lower
and 2.09 for 16 leaves on the top four levels. The counts of the transmitted
leaf and the LLRs against the float exhaustive max-log (section 5.4) are
listed in the following table.

=========  =======  ==========  ==========  ========  ==========  ===========
Case       In list  Distance    Difference  Largest   Mean LLR    99th pct.
                    saturated   saturated   distance  difference  LLR
                                                                  difference
=========  =======  ==========  ==========  ========  ==========  ===========
8x8 QPSK   17,715   0           0           254,945   7.26        25.7
8x16 QPSK  17,507   0           0           232,283   9.93        26.9
=========  =======  ==========  ==========  ========  ==========  ===========

The transmitted leaf never saturated its distance or a difference, and the
model reported no invariant error. Other slots reached the distance limit
548 times in the 8x8 case and 23,980 times in the 8x16 case, which runs at
the lower SNR.

6 Formal Proofs
===============

``make formal`` proves the three properties that simulation misses most
easily: the slicer's rank order, exclusive ownership of the tile store parts
and runs, and the order of completion records. Each proof runs SymbiYosys on a
small harness in formal/ that drives the unit from free inputs, keeps a
reference model of its own beside it and checks one expression per assertion.
Every proof is unbounded (k-induction or PDR), so none of them states a depth.
own_runs_cover is no proof but a bounded cover run of depth 12, which shows
that the free inputs of own_runs reach two cases of the vector store (section
6.2). The target fails when SymbiYosys exits with anything but 0 or its status
file does not read PASS, so a failed, undecided, crashed or timed-out proof
(``FORMAL_TIMEOUT``, 900 s per proof) and a cover point not reached never
pass.

The proofs are listed in the following table, with their run times in one
``make formal`` on the 8-core build machine while other jobs shared it.

==============  =================================  ====================  =====
Proof           Design under proof                 Engine                Time
==============  =================================  ====================  =====
slicer          ms_span_slicer                     smtbmc bitwuzla, k=1  1 s
own_halves      ms_tile_own, 2 halves              abc pdr               1 s
own_runs        ms_tile_own, 2 halves of 14 runs   abc pdr               4 s
own_runs_cover  ms_tile_own, 2 halves of 14 runs,  smtbmc bitwuzla,      1 s
                cover points                       depth 12
own_parts       ms_tile_own, 12 parts, takes,      smtbmc bitwuzla, k=2  13 s
                tile drain
tile            ms_tile, RAMs black boxes          smtbmc bitwuzla, k=2  26 s
cmpl            ms_jobq_cmpl                       smtbmc bitwuzla, k=2  78 s
==============  =================================  ====================  =====

slicer, own_halves, own_runs and cmpl took the times of the table in one
series of the six proofs of that time, before the store grew to twelve parts,
and own_parts and tile were measured alone on the twelve-part store. With the
vector filler holding two halves, own_halves, own_runs, own_runs_cover,
own_parts and tile were run again one at a time and took 1, 3, 1, 11 and 28 s.

6.1 Slicer
----------

Two slicer instances share one eps and get two ranks t < t' below the PAM
size P. The modulation, all 16 bits of eps and both ranks are free, so the
proof is exhaustive over every PAM size, every eps value and every pair of
ranks. Distances are taken on the full eps with its 10 fraction bits, as
abs(eps - 1024 x). The assertions are listed in the following table.

===============  ==============================================================
Assertion        Holds for every t < t' < P
===============  ==============================================================
a_inside         Both points are odd and within [-(P - 1), P - 1]
a_distinct       The points of t and t' differ
a_nondecreasing  The point of t is no farther from eps than the point of t'
a_contract       The point of t equals the Schnorr-Euchner rule of the
                 microarchitecture specification, section 5.7
===============  ==============================================================

The P ranks therefore give the P points of the axis in nondecreasing
distance, so the first m ranks are the m closest points. The proof leaves
out the forming of eps from e, the reciprocal and lz in ms_span_level,
which the ms_span unit test compares with the reference model.

6.2 Tile Ownership
------------------

The filler and the drainer of ms_tile_own pulse fill_done, run_done and
drain_done at will, including pulses that the protocol forbids, which the
store must ignore. fill_info is free, and reset can be asserted in any cycle.
own_halves takes the module as the channel store uses it, own_runs as the
vector store does and own_parts as the decomposition store does. In
own_halves a reference rotation counts accepted handovers and keeps the tile
records in fill order. Its assertions are listed in the following table.

================  =============================================================
Assertion         Property
================  =============================================================
a_exclusive       The part offered to the filler is never the part offered to
                  the drainer
a_one_filler      At most one part is FILLING
a_one_drainer     At most one part is DRAINING
a_fill_owned      fill_ready only while the filler's part is FILLING
a_drain_owned     drain_valid only while the drainer's part is DRAINING
a_fill_rotation   The filler's part is the next one in rotation
a_drain_rotation  The drainer's part is the next one in rotation
a_held            FULL and DRAINING parts equal fills minus drains
a_fill_ready      fill_ready exactly while fewer than all parts are held
a_drain_valid     drain_valid exactly while a part is held
a_drain_info      drain_info is the record of the oldest fill not drained,
                  so no tile is lost, duplicated or reordered
================  =============================================================

In own_runs the run pulse also names a half on a free input of four bits,
which may name a half past the last. The reference moves its fill pointer at
each record and keeps, for each half, whether it is given, its record while
it is not drained, and the runs handed over. A half is given from its
record until it is drained with every run handed over. The filler holds the
half at its fill pointer while that half is not given, and the runs not yet
handed over of every given half, so it can hold two halves. A run pulse counts
only in the half it names, once that half's record has been given. A
drain_done before the last run is the kill of a tile during its fill, and the
free inputs reach it. The assertions are listed in the following table.

================  =============================================================
Assertion         Property
================  =============================================================
a_run_exclusive   No run is owned by the filler and the drainer at once, by
                  the store's own half states and run bits
a_filler_runs     The runs that the store gives the filler are those of the
                  reference: every run of the half it fills and the runs not
                  yet handed over of every half whose record it has given
a_drainer_runs    The runs that the store gives the drainer are those of the
                  reference: the runs handed over in its half
a_run_full        drain_runs is the set of runs handed over in the drainer's
                  half
a_fill_ready      fill_ready exactly while the half at the fill pointer is
                  free, so a half drained with runs left stays held until its
                  last run
a_drain_valid     drain_valid exactly while the drainer's half has a record
                  not yet drained
a_drain_info      drain_info is the record of that half
a_fill_rotation   The filler's half is the next one in rotation
a_drain_rotation  The drainer's half is the next one in rotation
a_one_filling     At most one half is FILLING
================  =============================================================

own_runs_cover runs the same harness with two cover points, in cover mode to a
depth of 12 cycles. c_older_runs is a run pulse of the older half while the
newer half's record has been given, and c_killed_runs a run pulse of a half
that was drained with runs left while the filler holds the next half. Both are
reached at step 4.

In own_parts the filler also takes parts at will, with any fill_count. The
reference keeps the drain pointer, the parts held (full or in the drainer's
tile) and the parts taken and not yet handed over, and the fill and take
pointers follow from them. A take counts if it asks for one to four parts and
that many are free, and the oldest tile runs from the drain pointer to its
first part marked PART_LAST, or to its fourth part. The free inputs reach
takes of one part (PERMUTE tiles and tiles of one part), of two and four
parts (wide tiles), takes ahead of earlier parts still open, refused takes,
tiles of one to four parts with a kill on any of them, and drains of whole
tiles. The proof is by induction of depth 2. Its assertions are listed in the
following table.

================  =============================================================
Assertion         Property
================  =============================================================
a_filler_parts    The FILLING parts are exactly the parts taken and not yet
                  handed over
a_kept_parts      The FULL and DRAINING parts are exactly the parts handed
                  over and not yet freed
a_drainer_parts   The DRAINING parts are exactly the parts of the oldest whole
                  tile
a_free_parts      Every other part is FREE, so each part has exactly one owner
a_fill_owned      fill_ready exactly while a part taken is not handed over
a_take_rotation   The take pointer, fill pointer and drain pointer follow the
a_fill_rotation   reference, so no part is skipped or used twice
a_drain_rotation
a_drain_valid     drain_valid exactly while the oldest tile is whole
a_drain_info      drain_info is the record of that tile's last part
a_freed           drain_freed is that tile's part count in the cycle after
                  drain_done, and 0 otherwise
================  =============================================================

The induction also needs three invariants of the store's own registers, which
are asserted beside the properties: the reference stays in range
(a_shadow_range), the span register of a shown tile is its part count
(a_span), and every held part keeps the record of the reference (a_info_kept).
The bound checker holds the same properties as concurrent SVA (a_part_owner,
a_filler_parts, a_held_parts, a_drain_tile, the three rotation assertions,
a_drain_info and a_freed), and adds the rules of the filler that the store
does not enforce: every take is of 1, 2 or 4 free parts (a_take_free), a
normal tile is taken whole and a PERMUTE tile one part at a time
(a_take_tile), and every write and read falls on a part of the side that owns
it (a_q_write_owned, a_r_write_owned, a_q_read_owned and a_r_read_owned, lane
by lane).

The merged ms_tile_own was also proved cycle-equal, by a one-off proof with
abc pdr, to the two modules it replaced (the whole-part module at two parts
and the tile-drain module at nine parts), on every output and every part
state.

The tile proof takes ms_tile whole, with its RAM wrappers as black boxes, and
checks a_fill_ready, a_drain_valid and a_drain_info on the ports of all three
stores, and the internal part counters against each store's rotation. For the
decomposition store it uses the reference of own_parts, with free takes, and
checks the owner of every part (a_dec_owners) and that every read lane selects
at most one part and gives zero for a first part past the last (a_dec_select).
It is proved by induction of depth 2, with the part states, runs and records
of each store tied to its reference by four invariants (a_vec_states,
a_chn_states, a_dec_range and a_dec_info_kept). For the vector store it uses
the run reference of own_runs, with the run half as a free input, and checks
tile_vec_run_full and the run sets of both sides (a_vec_handshake,
a_vec_runs_apart, a_vec_filler_runs and a_vec_drainer_runs). It leaves out the
RAM contents. Whether a filler writes only a part or run it owns, and a
drainer reads only one, is decided outside ms_tile, and the bound checker of
ms_tile checks every write and read in simulation (a_write_run_owned and
a_read_run_owned for the vector store). a_vec_states also ties the vector fill
pointer to the drain pointer and the number of halves whose record is not yet
drained.

6.3 Completion Order
--------------------

ms_jobq_cmpl is proved alone, because ms_jobq around it holds the prefetch
queue, the descriptor check and four 512-bit descriptors. The harness models
the slot table as ms_regs keeps it, and all other inputs are free, among them
dma_end_valid and its tag, dma_wr_busy, dma_rd_busy, ring aborts, slot
status, dma_cmpl_ready and dma_cmpl_resp. Its assumptions are listed in the
following table.

===================  ==========================================================
Assumption           Content
===================  ==========================================================
a_start_slot         A job starts into the next slot in rotation, and only if
                     that slot is free
a_start_index        The jobs of a ring start with consecutive descriptor
                     indices
a_end_once           dma_end_valid names a started job, once
a_done_after_write   dma_cmpl_done follows an accepted record, once
===================  ==========================================================

The assertions are listed in the following table.

===================  ==========================================================
Assertion            Property
===================  ==========================================================
a_record_job         A record is offered only while a started job is pending
a_record_slot        The record carries the slot of the oldest pending job
a_record_ring        It carries that job's ring
a_record_index       It carries that job's descriptor index
a_record_after_end   It is offered only after that job's end was seen
a_one_record         No record is offered while one awaits its response
a_slot_free          jobq_slot_free names exactly the oldest job's slot, in
                     the cycle of its response
a_done_step          DONE changes only on a good response of its own ring, to
                     the record's index plus one
a_done_by_one        After a good response, with the ring's earlier records
                     all written, DONE has advanced by exactly one
===================  ==========================================================

Because a record is always the oldest pending job's and the job is retired
by its response, every started job gets exactly one record, in start order.
Eight further assertions (a_pending_valid, a_end_valid, a_slot_oldest,
a_end_mirror, a_state_legal, a_record_held, a_index_chain and a_clean_chain)
tie the design's state to the harness's and make the set inductive at depth
2. They are proved like the others.

The proof leaves out the rest of ms_jobq: arbitration, the prefetch queue,
descriptor fetch errors and the start itself. Slot rotation and consecutive
indices enter as assumptions here and are checked in simulation by the
ms_jobq checker and by the checker of section 6.4. The record fields other
than slot, ring and index are not checked.

6.4 The Same Properties in Simulation
-------------------------------------

Each property is also a concurrent assertion that runs in every top-level
test. Those not already covered by a unit's own checker are in
dv/checkers/ms_formal_checker.sv, which is bound into ms_span_level,
ms_tile_own and ms_jobq. The mapping is listed in the following table.

=====================  ========================================================
Proof property         Simulation assertion
=====================  ========================================================
Slicer a_inside        a_slicer_inside (ms_formal_checker)
Slicer order, repeats  a_slicer_order: the point of rank t has exactly t points
                       closer to the middle of its eps step (ms_formal_checker)
Slicer a_contract      Slicer sweep of the ms_span unit test against the model
a_exclusive            a_own_exclusive (ms_formal_checker)
Other ownership        a_one_filler, a_one_drainer, a_ready_state,
                       a_fill_rotation, a_drain_rotation, a_held_parts,
                       a_drain_info (ms_tile checker)
Run ownership          a_run_exclusive, a_filler_runs, a_drainer_runs,
                       a_run_full, a_fill_ready, a_drain_valid,
                       a_drain_info, a_fill_rotation, a_drain_rotation,
                       a_one_filling (vector store of the ms_tile checker)
a_record_slot          a_cmpl_oldest, a_free_in_order (ms_jobq checker)
a_record_ring, index   a_record_job (ms_formal_checker)
a_record_after_end     a_cmpl_after_end (ms_jobq checker)
a_one_record           a_cmpl_one_outstanding (ms_jobq checker)
a_done_step            a_done_step (ms_formal_checker)
a_done_by_one          a_done_by_one (ms_formal_checker)
=====================  ========================================================

In simulation the slicer only sees eps >> 10, and the order of the points
does not change inside one such step, so its check at the middle of the
step, where no two points tie, is exact.

6.5 Planted Faults
------------------

Each proof was shown to fail on a one-line fault planted in a scratch copy
of the RTL outside the repository. These are test faults only and no
option of the design. For the listing below each copy ran as a bounded
check with every failing assertion reported (depth 1 for the slicer, 8 for
ownership and 16 for completions). The faults and the failed assertions,
without the strengthening ones, are listed in the following table.

==================  ===================================  ===========================
File                Fault                                Failed assertions
==================  ===================================  ===========================
ms_span_slicer.v    slicer_up takes ~eps_int[0], so a    a_nondecreasing,
                    tie and its side are swapped         a_contract
ms_span_slicer.v    slicer_step = rank >> 1 in the       a_distinct,
                    zigzag                               a_nondecreasing,
                                                         a_contract
ms_tile_own.v       fill_ready = OR of own_fill_here,    a_exclusive, a_fill_owned,
                    ignoring the part state              a_held, a_fill_ready
ms_tile_own.v       own_fill_fire = fill_done, taking    a_fill_rotation,
                    unowned pulses                       a_fill_ready, a_drain_info
ms_tile.v           Channel store drained by             a_drain_valid,
                    rot_vec_drain_done                   a_drain_info, a_fill_ready,
                                                         a_chn_parts
ms_tile_own.v       A vector half freed at its drain     a_fill_ready, a_filler_runs,
                    with runs left                       a_drainer_runs, a_run_full
ms_tile_own.v       A run pulse counted in the half at   a_fill_ready, a_filler_runs,
                    the fill pointer, not the half it    a_drainer_runs, a_run_full
                    names
ms_tile_own.v       Run bits kept when a half becomes    a_fill_ready, a_filler_runs,
                    free                                 a_drainer_runs, a_run_full
ms_jobq_cmpl.v      slot_q - 1 after a response          a_record_slot,
                                                         a_record_ring,
                                                         a_record_index,
                                                         a_record_after_end,
                                                         a_slot_free
ms_jobq_cmpl.v      done_next = index_q + 2              a_done_step,
                                                         a_done_by_one
ms_jobq_cmpl.v      job_ready without end_seen_q         a_record_after_end
==================  ===================================  ===========================

The tie, fill_ready and DONE faults were also run in top_corners, where
a_slicer_order, a_own_exclusive, a_done_step and a_done_by_one failed. The
three faults of the vector store were run against own_runs on the store that
lets the filler hold two halves, and each also failed tile_random (section
2.17). The first also failed the tile proof itself (a_vec_filler_runs, in a
bounded check of depth 5). Each assertion of own_runs, and each of the four
vector assertions of the tile proof and a_vec_states, also failed with its
expectation reversed, and each cover point of own_runs_cover, turned into an
assertion of its negation in own_runs, failed as well.

7 Coverage
==========

Coverage is measured on the Verilator runs of make test. Every test named
in VERILATOR_TESTS (section 2.20) is built under Verilator with line and
user coverage and run on its own seed and plusargs, and make test judges
the run as it judges a simulator run. ``make coverage`` merges the coverage
data of the passing runs with verilator_coverage, and makes any run that
make test has not made. axi_mem_model and decoder_model are not merged,
because they exercise the behavioral models and no RTL.
dv/coverage/report.py then prints line and branch figures for every file of
rtl/ in each build, the cover properties and the covergroup bins. Tests
with the same top, sources and parameters share one build, so the
iterative tests share one model, and a ``-G NAME=VALUE`` plusarg of
dv/tests.mk is applied when the model is built. Everything is written below
build/coverage, and the points never reached are listed in
build/coverage/missed.txt.

The tests of VERILATOR_TESTS together reach every line, branch and cover
property that the runs of all tests of make test reach, so they give the
same line, branch and cover figures as all tests. ``make regress`` runs
every test under Verilator, the long runs of make regress included, and
measures coverage on all of them (COVERAGE_ALL=1). A test added to the suite runs under the simulator
only. It must join VERILATOR_TESTS when it reaches a cover property or a
point that no test there reaches, which make regress shows.

A build or run is kept while the fingerprint of its inputs is unchanged:
every file of rtl/, dv/ and tools/, the top Makefile, the Verilator and C
flags, and the versions of Verilator and the C compiler. A failed build or
run is always made again. make test and make coverage in one CI run
therefore share every Verilator run, and a second make coverage only merges
and reports. The C++ of a model is compiled at -O0, except the evaluation
code of the sqrd_unit model at -O1 (section 2.20), and builds share the
compiled Verilator runtime through ccache where it is installed.

The target fails on a failed build or run, a run that writes no coverage
data, a build without a passing top-level run, an exclusion that matches no
line or no coverage point, a cover property never hit, and a line or branch
total below 90 % in either build. A failed run that dv/known_issues.txt
lists does not fail the target, but its data is left out of the merge.

7.1 Measurement
---------------

Only points in files below rtl/ are counted. The testbench and the bound
checkers are instrumented too, but are filtered out of the figures. A
point reached by any instance in any passing run counts as hit, so the
instances and parameter sets of a module are merged.

A line is a source line of a statement block or of a decision arm, as
Verilator records them. Continuous assignments carry no coverage point in
Verilator, so logic written as ``assign`` is not measured, and files made
only of assignments and instances (ms_top.v, ms_top_uplink.v,
ms_top_iterative.v) have no points. A branch is one arm of a decision: the
true and the false arm of every ``if`` (an absent ``else`` included), the two
arms of every ``?:``, and every case item including ``default``. Toggle and
expression coverage are not measured.

Each build counts the points that its own top-level testbench elaborates,
reached by any passing run. The uplink figures therefore hold the
``ITERATIVE == 0`` arms of the shared files, and the iterative figures hold
the ``ITERATIVE != 0`` arms and the files of the iterative build only
(ms_llr_apri.v, ms_llr_apri_in.v, ms_llr_apri_unpack.v, ms_rot_spill.v,
ms_pack_stream.v). A point of a shared file is counted in both builds.
Points that neither top level elaborates (unit test configurations and the
macro-mapped RAM wrappers) are reported apart and do not enter the checks.

7.2 Exclusions
--------------

dv/coverage/exclusions.txt holds one waiver a line as file, text of the
line and reason. The text must match exactly one line of the file, and
every point that starts on that line is left out. The waivers are listed
in the following table.

=================  ===========================================================
File               Reason
=================  ===========================================================
ms_dma_rdq.v       Default arm of the queue state. The state register is
                   reset and only ever loaded with named states.
ms_sqrd_recip.v    Default arm of the seed table. The 64 seeds enumerate every
                   value of the 6-bit index.
=================  ===========================================================

7.3 Results
-----------

A run of every test of the suite under Verilator on the RTL with the
layer-permutation mode, as make regress now makes it, passed every test. It gave
3,193 of 3,194 lines (99.97%) and 1,447 of 1,451 branches (99.72%) of the
uplink RTL, 3,604 of 3,605 lines (99.97%) and 1,657 of 1,661 branches
(99.76%) of the iterative RTL, with the two exclusions, and 54 of 54 cover
properties. Coverage measured on the Verilator runs of CI (section 2.20) on
the same RTL gave the same figures. The CI run of this version, with the
descriptor fields, the error log clear by count and the run-by-run vector
store, gave 3,267 of 3,268 lines and 1,479 of 1,482 branches of the uplink
RTL, 3,676 of 3,677 lines and 1,687 of 1,690 branches of the iterative RTL,
and 64 of 64 cover properties. The CI run of the version with 16 ports and
the decomposition side of 8 layers, on the Verilator runs of section 2.20,
gave 3,545 of 3,546 lines and 1,667 of 1,672 branches of the uplink RTL,
3,981 of 3,982 lines and 1,893 of 1,898 branches of the iterative RTL, and
75 of 75 cover properties. The larger set of Verilator runs that CI made
before gave one more branch of each build (reached by top_permute_kill) on
the same RTL. The CI run of release 1.0 gave 2,987 of
2,988 lines and 1,343 of 1,347 branches of the uplink RTL and 3,395 of 3,396
lines and 1,549 of 1,553 branches of the iterative RTL. The per-unit tables
below come from an earlier run on the RTL before the release changes (named
widths, registered store read data, the side record of ms_span, the run hold
of ms_pack), and are kept for the split by unit only.

The uplink figures per unit are listed in the following table.

=========  ================  ========  ================  ========
Unit       Lines             %         Branches          %
=========  ================  ========  ================  ========
rtl/lib    53 / 53           100.0     31 / 31           100.0
ms_regs    222 / 223         99.6      97 / 98           99.0
ms_jobq    261 / 261         100.0     123 / 123         100.0
ms_dma     419 / 419         100.0     209 / 209         100.0
ms_tile    68 / 68           100.0     48 / 48           100.0
ms_sqrd    776 / 776         100.0     328 / 329         99.7
ms_rot     222 / 222         100.0     112 / 112         100.0
ms_span    250 / 250         100.0     144 / 144         100.0
ms_llr     283 / 283         100.0     103 / 103         100.0
ms_pack    269 / 269         100.0     104 / 105         99.0
Total      2823 / 2824       99.96     1299 / 1302       99.77
=========  ================  ========  ================  ========

The iterative figures per unit are listed in the following table.

=========  ================  ========  ================  ========
Unit       Lines             %         Branches          %
=========  ================  ========  ================  ========
rtl/lib    53 / 53           100.0     31 / 31           100.0
ms_regs    222 / 223         99.6      97 / 98           99.0
ms_jobq    261 / 261         100.0     123 / 123         100.0
ms_dma     430 / 430         100.0     213 / 213         100.0
ms_tile    68 / 68           100.0     48 / 48           100.0
ms_sqrd    776 / 776         100.0     328 / 329         99.7
ms_rot     313 / 313         100.0     170 / 170         100.0
ms_span    250 / 250         100.0     144 / 144         100.0
ms_llr     558 / 558         100.0     233 / 233         100.0
ms_pack    300 / 300         100.0     126 / 127         99.2
Total      3231 / 3232       99.97     1513 / 1516       99.80
=========  ================  ========  ================  ========

The macro-mapped RAM wrappers, which only the test ram_macro runs, are
reported apart and show their macro choice functions as never reached,
because those run at elaboration.

The points never reached are the same four in both builds, in the run with
the layer-permutation mode as in the CI run of release 1.0, as listed in the
following table.

==================  ====  ===================================================
File                Line  Arm
==================  ====  ===================================================
ms_ram_1r1w.v       65    ``?:`` false arm of the read data select
ms_regs.v           492   ``default`` of the ring register write decode, a
                          write to a ring offset that holds no writable
                          register
ms_pack_beat.v      302   ``else`` of a condition that every run takes
ms_sqrd_recip.v     247   ``?:`` true arm, the saturation of the reciprocal
                          at 65,535, which no test reaches
==================  ====  ===================================================

7.4 Cover Points
----------------

Every cover property of the bound checkers and of the port checker was hit
in the merged data of release 1.1, 54 of 54, in the CI run of the version
with the descriptor fields 64 of 64, and in the CI run of the version with
16 ports 75 of 75. Those of the layer-permutation mode are
c_permute_n1 to c_permute_n4, c_nine_held, c_part_wait, c_part_wrap,
c_normal_to_permute and c_permute_to_normal of ms_sqrd, c_tile_parts,
c_drain_wrap, c_kill_between_parts, c_mode_switch and c_nine_held of
ms_tile, c_permute_tile, c_permute_switch_full_rate and c_pass_no_credit of
ms_rot, c_permute and c_permute_apriori of ms_llr and c_pass_word of the
a-priori input. A cover property in a generate loop is one point in
Verilator's data, so the modes' N and modulation are counted by the
covergroups below. The release points are, among them c_tags_full, c_ar_stall,
c_writes_full, c_read_error and c_write_error of ms_dma,
c_wr_stall and c_stream_stall of ms_pack, c_tile_switch_full_rate,
c_marker_mid_tile, c_no_credit, c_apri_wait and c_spill_stall of ms_rot,
c_y_drop and c_y_no_room of ms_rot_spill, c_marker, c_full_list and
c_back_to_back of ms_span, c_full_wait, c_store_full and c_fill_and_drain of
ms_tile, and the port checker's points listed in section 3.2.

The cover points of the vector store's runs (c_drained_wait, c_kill_mid_fill,
c_runs_together, c_record_with_run, c_record_before_write, c_all_runs_at_once,
c_read_while_filling and c_fill_and_drain of the run checker) came after this
measurement, and so did those of the filler's two halves
(c_record_with_older_run, c_two_halves, c_older_runs_after_next and
c_killed_runs_while_filling). tile_random alone hit each of them under
Verilator, and the merged count over every test has not been taken again.

Every bin of the eight coverpoints of cg_job was hit, and so was every bin
of the crosses N by modulation, modulation by leaf count, PERMUTE by N and
PERMUTE by modulation. The cross N by M hit 27 of 32 bins. The five missing
bins have M below N, which no valid job has. In CI the cross hits 26, because
its bin of N = 3 and M = 2, an INVALID descriptor, is drawn only by
iter_random_3, which runs in make regress. The span checker's covergroups
count every PERMUTE launch by N and modulation (16 of 16 bins in each
build) and every root index 0 to P of each modulation that a valid leaf
carried out of ms_span (34 of 34 bins in each build).

The covergroups of jobs of 9 to 16 ports are cg_wide_job (N, M from 9 to 16
and modulation of OK jobs), cg_fill_order (the fill order by port count),
cg_iter_ports (SPILL, RELOAD, APRIORI and STREAM_OUT jobs above and at or
below 8 ports) and cg_iter_validity (the descriptor check of the iterative
flags at 9 to 16 ports). Since the longest runs that add only covergroup
bins left the Verilator runs of CI (section 2.20), CI counts fewer bins:
the descriptor kinds of top_validity, the crosses of N with M, of
modulation with leaves and of PERMUTE launches with modulation, the SPILL
and RELOAD jobs at 8 ports or fewer of cg_iter_ports and every bin of
cg_iter_validity, which only iter_validity_flags reaches. make regress runs
every test under Verilator and counts them all. Its merged count over every
test has not been taken on this version.
