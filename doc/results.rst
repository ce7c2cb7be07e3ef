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

The results are listed in the following table. Each row was measured by the
make target in its first column. ``make synth`` runs both builds at the
high effort, which also builds at the default one and keeps the better.
The unit rows were run by ``make synth-unit`` at the default effort, with
SYN_LIST=rtl/iterative.f and, for the units that have the parameter,
SYNTH_PARAMS=ITERATIVE=1, which is the largest use of each unit. The
synthesis tool gives up any slack beyond the constraint for area, so a met
run shows only a few picoseconds.

=================================  =======  =======  =========  =========  ======
Target                             Slack    Netlist  Area       Cells      Macros
                                   (ps)     (ps)     (um^2)
=================================  =======  =======  =========  =========  ======
synth (ms_top_uplink)              +1       -306.1   196,183.9  982,629    73
synth (ms_top_iterative)           +3       -990.0   219,432.9  1,094,941  108
synth-unit UNIT=ms_regs            +6       +4.6     1,801.8    10,601     0
synth-unit UNIT=ms_jobq            +9       +69.9    2,381.9    15,837     0
synth-unit UNIT=ms_dma             +55      +17.8    6,161.1    32,703     14
synth-unit UNIT=ms_tile            +5       +2.9     64,707.9   123,605    43
synth-unit UNIT=ms_sqrd            +3       -446.8   34,108.7   190,778    15
synth-unit UNIT=ms_rot             +5       -161.0   9,208.1    59,588     4
synth-unit UNIT=ms_span            +13      -247.5   57,250.1   404,507    0
synth-unit UNIT=ms_llr_apri_in     +38      +39.2    6,464.7    6,516      24
synth-unit UNIT=ms_llr             +2       -206.0   34,025.2   257,042    0
synth-unit UNIT=ms_pack            +1       -64.2    3,828.5    21,610     8
=================================  =======  =======  =========  =========  ======

The rows of ms_jobq, ms_tile, ms_sqrd, ms_rot, ms_span, ms_llr_apri_in and
ms_llr, and the rows of the two builds, were measured again on the RTL with
the layer-permutation mode, and the rows of the other units are those of
release 1.0.
The worst netlist paths of the remeasured units lie in logic that the mode
did not change (the sigma scaling product of ms_sqrd, the epsilon product of
ms_span, the a-priori term of ms_llr and the products of ms_rot). Every
remeasured unit meets the clock by the layout estimate and after layout
(section 2.2).

The macros of the units are 16 fakeram7_256x32 (vector store banks) and 27
fakeram7_64x256 (Q^H and R records of the nine decomposition parts) in ms_tile,
15 fakeregfile_64x64 in ms_sqrd, the fakeregfile_32x46 of ms_dma, ms_rot
and ms_pack, and the 24 fakeregfile_64x64 of the a-priori frame buffer,
which only the iterative build has. The channel store is built from
flip-flops, because each of its 16 bank halves holds 1,568 bits.

Five units have changed since the rows above were measured: ms_regs (the
error log clear by count), ms_jobq (the descriptor fields), ms_dma, ms_tile
and ms_rot (the run-by-run vector fill). The vector RAMs of ms_tile gained a
read port and a write port, because a half is filled and drained at once
(muleshoe-lsd Microarchitecture, section 4), so 32 fakeregfile_128x64 (two per
vector bank half) replace the 16 fakeram7_256x32. The synthesis of these
units on the current RTL, run as the rows above, is given in the following
table. None of them has been laid out again, and make synth of the two builds
was not run on this RTL.

=================================  =======  =======  =========  =========  ======
Target                             Slack    Netlist  Area       Cells      Macros
                                   (ps)     (ps)     (um^2)
=================================  =======  =======  =========  =========  ======
synth-unit UNIT=ms_regs            +42      +134.0   1,871.9    11,160     0
synth-unit UNIT=ms_jobq            +3       +68.1    2,385.7    15,891     0
synth-unit UNIT=ms_dma             +17      -11.5    6,363.9    34,492     14
synth-unit UNIT=ms_tile            +1       +33.4    67,836.3   122,427    32
synth-unit UNIT=ms_rot             +5       -166.8   15,505.6   94,764     11
synth-unit UNIT=ms_sqrd            +0       -1031.1  143,917.2  810,386    58
=================================  =======  =======  =========  =========  ======

The ms_rot row was measured again on the RTL of 8 layers over 16 ports
(rotation of 16 ports in one cycle per layer, records of the 8-layer size in
flight and in the spill buffer), with no other unit measured on it. Its worst
path by the layout estimate is the 16x16 product of Q^H and y. Its macros
hold the spill buffer, 7 fakeregfile_32x46 for the y' records and 4
fakeregfile_128x64 for the R records, one beat per row, of which the uplink
build has none: there ``make synth-unit UNIT=ms_rot`` meets the clock with
0 ps by the layout estimate at 10,593.4 um^2 and 73,848 cells.

ms_dma was synthesized again on its RTL for 16 ports with the two-half vector
fill, in the iterative build, by ``make synth-unit UNIT=ms_dma``: +35 ps by
the layout estimate, +48.1 ps in the unbuffered netlist, 35,591 cells. Its
row above, and the ms_tile row, are of the RTL before 16 ports. ms_tile was
not synthesized on its 16-port RTL.

ms_sqrd was synthesized again on its RTL for 8 layers over 16 ports, with two
lanes of CORDIC arrays of 24 and 47 lanes. Its worst paths by the layout
estimate are CORDIC iterations, and its worst netlist path is the list read
enable of a lane, which fans out to the 17 fakeregfile_128x64 of that list
before buffering. The 58 macros are the two list RAMs (17 each) and the
result buffer (24).

The search units were synthesized again on their RTL of eight layers by
``make synth-unit`` as the rows above (ms_llr with ITERATIVE = 1). The
results are listed in the following table. ms_span grew with the cross
cancellation of the lower half, the line that carries the symbols of the
upper half and deeper field queues, ms_llr with the a-priori terms of 64 bits
and the two trees of its minima, and the a-priori input with its frame
buffer of 8-layer frames. None of them has been laid out again.

=================================  =======  =======  =========  =========  ======
Target                             Slack    Netlist  Area       Cells      Macros
                                   (ps)     (ps)     (um^2)
=================================  =======  =======  =========  =========  ======
synth-unit UNIT=ms_span            +4       -313.4   91,816.8   619,902    0
synth-unit UNIT=ms_llr             +83      -160.8   53,512.5   405,615    0
synth-unit UNIT=ms_llr_apri_in     +45      -259.4   12,535.3   10,363     48
synth-unit UNIT=ms_pack            +105     +132.6   6,296.0    35,439     14
=================================  =======  =======  =========  =========  ======

The worst path between two units of each build, as ``make synth`` reports
it (section 1.2), is given in the following table. It is timed on the
netlist before layout buffers it, like the netlist slack. In the iterative
build it is the spill queue entry of ms_rot into the spill queue control of
ms_dma, whose nets fan out widely before buffering, and the layout estimate
of the whole build meets the clock with 3 ps to spare. In the uplink build it
is the slot kill flag of ms_regs into the read queue of ms_dma, which also
fans out to every unit that tests the flag. Both paths are the ones of
release 1.0 (-644.3 ps and +3.8 ps then), and the mode changed neither the
RTL at either end of them. Both builds were synthesized from the RTL with
the layer-permutation mode.

========================  =======================================  =======
Target                    Path                                     Slack
                                                                   (ps)
========================  =======================================  =======
synth (ms_top_uplink)     u_regs (slot_kill_q) to                  -77.2
                          u_dma.u_rd.u_chn.rdq_page_q
synth (ms_top_iterative)  u_rot.g_spill.u_spill.u_out_reg           -990.0
                          (skid_out_data_q) to
                          u_dma.u_wr.g_spill.u_spill.wq_wr_ptr_q
========================  =======================================  =======

1.4 Paths at the Limit
----------------------

The paths with the least slack by the estimate in the uplink build are listed
in the following table, with the construct that forms each. Every product in
the RTL has operands of at most 16 bits. The stages of every unit but ms_regs
and ms_tile, which hold no product, were checked against the rule of one
16x16 multiply or one 32-bit add per stage. The address sums of ms_jobq of up
to 35 bits add a 16-bit offset, and are counted as one add and an
incrementer.

=======  ====================================  =======  =======================
Unit     Path                                  Slack    Construct
                                               (ps)
=======  ====================================  =======  =======================
ms_span  u_level_real.lane_x_s5 to             +4.4     Diagonal entry of R
         lane_rx_s6                                     times the symbol
ms_rot   u_mac.mac_q_q to mac_prod_p           +9.0     16x16 product of Q^H
                                                        and y
ms_span  u_level_real.level_recip_s1 to        +15.4    Low half of epsilon
         u_level_imag.lane_low_s2                       times the reciprocal,
                                                        which fans out to 16
                                                        lanes
ms_dma   u_wr.u_out.fifo_rd_ptr_q to           +210.5   Write data multiplexer
         axi_wdata                                      to the port
=======  ====================================  =======  =======================

The netlist slack of the uplink build with the layer-permutation mode is set
by ms_sqrd, from the lattice scale register to the scaled noise (in_scale_q
to in_sigma_a_q, -306.1 ps), closely followed by the ms_span cancellation
products (-302.5 ps). The release 1.0 build was set by ms_span, inside the
epsilon product of a level (lane_e_s1 to lane_high_s2, -305.6 ps). An earlier
run of the same build was set by ms_rot (u_mac.mac_y_q to mac_prod_p, -380.4 ps),
where the register of y feeds the products of Q^H and y, and by the ms_span
cancellation products (u_line.taps_data_q to u_cancel.lane_term_real_s1,
-332.9 ps), where the symbols of the layers above feed 16 lanes. Register
copies of the taps were tried in a unit run and did not remove the last,
because the remaining fan-out lies inside each 16 by 5 product. These are
paths through high-fan-out nets that layout buffers, and the estimate counts
them as met. Section 2.3 gives the routed slack of the cancellation and
epsilon products.

In the unit runs the worst netlist path of ms_span runs inside the epsilon
product (lane_es_s1 to lane_high_s2). In ms_sqrd it runs from the lattice
scale register to the scaled noise (in_scale_q to in_sigma_a_q), in ms_llr
from the job slot input to the symbol energy (span_vec_info to llr_nx_s1), in
ms_jobq from the ring size input to the entry address (regs_ring_size to
ent_addr_q) and in ms_rot from Q^H to its product (mac_q_q to mac_prod_p).
Paths that start at a unit's input carry the 30% input delay of the unit run,
which ms_top does not add.

2 Place and Route
=================

2.1 Setup
---------

``make pnr`` synthesizes each unit at the high effort of ``make synth`` and
then places and routes it with the stock OpenROAD flow from syn/config.mk and
syn/ms.sdc. Every unit is built at the parameters of its largest use: the
units that have an ITERATIVE parameter (ms_regs, ms_jobq, ms_dma, ms_rot,
ms_llr and ms_pack) with ITERATIVE = 1 from the iterative file list, and
ms_tile, ms_sqrd, ms_span and ms_llr_apri_in at their defaults. The
parameters are set per unit in the Makefile (PNR_PARAMS), and ``make
equiv-routed`` proves the routed netlist at the same ones. Timing is signed
off at the slow (WC) and fast (BC) corners on the parasitics extracted from
the routed layout. Every input and output has the maximum delay of its port
budget (section 1.2) and a minimum delay of 0. The delays count from the
clock as it arrives at the unit's registers, because the neighbours of a
unit are registered on the same tree. Against the ideal clock, ``make pnr
PNR_UNITS=ms_span`` needed hold buffers on the inputs as long as the tree
(about 500 ps), which then missed setup at the slow corner by 30.9 ps.

A unit passes only if every net is routed, the router reports no DRC
violation, and no setup or hold slack is negative at either corner. The
report check of ``make pnr`` fails on a missing report section or a line
that it cannot read.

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
at each corner, because a virtual port clock that follows the tree has one
early and one late latency for both corners (section 2.3). The layout config
sets this for every unit (MS_PORT_REFERENCE in syn/config.mk). Synthesis
always times the ports against the virtual clock.

The settings are common to every unit (45% core utilization, a 2 um macro
halo, placement density 0.60 and a hold margin of 25 ps), except for
ms_llr_apri_in. Its floorplan is sized from its 24 macros instead of from a
utilization: a die of 120 um by 120 um and a core 2 um inside it, with the
platform's power grid, which ties the M4 straps of each macro to the M5
stripes above it.

2.2 Units
---------

The routed units are listed in the following two tables. Each column was
measured by the make target above it on the RTL with the layer-permutation
mode and the reset timing of section 2.1, every unit laid out whole at its
full size, at the parameters and with the port model of section 2.1. Cells
count the logic, buffers and clock tree, and leave out taps, fillers and
decaps. The cell area and the utilization, which is that of the core,
include the macros.

=====================  ==============  ==============  ==============  ==============  ==============
Quantity               ms_regs         ms_jobq         ms_dma          ms_tile         ms_sqrd
=====================  ==============  ==============  ==============  ==============  ==============
Target                 make pnr        make pnr        make pnr        make pnr        make pnr
                       PNR_UNITS=      PNR_UNITS=      PNR_UNITS=      PNR_UNITS=      PNR_UNITS=
                       ms_regs         ms_jobq         ms_dma          ms_tile         ms_sqrd
Setup slack, WC (ps)   +158.2          +26.6           +63.2           +30.7           +167.8
Setup slack, BC (ps)   +269.6          +93.7           +213.6          +205.8          +279.7
Hold slack, WC (ps)    +68.9           +67.2           +45.2           +29.8           +49.5
Hold slack, BC (ps)    +22.4           +23.1           +19.5           +22.6           +15.9
Router DRC violations  0               0               0               0               0
Unrouted nets          0 of 17,445     0 of 21,228     0 of 44,634     0 of 157,369    0 of 240,481
Cells                  16,557          19,894          41,669          148,358         204,963
Cell area (um^2)       2,303           2,742           7,239           68,748          35,682
Utilization            58%             52%             51%             47%             47%
Result                 met             met             met             met             met
=====================  ==============  ==============  ==============  ==============  ==============

=====================  ==============  ==============  ==============  ==============  ==============
Quantity               ms_rot          ms_span         ms_llr_apri_in  ms_llr          ms_pack
=====================  ==============  ==============  ==============  ==============  ==============
Target                 make pnr        make pnr        make pnr        make pnr        make pnr
                       PNR_UNITS=      PNR_UNITS=      PNR_UNITS=      PNR_UNITS=      PNR_UNITS=
                       ms_rot          ms_span         ms_llr_apri_in  ms_llr          ms_pack
Setup slack, WC (ps)   +82.0           +158.4          +183.3          +90.8           +207.3
Setup slack, BC (ps)   +234.6          +264.2          +288.2          +216.3          +294.6
Hold slack, WC (ps)    +47.7           +53.1           +65.6           +50.8           +53.8
Hold slack, BC (ps)    +20.1           +22.2           +21.9           +20.6           +18.6
Router DRC violations  0               0               0               0               0
Unrouted nets          0 of 74,546     0 of 485,565    0 of 10,845     0 of 312,089    0 of 26,053
Cells                  68,350          431,079         9,176           287,501         24,800
Cell area (um^2)       10,103          60,003          6,854           36,613          4,353
Utilization            49%             48%             51%             49%             49%
Result                 met             met             met             met             met
=====================  ==============  ==============  ==============  ==============  ==============

2.3 Misses Before Release
-------------------------

The a-priori input was first built with twelve fakeregfile_128x64 macros,
and two layouts left 1,863 and 1,890 router violations, mostly M4 spacing
and end-of-line spacing at the macros' own supply straps. That macro has its
left-edge M4 pins every 0.144 um in line with those straps, which begin
0.048 um from the pin edge, so a wire that lands on such a pin has no
end-of-line room whatever the floorplan. Every other macro in use either
starts its straps 0.096 um from the pin edge or spaces its pins 0.528 um
apart. The frame buffer was split into banks of 64 words, which the RAM
wrapper builds from 24 fakeregfile_64x64, and the unit then routed clean in
every layout. Its floorplan is sized from the macros (section 2.1).

The first layouts of record timed the ports against a virtual clock that
followed the clock tree. Its early latency came from the fast tree and its
late latency from the slow tree, one value each for both corners, so every
input was held against the fast edge at WC and every output against the
slow edge at BC. ms_tile missed hold by 120.5 ps at WC and 97.3 ps at BC
with its hold repair at its buffer limit, ms_regs missed hold by 3.0 ps at
BC, ms_jobq by 40.3 ps at WC and 63.1 ps at BC, and the a-priori input met
only on a smaller die (+2.2 ps of hold at BC). These runs are void. Every
layout above was run again with the ports timed against one of the unit's
own registers at each corner.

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
ms_regs         +983.9    +1208.6   +78.2     +31.9
ms_jobq         +1074.2   +1246.5   +75.7     +30.4
ms_dma          +997.1    +1210.9   +72.3     +27.5
ms_tile         +578.5    +1006.6   +76.3     +28.0
ms_sqrd         +912.6    +1169.7   +62.5     +25.4
ms_rot          +891.4    +1157.5   +66.6     +27.9
ms_span         +474.1    +960.8    +136.5    +50.3
ms_llr_apri_in  +958.6    +1184.7   +65.6     +27.5
ms_llr          +1009.1   +1220.5   +105.0    +36.3
ms_pack         +1075.7   +1240.3   +72.3     +26.8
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
for equiv-top, the build, on the RTL of release 1.1. The cell counts of routed netlists include the buffers and clock tree
that layout added, but not the tap, fill and decap cells. The time is that of
the proof.

==================================  =============  =========  ========  ================  ========
Target                              Netlist        Cells      Macros    Result            Time (s)
==================================  =============  =========  ========  ================  ========
equiv-routed UNIT=ms_regs           routed         16,557     0         equivalent        3
equiv-routed UNIT=ms_jobq           routed         19,894     0         equivalent        5
equiv-routed UNIT=ms_dma            routed         41,669     14        equivalent        11
equiv-routed UNIT=ms_tile           routed         148,358    43        equivalent        44
equiv-routed UNIT=ms_sqrd           routed         204,963    15        equivalent        196
equiv-routed UNIT=ms_rot            routed         68,350     4         equivalent        30
equiv-routed UNIT=ms_span           routed         431,079    0         equivalent        213
equiv-routed UNIT=ms_llr_apri_in    routed         9,176      24        equivalent        3
equiv-routed UNIT=ms_llr            routed         287,501    0         equivalent        106
equiv-routed UNIT=ms_pack           routed         24,800     8         equivalent        7
equiv-top-uplink                    around units   6          0         equivalent        2
equiv-top-iterative                 around units   5          0         equivalent        2
==================================  =============  =========  ========  ================  ========

The routed ms_span of release 1.0 was not proved, because its proof had not
ended after more than 3,000 s of a 5,400 s budget when that release was made.
The routed ms_span of release 1.1 was proved within the default budget of
3,600 s.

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

The netlists of both builds from ``make synth`` run in the simulator on the
ASAP7 cell models without timing, with the macro models of
dv/unit/asap7_macros.v. Every register and macro word starts at X. Both
netlists were synthesized from the RTL with the layer-permutation mode (the
two build rows of section 1.3). Every target needs ``make synth`` first, so
they stay outside CI.

The runs are listed in the following table. ``make gate-test`` and
``make gate-reset`` cover both builds (``GATE_BUILDS`` can name one), and
``make gate-sweep`` the uplink build. Each time is that of one run.

==========  =========  ==============================================  ======  ========
Target      Build      Check                                           Result  Time (s)
==========  =========  ==============================================  ======  ========
gate-test   uplink     Case gate_short on the top-level testbench and  pass    47
                       the reference model: six jobs with N of 1 and
                       2, M of 1 and 2, every modulation and one or
                       two resource blocks
gate-test   uplink     Case gate_permute: a PERMUTE job of two         pass    60
                       resource blocks, N of 4, M of 4, 256-QAM
gate-test   iterative  Case gate_iter_reload: a SPILL job of two       pass    214
                       resource blocks (N of 2, M of 3, 64-QAM), then
                       a RELOAD job of its context with APRIORI and
                       STREAM_OUT, the decoder model stalling both
                       streams at random
gate-test   iterative  Case gate_permute on the iterative netlist      pass    347
gate-reset  uplink     From X, every control output known under reset  pass    8
                       and for 64 cycles after it, on the netlist
gate-reset  uplink     The same check on the RTL                       pass    2
gate-reset  iterative  As for the uplink build, with apri_tready,      pass    9
                       extr_tvalid and extr_tlast added, on the
                       netlist
gate-reset  iterative  The same check on the RTL                       pass    1
gate-sweep  uplink     Case of top_sweep_n1 with its seed: 160 jobs    pass    688
                       with N of 1, every M and modulation and five
                       spanning vectors each (release 1.0 netlist,
                       not run again)
==========  =========  ==============================================  ======  ========

In the uplink run of gate_short every LLR was bit-exact with the model
(none missing or stray) in 7,043 cycles. Both PERMUTE runs compared all
10,752 LLR bytes of the job without a mismatch, with MISSING zero, in 8,780
cycles on the uplink netlist and 8,779 on the iterative one. gate-sweep ran
on the release 1.0 netlist and compared 134,400 LLR bytes without a mismatch
in 109,232 cycles, as many as top_sweep_n1 takes on the RTL.

The iterative run of gate-test uses the spill and reload sequence of
iter_spill_reload. The write data of the last spill burst is held for 3,000
cycles, and the reload, posted with FENCE, must read no context until the
spill's completion record has landed. The spilled context and the spill's
LLRs (16,320 bytes) and all 504 extrinsic beats of the reload matched the
model, and the run took 8,769 cycles. The check was shown to fail once with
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
