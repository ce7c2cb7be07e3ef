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
uncertainty, and 30% of the period as the maximum delay at every input and
output. The port delays count from a virtual clock of the same period, which
is ideal in synthesis (section 2.1). RAM wrappers above 4,096 bits are built from fakeram7 macros
(single-port) and fakeregfile macros (one read and one write port), and
smaller ones from flip-flops. Areas include the macros.

The setup slack is the synthesis tool's estimate of the placed design, with
wires, a clock tree and the buffers that layout adds on high-fan-out nets. The
netlist slack times the same netlist with an ideal clock and without those
buffers, so it is lower wherever one register drives many loads. Only the
estimate decides whether a run passes. Section 2 compares both with a routed
unit.

1.2 Builds and Units
--------------------

The results are listed in the following table. Each row was measured by the
make target in its first column. ``make synth`` runs both builds at the
high effort, which also builds at the default one and keeps the better, and
``make synth-unit`` at the default effort. The rows of both builds were run
on the current RTL and constraints, as was the row of ms_sqrd. The other rows were
measured before the port delays moved to the virtual clock, those of ms_jobq,
ms_rot, ms_span, ms_llr and ms_pack on the current RTL, and those of ms_regs,
ms_dma and ms_tile on an earlier revision of it. The synthesis tool gives up any slack
beyond the constraint for area, so a met run shows only a few picoseconds.

=================================  =======  =======  =========  =========  ======
Target                             Slack    Netlist  Area       Cells      Macros
                                   (ps)     (ps)     (um^2)
=================================  =======  =======  =========  =========  ======
synth (ms_top_uplink)              +5       -305.6   163,777.3  946,051    59
synth (ms_top_iterative)           +3       -962.6   185,081.8  1,063,136  82
synth-unit UNIT=ms_regs            +213     +109.2   1,794.6    10,516     0
synth-unit UNIT=ms_jobq            +3       -200.4   2,071.6    13,917     0
synth-unit UNIT=ms_dma             +28      -193.0   4,938.9    28,503     7
synth-unit UNIT=ms_tile            +83      +222.2   34,307.9   102,494    25
synth-unit UNIT=ms_sqrd            +7       -199.1   33,990.0   189,169    15
synth-unit UNIT=ms_rot             +1       -100.2   4,154.6    28,747     0
synth-unit UNIT=ms_span            +1       -238.7   57,638.9   398,730    12
synth-unit UNIT=ms_llr             +0.3     -168.6   23,646.9   186,546    0
synth-unit UNIT=ms_pack            +1       +159.7   3,303.8    17,872     8
=================================  =======  =======  =========  =========  ======

The uplink build has 180,395 registers. Its macros are 16 fakeram7_256x32
(vector store banks), 9 fakeram7_64x256 (Q^H and R records of the
decomposition store), 19 fakeregfile_32x46 and 15 fakeregfile_64x64. The
channel store is built from flip-flops, because each of its 16 bank halves
holds 1,568 bits.

The iterative build has 203,588 registers and 82 macros, those of the uplink
build plus 11 fakeregfile_32x46 and 12 fakeregfile_128x64 for the stores of
the iterative logic. Its netlist slack is set by the spill queue entry of
ms_rot (the job-end bit of its output register) through the spill queue
control of ms_dma (to wq_room_q), whose nets fan out widely before
buffering. The synthesis estimate of the placed design meets it.

1.3 Paths at the Limit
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

The netlist slack of the uplink build is set by ms_span, inside the epsilon
product of a level (lane_e_s1 to lane_high_s2, -305.6 ps). An earlier run of
the same build was set by ms_rot (u_mac.mac_y_q to mac_prod_p, -380.4 ps),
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
syn/ms.sdc. Timing is signed off at the slow (WC) and fast (BC) corners on
the parasitics extracted from the routed layout. Every input and output has a
maximum delay of 30% of the period and a minimum delay of 0, counted from a
virtual clock of the same period. From the floorplan on, layout gives that
clock the arrival of the clock tree at the registers, because the neighbours
of a unit are registered on the same tree. Against the ideal clock, ``make
pnr PNR_UNITS=ms_span`` needed hold buffers on the inputs as long as the tree
(about 500 ps), which then missed setup at the slow corner by 30.9 ps.

A unit passes only if every net is routed, the router reports no DRC
violation, and no setup or hold slack is negative at either corner. The
report check of ``make pnr`` fails on a missing report section or a line
that it cannot read.

2.2 Units
---------

The routed units are listed in the following table. Each column was
measured by the make target above it, and every unit was laid out whole at
its full size. Cells count the logic, buffers and clock tree, and leave out
taps, fillers and decaps. The utilization is that of the core.

=====================  ============  ============  ============  ============  ============
Quantity               ms_span       ms_sqrd       ms_tile       ms_jobq       ms_regs
=====================  ============  ============  ============  ============  ============
Target                 make pnr      make pnr      make pnr      make pnr      make pnr
                       PNR_UNITS=    PNR_UNITS=    PNR_UNITS=    PNR_UNITS=    PNR_UNITS=
                       ms_span       ms_sqrd       ms_tile       ms_jobq       ms_regs
Setup slack, WC (ps)   +195.8        +157.3        -1.2          +172.8        +555.8
Setup slack, BC (ps)   +625.7        +674.8        +657.2        +498.3        +934.4
Hold slack, WC (ps)    +44.9         +40.6         +14.0         +26.7         +25.6
Hold slack, BC (ps)    +16.7         +11.1         +24.7         +8.0          +9.6
Router DRC violations  0             0             0             0             0
Unrouted nets          0 of 509,505  0 of 247,437  0 of 165,058  0 of 20,790   0 of 21,765
Cells                  454,657       211,858       160,653       19,472        20,879
Cell area (um^2)       63,450        36,371        40,471        2,546         2,668
Utilization            50%           48%           53%           56%           67%
Result                 met           met           missed        met           met
=====================  ============  ============  ============  ============  ============

The units that the iterative build still changes were laid out from the
current RTL too, with the results in the following table. ms_tile and
ms_llr were laid out with the hold margin of section 2.4, and the other units
of both tables before it was added.

=====================  ============  ============  ============  ============
Quantity               ms_dma        ms_rot        ms_llr        ms_pack
=====================  ============  ============  ============  ============
Target                 make pnr      make pnr      make pnr      make pnr
                       PNR_UNITS=    PNR_UNITS=    PNR_UNITS=    PNR_UNITS=
                       ms_dma        ms_rot        ms_llr        ms_pack
Setup slack, WC (ps)   +190.3        +176.2        +125.7        +542.4
Setup slack, BC (ps)   +737.3        +464.7        +675.2        +911.3
Hold slack, WC (ps)    +26.3         +32.8         +35.2         +43.8
Hold slack, BC (ps)    +8.2          +13.2         +17.1         +11.0
Router DRC violations  0             0             0             0
Unrouted nets          0 of 47,274   0 of 41,492   0 of 217,115  0 of 25,005
Cells                  45,089        35,688        207,485       23,752
Cell area (um^2)       6,486         4,830         25,565        3,995
Utilization            58%           53%           49%           52%
Result                 met           met           met           met
=====================  ============  ============  ============  ============

These four units were laid out at the uplink build's parameters and before
their iterative changes. The iterative logic was laid out afterwards in two
runs from the iterative file list, with the results in the following table.
ms_rot with ITERATIVE = 1 holds its spill source and met. The a-priori input
(ms_llr_apri_in, with its twelve fakeregfile_128x64 macros in a core of
4,698 um^2) did not close in the router, which left 1,863 violations, and
its extraction then stopped on 72 shorts. A second run at 25 % utilization
with a macro halo of 5 um (CORE_UTILIZATION and MACRO_PLACE_HALO on the make
command line) left 1,890, mostly metal spacing and end-of-line spacing on M4
against the supply straps beside the macros. The power grid around these
macros is the next thing to change. ms_dma, ms_llr and ms_pack were not laid
out with ITERATIVE = 1.

=====================  ==========================  ==========================
Quantity               ms_rot, ITERATIVE = 1       ms_llr_apri_in
=====================  ==========================  ==========================
Target                 make pnr-ms_rot             make pnr-ms_llr_apri_in
                       PNR_PARAMS.ms_rot=          SYN_LIST=rtl/iterative.f
                       ITERATIVE=1
                       SYN_LIST=rtl/iterative.f
Setup slack, WC (ps)   +22.8                       not reached
Setup slack, BC (ps)   +365.6                      not reached
Hold slack, WC (ps)    +29.9                       not reached
Hold slack, BC (ps)    +23.3                       not reached
Router DRC violations  0                           1,863
Unrouted nets          0 of 75,309                 not reported
Cells                  69,104                      not reported
Cell area (um^2)       9,898                       not reported
Utilization            52%                         48%
Result                 met                         failed
=====================  ==========================  ==========================

2.3 Paths after Layout
----------------------

The netlist of the uplink build misses the clock by 288.3 ps before
buffering, in the cancellation products of ms_span, whose symbols and
entries of R fan out to 16 lanes. In the routed ms_span the worst of these
products (u_cancel.lane_term_imag_s1 of layer 2) meets the clock with
207.7 ps to spare at the slow corner, so the buffering of layout closes that
path and its stage needs no change. The worst path of the routed ms_span is
the low half of the epsilon product (lane_es_s1 to lane_low_s2, +195.8 ps).
Both figures come from the layout of ``make pnr PNR_UNITS=ms_span``.

Three stages of ms_sqrd were changed, because their synthesis estimate
missed the clock, which stops ``make pnr`` before layout and ``make synth``.
The remaining norm of the pivot search was clamped by a compare beside its
subtraction, and now takes the borrow of the one subtraction (-26 ps
before). The lattice scale drove all eight sample products of
ms_sqrd_input, and each layer's pair now reads a copy of its own (-1 ps
before). The norm accumulators of ms_sqrd_input also fed the pivot search
and the context port, which now read a copy, so that each accumulating add
drives only itself (-0.8 ps before, in the uplink build). Synthesis keeps
the copies. All three changes are bit-exact and keep every latency. The
ms_sqrd unit tests (sqrd_unit, sqrd_long), top_sweep_n2 and top_throughput
pass after them.

2.4 Known Misses
----------------

ms_tile misses setup at WC by 1.2 ps at its output ports, and meets hold at
both corners (+14.0 ps at WC, +24.7 ps at BC) and setup between registers
(+231.7 ps), by ``make pnr PNR_UNITS=ms_tile`` with the hold margin below.
Its first layout, without the margin, missed hold by 80.7 ps at BC and 11.0
ps at WC. The clock tree reaches the 25 RAM macros up to 300 ps after the
earliest registers (303 to 486 ps at WC against 173 ps), and the port clock
has one latency for both corners. The read data leaves the unit straight from
the macros, so its output paths carry the late macro clock, and the hold
buffers that the single port latency asks for at BC leave them 1.2 ps short
at WC. The fill data enters the macros and the 25,088 flip-flops of the
channel store straight from the input ports. A tree that balances the macros
with the registers, or a port clock for each corner, is the next step. Two
layouts were run.

ms_llr first missed hold at BC by 19.1 ps. Every path between registers met,
and only outputs driven straight from a register failed. The port clock has
one latency for both corners, which at BC lies about 115 ps after the
registers' clock. Hold repair now aims 25 ps past zero (HOLD_SLACK_MARGIN in
syn/config.mk), and with it ms_llr meets at both corners, as the table of
section 2.2 shows. A port clock latency for each corner would make the margin
unnecessary.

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

The results are listed in the following table. ``make equiv`` synthesizes
the unit as ``make synth-unit`` does and proves that netlist, and
``make equiv-routed`` proves the netlist that ``make pnr`` routed, against
the RTL at the top parameters of that run. The time is that of the make
target, synthesis included.

==========================================  ==============  =======  ======  ==========  ========
Target                                      Netlist         Cells    Macros  Result      Time (s)
==========================================  ==============  =======  ======  ==========  ========
equiv UNIT=ms_regs                          synthesized     10,516   0       equivalent  5
equiv UNIT=ms_jobq                          synthesized     13,917   0       equivalent  7
equiv UNIT=ms_pack                          synthesized     17,872   8       equivalent  9
equiv UNIT=ms_rot                           synthesized     28,747   0       equivalent  33
equiv UNIT=ms_dma                           synthesized     28,308   7       equivalent  29
equiv UNIT=ms_tile                          synthesized     101,678  25      equivalent  82
equiv UNIT=ms_llr                           synthesized     186,546  0       equivalent  240
equiv UNIT=ms_sqrd                          synthesized     189,668  15      equivalent  317
equiv UNIT=ms_span                          synthesized     398,730  12      equivalent  422
equiv-routed UNIT=ms_regs                   routed          20,879   0       equivalent  4
equiv-routed UNIT=ms_jobq                   routed          19,472   0       equivalent  5
equiv-routed UNIT=ms_pack                   routed          23,752   8       equivalent  10
equiv-routed UNIT=ms_rot                    routed          35,688   0       equivalent  20
equiv-routed UNIT=ms_dma                    routed          45,089   7       equivalent  11
equiv-routed UNIT=ms_tile                   routed          155,708  25      equivalent  30
equiv-routed UNIT=ms_llr                    routed          204,601  0       equivalent  108
equiv-routed UNIT=ms_span_cancel            routed          54,747   0       equivalent  22
equiv-routed UNIT=ms_span                   routed          454,657  12      equivalent  433
equiv-routed UNIT=ms_sqrd                   routed          211,858  15      equivalent  204
equiv-top                                   around units    6        0       equivalent  5
equiv-synth                                 synthesized     956,984  59      no answer   8
==========================================  ==============  =======  ======  ==========  ========

Each routed netlist was proved against the RTL that its layout run was
built from, which for ms_sqrd holds the clamped norm downdate of
ms_sqrd_pivot and the kept accumulator copy of ms_sqrd_input. The
synthesized ms_sqrd row, equiv-top, gate-test and gate-reset were also run
with these changes, and equiv-synth and gate-sweep before them. The routed
ms_span_cancel netlist was laid out with HIGHER=3, as the largest of its
instances in ms_span. The cell counts of routed netlists include the buffers and clock
tree that layout added, but not the tap, fill and decap cells.

``make equiv-top`` synthesizes the uplink build with its nine units kept as
black boxes and proves the logic around them (the reset synchronizer and the
connections between units). Every unit is instantiated there at its default
parameters, which are those proved by ``make equiv``, so the two together
prove the uplink build unit by unit.

``make equiv-synth`` takes the flat netlist of the whole uplink build from
``make synth`` and ends without an answer, so it fails. Synthesis removed 8
of the 12 fakeregfile_32x46 macros of the ms_span side-band record
(u_span.u_side), because no output of the uplink build depends on their read
data, and the reference written from the RTL still holds them.

3.2 Gate-Level Simulation
-------------------------

The netlist of the uplink build from ``make synth`` (946,051 cells and 59 RAM
macros, or 956,984 cells before the ms_sqrd stage changes and the WLAST gate
for gate-sweep) runs in the simulator on the ASAP7 cell models without
timing, with the macro models of dv/unit/asap7_macros.v. Every register and
macro word starts at X. Every target needs ``make synth`` first, which took
about 7 minutes for the uplink build, and so they stay outside CI.

The runs are listed in the following table.

===============  =================================================  ======  ========
Target           Check                                              Result  Time (s)
===============  =================================================  ======  ========
gate-test        Case gate_short on the top-level testbench and     pass    67
                 the reference model: six jobs with N of 1 and 2,
                 M of 1 and 2, every modulation and one or two
                 resource blocks
gate-sweep       Case of top_sweep_n1 with its seed: 160 jobs with  pass    1,096
                 N of 1, every M and modulation and five spanning
                 vectors each
gate-reset       From X, every control output known under reset     pass    20
                 and for 64 cycles after it, on the netlist and
                 on the RTL
===============  =================================================  ======  ========

In gate-test every LLR was bit-exact with the model (10,080 bytes, no
mismatch, none missing or stray), and the run took 7,013 cycles, exactly as
the same case on the RTL. gate-sweep compared 134,400 LLR bytes without a
mismatch in 109,209 cycles, as many as top_sweep_n1 takes on the RTL. The
launch monitor of the testbench sees no vector launches on a netlist,
because synthesis keeps no net for them, so the throughput sequence cannot
run there.

In gate-reset apb_pready, apb_pslverr, axi_awvalid, axi_wvalid, axi_wlast,
axi_bready, axi_arvalid, axi_rready and irq are known under reset and after
it, on both the netlist and the RTL, and all but apb_pslverr are low under
reset. A first run failed on axi_wlast, which was then a data bit of the
write output FIFO of ms_dma_wr, whose storage has no reset. axi_wlast is now
gated with axi_wvalid, and gate-reset and gate-test were run again on the
netlist synthesized after that change. The same check on the RTL also runs
in ``make test`` (gate_reset_rtl).
