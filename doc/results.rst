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
output. RAM wrappers above 4,096 bits are built from fakeram7 macros
(single-port) and fakeregfile macros (one read and one write port), and
smaller ones from flip-flops. Areas include the macros.

The setup slack is the synthesis tool's estimate of the placed design, with
wires, a clock tree and the buffers that layout adds on high-fan-out nets. The
netlist slack times the same netlist with an ideal clock and without those
buffers, so it is lower wherever one register drives many loads. Only the
estimate decides whether a run passes. Section 2 compares both with a routed
unit.

1.2 Uplink Build and Units
--------------------------

The results are listed in the following table. Each row was measured by the
make target in its first column. ``make synth`` runs at the high effort,
which also builds at the default one and keeps the better, and
``make synth-unit`` at the default effort. The rows of the uplink build,
ms_sqrd, ms_span and ms_pack were re-run on the current RTL, and the ms_llr
row after its mantissa product was split in two stages (the uplink build row
predates that split). The rows
of the other units were not re-run and come from an earlier revision of the
RTL.

=================================  =======  =======  =========  =========  ======
Target                             Slack    Netlist  Area       Cells      Macros
                                   (ps)     (ps)     (um^2)
=================================  =======  =======  =========  =========  ======
synth (ms_top_uplink)              +8       -330.1   159,940.2  920,705    59
synth-unit UNIT=ms_regs            +213     +109.2   1,794.6    10,516     0
synth-unit UNIT=ms_jobq            +11      -120.3   2,067.5    13,928     0
synth-unit UNIT=ms_dma             +28      -193.0   4,938.9    28,503     7
synth-unit UNIT=ms_tile            +83      +222.2   34,307.9   102,494    25
synth-unit UNIT=ms_sqrd            +23      -147.7   34,072.6   190,231    15
synth-unit UNIT=ms_rot             +10      -136.5   4,122.5    28,448     0
synth-unit UNIT=ms_span            +4       -171.2   56,657.8   391,516    12
synth-unit UNIT=ms_llr             +12      -177.6   20,833.6   165,510    0
synth-unit UNIT=ms_pack            +10      -54.9    3,325.3    18,215     8
=================================  =======  =======  =========  =========  ======

The uplink build has 174,984 registers. Its macros are 16 fakeram7_256x32
(vector store banks), 9 fakeram7_64x256 (Q^H and R records of the
decomposition store), 19 fakeregfile_32x46 and 15 fakeregfile_64x64. The
channel store is built from flip-flops, because each of its 16 bank halves
holds 1,568 bits.

1.3 Paths at the Limit
----------------------

The paths with the least slack by the estimate are listed in the following
table, with the construct that forms each. The ms_span path is also the
worst of the uplink build, at +8 ps.

=======  ====================================  =======  =======================
Unit     Path                                  Slack    Construct
                                               (ps)
=======  ====================================  =======  =======================
ms_span  u_level_imag.level_recip_s1 to        +4       20x17 eps product, the
         lane_product_s2                                reciprocal fanning out
                                                        to 16 lanes
ms_pack  u_order.s1_symbol to s2_pitch_low     +10      Symbol index times
                                                        the LLR pitch
ms_rot   u_mac.mac_sum_a3 to mac_acc_real      +10      36-bit add
ms_jobq  u_check.stage1_pair_q to              +11      Two chained products
         stage2_ok_q                                    of spanning entries
ms_llr   record RAM output to llr_low_p        +12      Half of the difference
                                                        times the 1/sigma^2
                                                        mantissa
=======  ====================================  =======  =======================

The netlist slack of the uplink build is set by ms_span
(u_line.taps_data_q to u_cancel.lane_term_real_s1, -330.1 ps), where the
symbols of the layers above feed the interference products of 16 lanes, and
by ms_llr (llr_ok_s4 to g_tree.u_min.llr_quad_q, -247.9 ps), where the leaf
flags select the candidates of every bit. Both are paths through high-fan-out
nets that layout buffers, and the estimate counts them as met.

In the unit runs the worst netlist path of ms_span runs from the chosen
symbol to the distance difference (lane_x_s5 to lane_diff_s6). In ms_sqrd it
is the product of the lattice scale in the input stage (in_scale_q to
in_hmax_a_q), in ms_llr the 20 by 11 bias product of sigma^2 and the symbol
energy (llr_nx_s2 to llr_bias_s3), and in ms_pack the product of the symbol
index and the pitch (s1_symbol to s2_pitch_low).

2 Place and Route
=================

``make pnr`` synthesizes each unit and then places and routes it with the
OpenROAD flow from syn/config.mk and syn/ms.sdc, at the slow (WC) and fast
(BC) corners. Only ms_regs has been run (``make pnr PNR_UNITS=ms_regs``),
with the results in the following table.

=========================  ==============
Quantity                   ms_regs
=========================  ==============
Setup slack, worst corner  +162.6 ps
Setup TNS                  0
Hold slack, worst corner   +20.1 ps
Router DRC violations      0
Antenna violations         0
Instances (with fill)      35,161
Cell area                  2,657.9 um^2
=========================  ==============

The routed setup slack of ms_regs (+162.6 ps) lies between its netlist slack
(+109.2 ps) and its synthesis estimate (+213 ps). The routed layout reached
GDS. No other unit has been placed, and no routed netlist has yet been proved
against its RTL or simulated.
