=====================================
muleshoe-lsd Results
=====================================

1 Synthesis
===========

1.1 Setup
---------

Every figure below comes from synthesis at the ASAP7 slow corner (RVT, SS,
NLDM) with the RAM macros' Liberty files read after the cells, against the
constraints in syn/ms.sdc: one clock of 2,083 ps (480 MHz), 50 ps of setup
uncertainty, and the port budgets of section 1.2. The port delays count from
a virtual clock of the same period, which is ideal in synthesis (section
2.1). RAM wrappers above 4,096 bits are built from fakeram7 macros
(single-port) and fakeregfile macros (one read and one write port), and
smaller ones from flip-flops. Areas include the macros.

The setup slack is the synthesis tool's estimate of the placed design, with
wires, a clock tree and the buffers that layout adds on high-fan-out nets. The
netlist slack times the same netlist with an ideal clock and without those
buffers, so it is lower wherever one register drives many loads. Only the
estimate decides whether a run passes. Section 2 compares both with a routed
unit.

1.2 Port Budgets
----------------

Each unit is synthesized and laid out alone, so the period of a net between
two units is split between the unit that drives it and the units that
receive it. The output delay of the driver and the input delay of each
receiver add up to the period plus a wire allowance of 10%, so units that
meet alone also meet when they are joined. The budgets are given in the
following table, as fractions of the period.

==================================  ===========  ===========
Port                                Output       Input
                                    delay        delay
==================================  ===========  ===========
Unit port, default                  80%          30%
Unit output formed by logic,        f            110% - f
listed below
Block port (apb_*, axi_*,           30%          30%
apri_t*, extr_t*, irq)
==================================  ===========  ===========

A unit output normally leaves a register or a RAM macro and keeps 20% of the
period inside its unit. An output that logic forms after a register, or after
an input of the same unit (a feedthrough), is listed with its own fraction f,
and every unit that receives the net then takes 110% - f as its input delay.
The same port name is used on both sides of a net, so one list serves every
unit. A register output is never listed, and a path that misses between two
registers is fixed in the RTL of its unit. The block's own ports face the
SoC's AXI4 interconnect, APB bridge, decoder and interrupt controller, which
register their side, so each side gets 30% and the route between them the
remaining 40%.

The listed outputs are given in the following table. Each fraction was set
from ``make synth-unit`` runs of the driver and of every receiver at the
parameters of their largest use (section 1.3), so that both sides meet by the
layout estimate.

====================  ====  ==============  ==============  ==========================================
Port                  f     Driver          Receiver        Formed by
====================  ====  ==============  ==============  ==========================================
jobq_ring_abort_done  0.50  ms_jobq         ms_regs         abort done, from regs_ring_abort
jobq_start_status     0.55  ms_jobq         ms_regs         job status, from regs_ring_abort
jobq_slot_kill        0.55  ms_jobq         ms_regs         kill of started jobs, from
                                                            regs_ring_abort
jobq_slot_free        0.50  ms_jobq         ms_regs         completion, from dma_cmpl_done
jobq_ring_done_irq    0.50  ms_jobq         ms_regs         completion, from dma_cmpl_done and
                                                            dma_cmpl_resp
jobq_cmpl_err_valid   0.58  ms_jobq         ms_regs         completion, from dma_cmpl_done and
                                                            dma_cmpl_resp
jobq_cmpl_err_resp    0.60  ms_jobq         ms_regs         dma_cmpl_resp, passed through
llr_apri_busy         0.75  ms_llr_apri_in  ms_jobq         pending and active frame flags
rot_vec_rd_en         0.40  ms_rot          ms_tile         issue decision, from
                                                            tile_vec_drain_valid, tile_dec_drain_valid
                                                            and llr_apri_avail
rot_q_rd_en           0.40  ms_rot          ms_tile         issue decision, as rot_vec_rd_en
rot_apri_next         0.45  ms_rot          ms_llr_apri_in  issue decision, as rot_vec_rd_en
====================  ====  ==============  ==============  ==========================================

The seven outputs of ms_jobq pass an abort or a completion from ms_regs or
ms_dma on in the same cycle, as the interface specification requires, so
they stay feedthroughs and take the low fractions. The read enables of
ms_rot decide an issue from the drain handshakes of ms_tile in the same
cycle. llr_apri_busy could meet at 80%, but layout needs the setup room at
WC for the hold buffers that its outputs ask for at BC (section 2.3).

A net that passes through a unit needs the time of both neighbours and of
the unit between them. Where these add up to more than the period, no split
closes the net and the unit that passes it on must register it. The unit
runs before the last RTL changes found one such net, jobq_start_valid, from
the slot valid register of ms_regs through the start decision of ms_jobq
back into the slot status of ms_regs. ms_jobq now drives it from a
register, as it does the head entry and the fetch error outputs, and ms_tile
and ms_rot register their store read data, drain records and launch
outputs, so none of these is listed.

``make synth`` also reports the worst path between two units of each build.
The synthesis script is given the instance paths of the units (u_top.u_regs,
u_top.g_apri.u_apri_in and so on) and times, for each unit, the worst path
from its registers and RAM macros to the registers and macros of every other
unit, on the netlist of the whole build with an ideal clock and before
layout buffers its high-fan-out nets. No port delay enters these paths, so
they show whether the budgets hold once the units are joined. The summary of
the build gives the worst of them, and the report check fails when no such
path was timed.

1.3 Builds and Units
--------------------

``make synth`` synthesizes each build flat at the default effort. The high
effort builds a second netlist beside the first, and at that effort the
uplink build peaked at 23,145 MB and the iterative build ran out of the
machine's 24 GB, both measured before the RAM wrapper dropped
fakeregfile_128x64. At the default effort the builds peak at 13,347 MB and
14,087 MB. ``make pnr`` synthesizes each unit at the high effort before its
layout, at the parameters of its largest use (section 2.1). The synthesis
tool gives up any slack beyond the constraint for area, so a met run shows
only a few picoseconds.

The two builds are listed in the following table, as ``make synth`` gave
them.

==========================  =======  =======  =========  =========  ======
Target                      Slack    Netlist  Area       Cells      Macros
                            (ps)     (ps)     (um^2)
==========================  =======  =======  =========  =========  ======
synth (ms_top_uplink)       +15      -2599.7  399,734.3  1,933,002  285
synth (ms_top_iterative)    +50      -2479.6  436,731.2  2,084,908  355
==========================  =======  =======  =========  =========  ======

The uplink build holds 212 fakeregfile_64x64, 36 fakeram7_64x256, 21
fakeregfile_32x46 and 16 fakeram7_256x32 macros. The iterative build adds
the macros of its spill and stream paths, for 268 fakeregfile_64x64 and 35
fakeregfile_32x46.

The units are listed in the following table, from the synthesis stage of
``make pnr``.

=================================  =======  =======  =========  =========  ======
Unit                               Slack    Netlist  Area       Cells      Macros
                                   (ps)     (ps)     (um^2)
=================================  =======  =======  =========  =========  ======
ms_regs                            +48      +132.2   1,864.2    11,018     0
ms_jobq                            +1       -118.8   2,497.9    16,753     0
ms_dma                             +35      +48.1    6,572.6    35,591     14
ms_tile                            +15      -53.2    90,639.5   56,326     148
ms_sqrd                            +8       -2529.3  154,410.4  803,765    116
ms_rot                             +1       -205.4   16,274.5   94,169     15
ms_span                            +4       -317.8   91,687.5   618,158    0
ms_llr_apri_in                     +49      -259.4   12,511.3   9,645      48
ms_llr                             +6       -236.9   52,518.4   389,125    0
ms_pack                            +20      -38.8    6,257.8    34,490     14
=================================  =======  =======  =========  =========  ======

The macros of the units are the 96 fakeregfile_64x64 of the vector store,
the 16 fakeram7_256x32 of the channel store and the 36 fakeram7_64x256 of
the decomposition store in ms_tile, the 116 fakeregfile_64x64 of the two
list RAMs and the result buffer of ms_sqrd, the fakeregfile_32x46 of the
queues of ms_dma and ms_pack, the y' and R records of the spill buffer of
ms_rot (7 fakeregfile_32x46 and 8 fakeregfile_64x64), and the 48
fakeregfile_64x64 of the a-priori frame buffer. The RAM wrapper never takes
fakeregfile_128x64 (section 2.3).

The worst path between two units of each build, as ``make synth`` reports
it (section 1.2), is given in the following table. It is timed on the
netlist before layout buffers it, like the netlist slack.

==========================  =======================================  =======
Target                      Path                                     Slack
                                                                     (ps)
==========================  =======================================  =======
synth (ms_top_uplink)       u_regs (slot_kill_q) to                  -22.8
                            u_dma.u_rd.u_chn.rdq_page_q
synth (ms_top_iterative)    u_rot.g_spill.u_spill.u_out_reg          -1234.0
                            (skid_out_data_q) to
                            u_dma.u_wr.g_spill.u_spill.wq_max_q
==========================  =======================================  =======

In the iterative build the path runs from the end flag of the spill queue
entry of ms_rot into the write queue of ms_dma, where the flag gates the
write of every beat, so before buffering it drives thousands of loads. Both
units meet the clock after layout with their port budgets (section 2.2).

1.4 Paths at the Limit
----------------------

The paths with the least slack by the estimate in each build are listed in
the following table, with the construct that forms each. Every product in
the RTL has operands of at most 16 bits.

==========  =======  ======================================  =======  ========================
Build       Unit     Path                                    Slack    Construct
                                                             (ps)
==========  =======  ======================================  =======  ========================
uplink      ms_span  u_lower.g_layer[1].u_fields             +14.7    Cancellation term of a
                     (ring_head_q) to u_cancel                        higher layer's symbol
                     (lane_term_imag_s1)
uplink      ms_rot   u_mac.mac_y_cross_q to mac_prod_p       +18.0    16x16 product of Q^H
                                                                      and y
uplink      ms_span  u_upper_line.taps_data_q to u_cross     +18.7    Cross term of an upper
                     (lane_term_real_s1)                              layer's symbol
uplink      ms_sqrd  u_givens.g_iter[4].y_q to               +20.2    CORDIC iteration
                     g_iter[5].x_q
iterative   ms_llr   u_apri.llr_gain_v2 to                   +50.2    A-priori term product
                     llr_raw_high_v3
iterative   ms_rot   u_mac.mac_y_q to mac_prod_p             +57.5    16x16 product of Q^H
                                                                      and y
==========  =======  ======================================  =======  ========================

The worst netlist path of the uplink build runs from the turn counter of
ms_sqrd (sqrd_res0_q) to the read enables of the 34 macros of a list RAM
(-2599.7 ps), and that of the iterative build is the same path in the
other lane (-2479.6 ps). These are paths through high-fan-out nets that
layout buffers, and the estimate counts them as met. The routed ms_sqrd
meets with 131.0 ps to spare at WC (section 2.2).

In the unit runs the worst netlist path of ms_jobq runs between the two
stages of the descriptor check's leaf product (stage1_pair_q to
stage2_half_q, -118.8 ps), whose second stage holds two saturated 7-bit
products in series. Its estimate is +1 ps, and the routed unit meets with
25.4 ps to spare at WC. In ms_span the worst netlist path is a cancellation
product (taps_data_q to lane_term_real_s1), in ms_rot the product of Q^H and
y, in ms_llr the a-priori term (llr_la_v2 to llr_raw_high_v3), in ms_tile the
decomposition fill input to the drain record (sqrd_dec_fill_done to
drain_info_q) and in ms_llr_apri_in the write index of the unpacker.
Paths that start at a unit's input carry the unit input delay, which
ms_top does not add.

2 Place and Route
=================

2.1 Setup
---------

``make pnr`` synthesizes each unit at the high effort and then places and
routes it with the stock OpenROAD flow from syn/config.mk and syn/ms.sdc.
Every unit is laid out whole, at full size and at the parameters of its
largest use: the units that have an ITERATIVE parameter (ms_regs, ms_jobq,
ms_dma, ms_rot, ms_llr and ms_pack) with ITERATIVE = 1 from the iterative
file list, and ms_tile, ms_sqrd, ms_span and ms_llr_apri_in at their
defaults. The parameters are set per unit in the Makefile (PNR_PARAMS), and
``make equiv-routed`` proves the routed netlist at the same ones. Timing is
signed off at the slow (WC) and fast (BC) corners on the parasitics
extracted from the routed layout. Every input and output has the maximum
delay of its port budget (section 1.2) and a minimum delay of 0. The delays
count from the clock as it arrives at the unit's registers, because the
neighbours of a unit are registered on the same tree.

A unit passes only if every net is routed, the router reports no DRC
violation, and no setup or hold slack is negative at either corner. The
report check of ``make pnr`` fails on a missing report section or a line
that it cannot read, and ``make pnr`` fails if any unit does.

Every unit takes the block's synchronized reset on its rst_n port, from the
register of the reset synchronizer in ms_top. Layout therefore times a
unit's rst_n as a register-launched input under the unit input budget, and
STA checks recovery (as setup) and removal (as hold) at every asynchronous
pin once the reset is buffered. The slacks of section 2.2 include these
checks, and section 2.4 gives them alone. Only the block's own rst_n port,
which enters the synchronizer, is a false path. Synthesis times data pins
only, because the reset is one unbuffered net before placement.

Layout times the ports of every unit against the arrival of clk at one of
the unit's own registers (the one whose name sorts first), which STA takes
at each corner. A virtual port clock that followed the tree would have one
early and one late latency for both corners, so every input would be held
against the fast edge at WC and every output against the slow edge at BC.
The layout config sets this for every unit (MS_PORT_REFERENCE in
syn/config.mk). Synthesis always times the ports against the virtual
clock.

The settings are common to every unit (45% core utilization, a 2 um macro
halo, placement density 0.60 and a hold margin of 25 ps), except for
ms_llr_apri_in. Its floorplan is sized from its 48 macros instead of from a
utilization: a die of 156 um by 156 um and a core 2 um inside it, wide
enough for 12 columns of macros with their halos, with the platform's power
grid, which ties the M4 straps of each macro to the M5 stripes above it.

2.2 Units
---------

The routed units are listed in the following two tables. Every column was
measured by one run of ``make pnr`` on the RTL of eight layers over sixteen
ports, every unit laid out whole at its full size, at the parameters and
with the port model of section 2.1. Cells count the logic, buffers and
clock tree, and leave out taps, fillers and decaps. The cell area and the
utilization, which is that of the core, include the macros.

=====================  ==============  ==============  ==============  ==============  ==============
Quantity               ms_regs         ms_jobq         ms_dma          ms_tile         ms_sqrd
=====================  ==============  ==============  ==============  ==============  ==============
Target                 make pnr        make pnr        make pnr        make pnr        make pnr
Setup slack, WC (ps)   +158.4          +25.4           +96.7           +17.1           +131.0
Setup slack, BC (ps)   +273.2          +93.6           +237.5          +187.6          +257.2
Hold slack, WC (ps)    +58.5           +64.1           +51.6           +69.7           +47.9
Hold slack, BC (ps)    +22.9           +23.8           +22.6           +18.7           +13.8
Router DRC violations  0               0               0               0               0
Unrouted nets          0 of 17,757     0 of 22,363     0 of 46,515     0 of 107,519    0 of 1,021,457
Cells                  16,855          20,883          43,389          93,164          883,989
Cell area (um^2)       2,334           2,869           7,565           96,244          162,559
Utilization            57%             52%             50%             47%             47%
Result                 met             met             met             met             met
=====================  ==============  ==============  ==============  ==============  ==============

=====================  ==============  ==============  ==============  ==============  ==============
Quantity               ms_rot          ms_span         ms_llr_apri_in  ms_llr          ms_pack
=====================  ==============  ==============  ==============  ==============  ==============
Target                 make pnr        make pnr        make pnr        make pnr        make pnr
Setup slack, WC (ps)   +63.1           +104.6          +110.5          +70.4           +210.8
Setup slack, BC (ps)   +212.6          +238.8          +259.6          +235.5          +294.1
Hold slack, WC (ps)    +53.2           +52.9           +50.8           +33.5           +62.9
Hold slack, BC (ps)    +20.5           +19.6           +19.0           +17.2           +18.5
Router DRC violations  0               0               0               0               0
Unrouted nets          0 of 123,236    0 of 774,453    0 of 18,419     0 of 473,948    0 of 41,607
Cells                  110,469         688,497         15,228          435,612         39,670
Cell area (um^2)       17,920          97,775          13,244          56,356          7,048
Utilization            49%             48%             57%             48%             49%
Result                 met             met             met             met             met
=====================  ==============  ==============  ==============  ==============  ==============

The largest unit, ms_sqrd, holds 883,989 cells after layout, and the ten
units hold 2,347,756. The run took 95 minutes of wall time on 8 cores,
beside other runs, and ms_sqrd's layout peaked at 9.6 GB of memory.

Neither ``make synth`` nor ``make pnr`` was run again after the last change
to the design files, which removed the unused simulation model of
fakeregfile_128x64 and changed a comment of the macro list, and touched no
file that synthesis or layout reads as a design source or setting.

2.3 Macro Choice
----------------

The one-read one-write RAM wrapper builds every RAM from fakeregfile_64x64
and fakeregfile_32x46, and never from fakeregfile_128x64. That macro has its
left-edge M4 pins every 0.144 um in line with its own supply straps, which
begin 0.048 um from the pin edge, so a wire that lands on such a pin has no
end-of-line room whatever the floorplan. A layout of ms_tile with its
vector store on 48 fakeregfile_128x64 ended with 4,825 router violations,
mostly M4 spacing, shorts and end-of-line spacing. Of the 4,749 in its
last report, 4,738 lie at those macros.
On 96 fakeregfile_64x64 the unit routes clean. Every other macro in use
either starts its straps 0.096 um from the pin edge or spaces its pins
0.528 um apart. The a-priori frame buffer is split into banks of 64 words
for the same reason.

2.4 Reset Release
-----------------

The recovery and removal slacks of the layouts of section 2.2 are listed in
the following table. They are the worst slack of the asynchronous path group
at each corner, from the unit's rst_n port to the asynchronous pins of its
registers, as the sign-off report of ``make pnr`` gives it.

==============  ========  ========  ========  ========
Unit            Recovery  Recovery  Removal   Removal
                WC (ps)   BC (ps)   WC (ps)   BC (ps)
==============  ========  ========  ========  ========
ms_regs         +991.4    +1198.0   +67.3     +29.3
ms_jobq         +928.4    +1179.5   +73.5     +28.6
ms_dma          +930.0    +1172.8   +57.8     +25.7
ms_tile         +457.4    +935.3    +109.8    +41.0
ms_sqrd         +392.8    +915.2    +157.4    +66.8
ms_rot          +861.3    +1140.6   +105.1    +36.4
ms_span         +239.5    +837.4    +156.5    +65.0
ms_llr_apri_in  +810.3    +1120.0   +75.9     +32.9
ms_llr          +674.4    +1053.7   +134.7    +50.0
ms_pack         +995.3    +1196.3   +68.7     +28.2
==============  ========  ========  ========  ========

3 Equivalence and Gate-Level Simulation
=======================================

3.1 Equivalence
---------------

Each netlist is proved equal to a reference that synthesis writes from the
RTL, with the inner stages of the synthesis run behind the netlist as hints.
The proof lets the netlist start in any state and requires that each of its
start states behave as some start state of the RTL does, from then on and at
every output. Where the RTL leaves a value unknown, the netlist must match it
whatever that value is. The RAM macros are compared at their pins. A proof
passes only when it completes with a verdict of equivalence, so an
undecided proof, a time-out or a refused input fails the target. A copy of
the ms_regs netlist with one AND gate changed to an OR gate was shown to
fail.

The results are listed in the following table. ``make equiv-routed`` proves
the netlist that ``make pnr`` routed against the RTL at the parameters of
that layout (section 2.1). Every row proves a layout of section 2.2 or,
for equiv-top, a build of section 1.3. The rows of ms_regs, ms_jobq, ms_dma,
ms_tile, ms_rot, ms_span and ms_llr_apri_in ran on an earlier run of the
same make pnr targets, whose routed netlists are byte for byte those of
section 2.2. The cell counts of routed
netlists include the buffers and clock tree that layout added, but not the
tap, fill and decap cells. The time is that of the proof.

==================================  =============  =========  ========  ================  ========
Target                              Netlist        Cells      Macros    Result            Time (s)
==================================  =============  =========  ========  ================  ========
equiv-routed UNIT=ms_regs           routed         16,855     0         equivalent        4
equiv-routed UNIT=ms_jobq           routed         20,883     0         equivalent        8
equiv-routed UNIT=ms_dma            routed         43,389     14        equivalent        13
equiv-routed UNIT=ms_tile           routed         93,164     148       equivalent        24
equiv-routed UNIT=ms_sqrd           routed         883,989    116       equivalent        1,778
equiv-routed UNIT=ms_rot            routed         110,469    15        no answer         862
equiv-routed UNIT=ms_span           routed         688,497    0         no answer         3,602
equiv-routed UNIT=ms_llr_apri_in    routed         15,228     48        equivalent        4
equiv-routed UNIT=ms_llr            routed         435,612    0         equivalent        172
equiv-routed UNIT=ms_pack           routed         39,670     14        equivalent        10
equiv-top-uplink                    around units   6          0         equivalent        3
equiv-top-iterative                 around units   5          0         equivalent        3
==================================  =============  =========  ========  ================  ========

The proof of the routed ms_rot ended without a verdict (exit 2) after
862 s, with no relation found between some registers of the two netlists,
which the checker reports as a possible unknown value in the reference.
Synthesis warns that a read of the R record stage of the spill buffer
(spill_r_stage_q, ms_rot_spill.v) can pass the end of its 1,280 bits, which
the reference leaves unknown. Whether that read is the cause was not
investigated. The proof of the routed ms_span ran out of its
default budget of 3,600 s. Neither was run again with a larger budget, so
both units are unproved on this RTL, and both fail ``make equiv-routed``.

``make equiv-top`` runs equiv-top-uplink and equiv-top-iterative. Each
synthesizes its build with the units kept as black boxes (nine in the
uplink build, ten with ms_llr_apri_in in the iterative build) and proves the
logic around them, which is the reset synchronizer and the connections
between units. The boxes are named by their parameters, so the iterative
build is proved around the units at ITERATIVE = 1, which are the netlists
that ``make pnr`` lays out and ``make equiv-routed`` proves. Together the
targets prove both builds unit by unit and around the units.

The flat netlist of the whole uplink build from ``make synth`` (954,069
cells and 55 macros, on the final RTL) gave no answer within a budget of
1,800 s. The checker ran 1,565 s and then stopped because the machine's disk
was full. The run was not repeated, the target that ran it was taken out,
and the builds are proved unit by unit and around the units.

3.2 Gate-Level Simulation
-------------------------

The netlists of both builds from ``make synth`` (section 1.3) run in the
simulator on the ASAP7 cell models without timing, with the macro models of
dv/unit/asap7_macros.v. Every register and macro word starts at X. Every
target needs ``make synth`` first, so they stay outside CI.

The runs are listed in the following table. ``make gate-test`` and
``make gate-reset`` cover both builds (``GATE_BUILDS`` can name one), and
``make gate-sweep`` the uplink build. Each time is the CPU time (user and
system) of one run.

==========  =========  ==============================================  ======  ========
Target      Build      Check                                           Result  Time (s)
==========  =========  ==============================================  ======  ========
gate-test   uplink     Case gate_short on the top-level testbench and  pass    237
                       the reference model: six jobs with N of 1 and
                       2, M of 1 and 2, every modulation and one or
                       two resource blocks
gate-test   uplink     Case gate_permute: a PERMUTE job of two         pass    289
                       resource blocks, N of 4, M of 4, 256-QAM
gate-test   iterative  Case gate_iter_reload: a SPILL job of two       pass    331
                       resource blocks (N of 2, M of 3, 64-QAM), then
                       a RELOAD job of its context with APRIORI and
                       STREAM_OUT, the decoder model stalling both
                       streams at random
gate-test   iterative  Case gate_permute on the iterative netlist      pass    306
gate-reset  uplink     From X, every control output known under reset  pass    32
                       and for 64 cycles after it, on the netlist
gate-reset  uplink     The same check on the RTL                       pass    5
gate-reset  iterative  As for the uplink build, with apri_tready,      pass    35
                       extr_tvalid and extr_tlast added, on the
                       netlist
gate-reset  iterative  The same check on the RTL                       pass    5
gate-sweep  uplink     Case of top_sweep_n1 with its seed: 160 jobs    pass    2,066
                       with N of 1, every M and modulation and five
                       spanning vectors each
==========  =========  ==============================================  ======  ========

In the uplink run of gate_short every LLR was bit-exact with the model
(10,080 bytes, none missing or stray) in 7,229 cycles. Both PERMUTE runs
compared all 10,752 LLR bytes of the job without a mismatch, with MISSING
zero, in 8,935 cycles on the uplink netlist and 9,006 on the iterative one.
gate-sweep compared 134,400 LLR bytes without a mismatch in 109,442 cycles.

The iterative run of gate-test uses the spill and reload sequence of
iter_spill_reload. The write data of the last spill burst is held for 3,000
cycles, and the reload, posted with FENCE, must read no context until the
spill's completion record has landed. The spilled context and the spill's
LLRs (16,320 bytes) and all 504 extrinsic beats of the reload matched the
model, and the run took 8,951 cycles. The check was shown to fail once with
one bit of an expected extrinsic LLR flipped.

The launch monitor of the testbench sees no vector launches on a netlist,
because synthesis keeps no net for them, so the throughput sequences cannot
run there.

In gate-reset apb_pready, apb_pslverr, axi_awvalid, axi_wvalid, axi_wlast,
axi_bready, axi_arvalid, axi_rready and irq, and in the iterative build also
apri_tready, extr_tvalid and extr_tlast, are known under reset and after it.
All but apb_pslverr, axi_wlast and extr_tlast are low under reset. The check
was shown to fail with the stream outputs required to be X. The RTL runs
also run in ``make test`` (gate_reset_rtl and gate_reset_iterative_rtl).

4 Accuracy
==========

The accuracy of the fixed-point reference model against floating-point
exhaustive ML and the float decomposition is measured as described in the
verification document (section 5). The mission's two BER points and the
reconstruction error are held to their bounds, and the 8-layer QPSK ratios
are reported without one. The results are listed in the following table.

====================================  =========  ======  ======================
Quantity                              Result     Bound   Command
====================================  =========  ======  ======================
BER ratio to exhaustive ML, 4x4       1.085      1.2     make accuracy
16-QAM, 64 leaves, ML BER 1e-2
BER ratio to exhaustive ML, 2x2       0.995      1.2     make accuracy
256-QAM, 64 leaves, ML BER 1e-2
BER ratio to exhaustive ML, 8x8       1.637      None    make accuracy-layers8
QPSK, 64 leaves, ML BER 1e-2
BER ratio to exhaustive ML, 8x16      1.237      None    make accuracy-layers8
QPSK, 64 leaves, ML BER 1e-2
Worst reconstruction error of H_ext,  -57.9 dB   -45 dB  make accuracy
4x8, condition numbers up to 1,000
The same, 4x16                        -57.5 dB   -45 dB  make accuracy
The same, 8x16                        -55.9 dB   -45 dB  make accuracy
====================================  =========  ======  ======================

The BER points use 20,000 i.i.d. Rayleigh vectors per case and the
reconstruction error 10,000 channels per case. The mission's two BER points
were run again on this version of the model with ``python3 dv/py/accuracy.py
--wide-vectors 0 --skip-recon --survey 0`` (15 minutes of CPU time) and gave
the same figures, with the layer-permutation mode at 1.024 and 1.022.
