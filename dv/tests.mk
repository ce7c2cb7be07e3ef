# ============================================================================
# tests.mk : simulation test list
# ============================================================================
#
# One line per test:
#   $(call sim_test,name,top,sources,c-files,seed,plusargs,random-start-modules)
# Paths are from the repository root, and a .f source is read relative to
# its own folder. Tests named in VERILATOR_TESTS also run under Verilator
# in make test, and make coverage measures those runs, so they must reach
# every cover property and every point that all tests reach (make regress
# runs all of them under Verilator). Tests named in REGRESS_TESTS repeat a
# check of a shorter test on more cycles or another seed, and run only in
# make regress.

# ----------------------------------------------------------------------------
# Shared primitives
# ----------------------------------------------------------------------------
FIFO_SOURCES := rtl/lib/ms_fifo.v rtl/lib/ms_skid.v dv/checkers/ms_fifo_checker.sv dv/unit/tb_ms_fifo.sv

$(call sim_test, fifo_random, tb_ms_fifo, $(FIFO_SOURCES), , 1, +cycles=5000, ms_fifo ms_skid)
$(call sim_test, fifo_long,   tb_ms_fifo, $(FIFO_SOURCES), , 7, +cycles=40000, ms_fifo ms_skid)

VERILATOR_TESTS += fifo_random
VERILATOR_TESTS += ram_macro
REGRESS_TESTS   += fifo_long

# RAM wrappers of the layout builds, on simulation models of the macros
$(call sim_test, ram_macro, tb_ms_ram_macro, dv/unit/tb_ms_ram_macro.f, , 5, +cycles=20000, )

# ----------------------------------------------------------------------------
# Top level, uplink build
# ----------------------------------------------------------------------------
# Each test generates its case from dv/tests/cases/<case>.json and its seed
# into the run folder before the simulation starts.
TOP_CHECKERS := $(patsubst $(ROOT)/%,%,$(wildcard $(ROOT)/dv/checkers/ms_*_checker.sv))
# The checkers follow the testbench, because Verilator cannot resolve the
# testbench's mailbox once a checker with a covergroup has been read
TOP_SOURCES  := rtl/uplink.f dv/tb/tb.f $(TOP_CHECKERS)
TOP_MODEL    := $(patsubst $(ROOT)/%,%,$(wildcard $(ROOT)/dv/model/*.c))
TOP_AXI_FAST := +axi_latency=200 +axi_ar_ready=100 +axi_aw_ready=100 +axi_w_ready=100 \
                +axi_r_valid=100 +axi_b_valid=100 +axi_b_delay=0
TOP_AXI_HOLD := +axi_aw_hold=4000 +axi_w_hold=4000 +axi_b_hold=2500 +axi_hold_gap=3000 \
                +axi_b_delay=200
# top_backpressure needs three AW and W hold-offs inside every job, so its
# gaps between hold-offs are shorter
TOP_AXI_HOLD_DENSE := +axi_aw_hold=4000 +axi_w_hold=4000 +axi_b_hold=2500 +axi_hold_gap=1500 \
                      +axi_b_delay=200
TOP_AXI_READ_HOLD := +axi_ar_hold=3000 +axi_r_hold=4000 +axi_hold_gap=3000 \
                     +axi_latency_min=20 +axi_latency_max=200
# The reset point list is one plusarg, so its lines are joined without spaces
TOP_RESET_AT := +reset_points=fetch_held:fetch_beat:reads_interleaved:w_half:aw_accepted:$\
                record_aw:record_b:abort_drain:fetch_halt:cmpl_halt:aw_held:w_held:b_held:$\
                back_to_back:sync_window:short \
                +axi_aw_hold=400 +axi_w_hold=400 +axi_b_hold=300 +axi_hold_gap=600 +axi_b_delay=100

# $(call top_test,name,seed,sequence,case,plusargs,random-start-modules)
top_test = $(call sim_test,$(1),tb,$(TOP_SOURCES),$(TOP_MODEL),$(2), \
           +test=$(strip $(3)) +case=$(strip $(4)) +case_seed=$(strip $(2)) +root=$(ROOT) $(5),$(6))

$(call sim_test, axi_mem_model, tb_axi_mem, dv/tb/tb_axi_mem.f, $(TOP_MODEL), 3, +bursts=400)

$(call top_test, top_sweep_n1,         11,  run,          sweep_n1_short,   +watchdog=1000000)
$(call top_test, top_sweep_n2,         12,  run,          sweep_n2_short,   +watchdog=1000000)
$(call top_test, top_sweep_n3,         13,  run,          sweep_n3_short,   +watchdog=1000000)
$(call top_test, top_sweep_n4,         14,  run,          sweep_n4_short,   +watchdog=1000000)
$(call top_test, top_pages,            21,  run,          pages,            +watchdog=400000)
$(call top_test, top_noise_per_rb,     22,  run,          noise_per_rb,     +watchdog=400000)
$(call top_test, top_b2b_rings,        23,  run,          b2b_rings,        +watchdog=600000)
$(call top_test, top_corners,          24,  run,          corners,          +watchdog=600000)
$(call top_test, top_throughput,       25,  throughput,   throughput,       +watchdog=200000 $(TOP_AXI_FAST))
$(call top_test, top_reset,            26,  reset,        reset,            +watchdog=400000, ms_top_uplink)
$(call top_test, top_apb,              27,  apb,          apb,              +watchdog=200000, ms_top_uplink)
$(call top_test, top_fetch_error,      28,  fetch_error,  fetch_error,      +watchdog=400000)
$(call top_test, top_abort,            29,  abort,        abort,            +watchdog=600000 +axi_latency_min=250 +axi_latency_max=400 +axi_ar_ready=100)
$(call top_test, top_read_error,       30,  run,          read_error,       +watchdog=400000)
$(call top_test, top_write_error,      31,  run,          write_error,      +watchdog=400000)
$(call top_test, top_cmpl_error,       32,  cmpl_error,   cmpl_error,       +watchdog=400000)
$(call top_test, top_backpressure,     33,  backpressure, backpressure,     +watchdog=300000 $(TOP_AXI_HOLD_DENSE))
$(call top_test, top_errors_mixed,     303, run,          errors_mixed,     +watchdog=3000000)
$(call top_test, top_write_error_last, 401, run,          write_error_last, +watchdog=600000)
$(call top_test, top_concurrent,       34,  concurrent,   concurrent,       +watchdog=1500000)
$(call top_test, top_read_hold,        35,  read_hold,    read_hold,        +watchdog=600000 $(TOP_AXI_READ_HOLD))
$(call top_test, top_races,            36,  races,        races,            +watchdog=1500000)
$(call top_test, top_wrr,              37,  wrr,          wrr,              +watchdog=1500000)
$(call top_test, top_reset_points,     38,  reset_points, reset_points,     +watchdog=1500000 $(TOP_RESET_AT), ms_top_uplink)
$(call top_test, top_cmpl_last,        39,  cmpl_last,    cmpl_last,        +watchdog=600000)
$(call top_test, top_fence,            40,  fence,        fence,            +watchdog=600000)
$(call top_test, top_stats,            41,  stats,        stats,            +watchdog=600000)
$(call top_test, top_err_clear,        42,  err_clear,    err_clear,        +watchdog=1500000)
$(call top_test, top_wrr_change,       43,  wrr_change,   wrr_change,       +watchdog=1500000)
$(call top_test, top_apb_reset,        44,  apb_reset,    apb_reset,        +watchdog=600000, ms_top_uplink)
$(call top_test, top_exokay,           45,  exokay,       exokay,           +watchdog=600000)

# Layer-permutation mode. The reset points of a PERMUTE job cut a vector
# between its passes and a tile between its decomposition parts.
TOP_PERMUTE_RESET_AT := +reset_points=mid_vector:parts_filling:w_half:aw_accepted:record_b:$\
                        abort_drain:back_to_back:sync_window:short

$(call top_test, top_permute_n1,           451, run,                permute_n1_short,     +watchdog=2000000)
$(call top_test, top_permute_n2,           452, run,                permute_n2_short,     +watchdog=2000000)
$(call top_test, top_permute_n3,           453, run,                permute_n3_short,     +watchdog=2000000)
$(call top_test, top_permute_n4,           454, run,                permute_n4_short,     +watchdog=2000000)
$(call top_test, top_permute_mix,          455, permute_mix,        permute_mix,          +watchdog=2000000)
$(call top_test, top_permute_corners,      456, run,                permute_corners,      +watchdog=1000000)
$(call top_test, top_permute_invalid,      457, run,                permute_invalid,      +watchdog=600000)
$(call top_test, top_permute_kill,         458, permute_kill,       permute_kill,         +watchdog=600000)
$(call top_test, top_permute_abort,        459, abort,              permute_abort,        +watchdog=1000000 +axi_latency_min=250 +axi_latency_max=400 +axi_ar_ready=100)
$(call top_test, top_permute_backpressure, 460, backpressure,       permute_backpressure, +watchdog=1000000 $(TOP_AXI_HOLD_DENSE))
$(call top_test, top_permute_reset,        461, reset,              permute_reset,        +watchdog=600000, ms_top_uplink)
$(call top_test, top_permute_reset_points, 462, reset_points,       permute_reset_points, +watchdog=1500000 $(TOP_PERMUTE_RESET_AT), ms_top_uplink)
$(call top_test, top_permute_rate_n4,      463, permute_throughput, permute_rate_n4,      +watchdog=400000 $(TOP_AXI_FAST))
$(call top_test, top_permute_rate_n2,      464, permute_throughput, permute_rate_n2,      +watchdog=300000 $(TOP_AXI_FAST))
$(call top_test, top_permute_switch,       465, permute_switch,     permute_switch,       +watchdog=300000 $(TOP_AXI_FAST))

# The full sweeps: five spanning vectors a configuration, two PERMUTE jobs
# a configuration at N = 1 and four spanning vectors at N = 2 to 4
$(call top_test, top_sweep_n1_long,   11,  run, sweep_n1,   +watchdog=1000000)
$(call top_test, top_sweep_n2_long,   12,  run, sweep_n2,   +watchdog=1000000)
$(call top_test, top_sweep_n3_long,   13,  run, sweep_n3,   +watchdog=1000000)
$(call top_test, top_sweep_n4_long,   14,  run, sweep_n4,   +watchdog=1000000)
$(call top_test, top_permute_n1_long, 451, run, permute_n1, +watchdog=2000000)
$(call top_test, top_permute_n2_long, 452, run, permute_n2, +watchdog=2000000)
$(call top_test, top_permute_n3_long, 453, run, permute_n3, +watchdog=2000000)
$(call top_test, top_permute_n4_long, 454, run, permute_n4, +watchdog=2000000)

REGRESS_TESTS += top_sweep_n1_long top_sweep_n2_long top_sweep_n3_long top_sweep_n4_long
REGRESS_TESTS += top_permute_n1_long top_permute_n2_long top_permute_n3_long top_permute_n4_long

# Descriptor fields and validity, the error log clear by count and the
# vector store filled run by run
$(call top_test, top_validity,       601, validity,       validity,       +watchdog=2000000)
$(call top_test, top_log_clear,      602, log_clear,      log_clear,      +watchdog=1500000)
$(call top_test, top_reverse_fill,   603, reverse_fill,   reverse_fill,   +watchdog=600000)
$(call top_test, top_late_run_error, 604, late_run_error, late_run_error, +watchdog=600000)

# Jobs of 9 to 16 ports. Each needs the descriptor check to accept 16
# ports, and fails while it accepts fewer, because every job of these cases
# must complete as if it were accepted.
TOP_AXI_WIDE_RATE := +axi_latency=0 +axi_latency_min=200 +axi_latency_max=250 \
                     +axi_ar_ready=100 +axi_aw_ready=100 +axi_w_ready=100 \
                     +axi_r_valid=100 +axi_b_valid=100 +axi_b_delay=0

$(call top_test, top_sweep_wide_n1,       621, run,            sweep_wide_n1,       +watchdog=1000000 +all_ok)
$(call top_test, top_sweep_wide_n2,       622, run,            sweep_wide_n2,       +watchdog=1000000 +all_ok)
$(call top_test, top_sweep_wide_n3,       623, run,            sweep_wide_n3,       +watchdog=1000000 +all_ok)
$(call top_test, top_sweep_wide_n4,       624, run,            sweep_wide_n4,       +watchdog=1000000 +all_ok)
$(call top_test, top_throughput_wide,     625, throughput,     throughput_wide,     +watchdog=200000 +reordered $(TOP_AXI_WIDE_RATE))
$(call top_test, top_reverse_fill_wide,   626, reverse_fill,   reverse_fill_wide,   +watchdog=600000 +all_ok +wide_tiles)
$(call top_test, top_late_run_error_wide, 627, late_run_error, late_run_error_wide, +watchdog=600000 +wide_tiles)
$(call top_test, top_abort_wide,          628, abort,          abort_wide,          +watchdog=1000000 +axi_latency_min=250 +axi_latency_max=400 +axi_ar_ready=100)

# The same checks on other seeds
$(call top_test, top_sweep_wide_n2_2,     632, run,            sweep_wide_n2,       +watchdog=1000000 +all_ok)
$(call top_test, top_sweep_wide_n4_2,     634, run,            sweep_wide_n4,       +watchdog=1000000 +all_ok)
$(call top_test, top_throughput_wide_2,   635, throughput,     throughput_wide,     +watchdog=200000 +reordered $(TOP_AXI_WIDE_RATE))

REGRESS_TESTS += top_sweep_wide_n2_2 top_sweep_wide_n4_2 top_throughput_wide_2

# One job of 8 layers over 16 ports, then one of 4 over 8 behind the split
# launch gap. The sweeps and mode changes of 5 to 8 layers check the same on
# more jobs, so it runs only in make regress.
$(call top_test, top_smoke_n8,            651, run,            smoke_n8,            +watchdog=400000 +all_ok)

REGRESS_TESTS += top_smoke_n8

# Jobs of 5 to 8 layers. Each needs the descriptor check to accept 8 layers
# and fails while it accepts fewer, because every job of 5 to 8 layers must
# complete as if it were accepted. top_switch_n8 and top_mix_n8 report the
# idle cycles of the search at each change of search mode. The PERMUTE bound
# of top_switch_n8 takes the about 130 cycles of the interface specification
# as at most 150.
$(call top_test, top_sweep_n5,         805, run,            sweep_n5,         +watchdog=1000000 +all_ok +llr_count)
$(call top_test, top_sweep_n6,         806, run,            sweep_n6,         +watchdog=1000000 +all_ok +llr_count)
$(call top_test, top_sweep_n7,         807, run,            sweep_n7,         +watchdog=1000000 +all_ok +llr_count)
$(call top_test, top_sweep_n8,         808, run,            sweep_n8,         +watchdog=1000000 +all_ok +llr_count)
$(call top_test, top_throughput_n8,    809, throughput,     throughput_n8,    +watchdog=200000 +reordered $(TOP_AXI_WIDE_RATE))
$(call top_test, top_switch_n8,        810, layer_switch,   switch_n8,        +watchdog=400000 +all_ok +llr_count +switch_bound +permute_gap=150 $(TOP_AXI_FAST))
$(call top_test, top_mix_n8,           811, layer_switch,   mix_n8,           +watchdog=1500000 +all_ok +llr_count)
$(call top_test, top_read_error_n8,    812, run,            read_error_n8,    +watchdog=400000 +none_invalid)
$(call top_test, top_abort_n8,         813, abort,          abort_n8,         +watchdog=1000000 +none_invalid +axi_latency_min=250 +axi_latency_max=400 +axi_ar_ready=100)
$(call top_test, top_backpressure_n8,  814, backpressure,   backpressure_n8,  +watchdog=600000 +none_invalid $(TOP_AXI_HOLD_DENSE))
$(call top_test, top_reset_n8,         815, reset,          reset_n8,         +watchdog=400000 +none_invalid, ms_top_uplink)
$(call top_test, top_corners_n8,       816, run,            corners_n8,       +watchdog=600000 +all_ok)
$(call top_test, top_validity_n8,      817, layer_validity, validity_n8,      +watchdog=2000000 +all_limits)

# The same checks on other seeds
$(call top_test, top_sweep_n8_2,       828, run,            sweep_n8,         +watchdog=1000000 +all_ok +llr_count)
$(call top_test, top_throughput_n8_2,  829, throughput,     throughput_n8,    +watchdog=200000 +reordered $(TOP_AXI_WIDE_RATE))
$(call top_test, top_mix_n8_2,         831, layer_switch,   mix_n8,           +watchdog=1500000 +all_ok +llr_count)

# The mode changes behind long jobs: 8 RBs of 4 layers, then 24 of 8 layers,
# then PERMUTE
$(call top_test, top_switch_n8_long,   832, layer_switch,   switch_n8_long,   +watchdog=800000 +all_ok +switch_bound +permute_gap=150 $(TOP_AXI_FAST))

# The sweeps of 6 and 7 layers repeat the checks that top_sweep_n5,
# top_sweep_n8 and top_mix_n8 (every N at every modulation) keep in CI
REGRESS_TESTS += top_sweep_n6 top_sweep_n7
REGRESS_TESTS += top_sweep_n8_2 top_throughput_n8_2 top_mix_n8_2 top_switch_n8_long

# A 12-RB job of 4 layers behind a 1-RB job of 8 layers must keep one vector
# every 4 cycles from its second tile on, after the decompositions that ran
# ahead during the joined job are used up
$(call top_test, top_rate_after_n8,    833, layer_switch,   rate_after_n8,    +watchdog=400000 +all_ok +switch_bound +last_rate $(TOP_AXI_FAST))

# The Verilator runs of CI reach every line, branch and cover property that
# the runs of all tests reach. Runs that add only covergroup bins run under
# Verilator in make regress, which counts every bin.
VERILATOR_TESTS += top_apb top_stats
VERILATOR_TESTS += top_reverse_fill_wide top_late_run_error_wide

# ----------------------------------------------------------------------------
# Registers and job queue
# ----------------------------------------------------------------------------
JOBQ_RANDOM := ms_regs ms_jobq ms_jobq_check ms_jobq_ring ms_jobq_tile ms_jobq_cmpl

$(call sim_test, jobq_uplink,    tb_ms_jobq, dv/unit/tb_ms_jobq.f, , 1, , $(JOBQ_RANDOM))
$(call sim_test, jobq_iterative, tb_ms_jobq, dv/unit/tb_ms_jobq.f, , 2, -G ITERATIVE=1, $(JOBQ_RANDOM))

VERILATOR_TESTS += jobq_uplink

# ----------------------------------------------------------------------------
# AXI master
# ----------------------------------------------------------------------------
$(call sim_test, dma_iterative, tb_ms_dma, dv/unit/dma/tb_ms_dma.f, , 1, , ms_dma)
$(call sim_test, dma_uplink,    tb_ms_dma, dv/unit/dma/tb_ms_dma_uplink.f, , 2, , ms_dma)
# The rate episodes again at one and a half times the rated read latency
$(call sim_test, dma_latency,   tb_ms_dma, dv/unit/dma/tb_ms_dma_uplink.f, , 3, +rate_latency=300, ms_dma)

VERILATOR_TESTS += dma_iterative
REGRESS_TESTS   += dma_latency

# ----------------------------------------------------------------------------
# Search
# ----------------------------------------------------------------------------
$(call sim_test, span_unit, tb_ms_span, dv/unit/tb_ms_span.f, $(TOP_MODEL), 1, +vectors=400, ms_span ms_span_half)
$(call sim_test, span_long, tb_ms_span, dv/unit/tb_ms_span.f, $(TOP_MODEL), 7, +vectors=1200, ms_span ms_span_half)
$(call sim_test, rot_unit,      tb_ms_rot,  dv/unit/tb_ms_rot.f,  $(TOP_MODEL), 3, , ms_rot ms_rot_issue)
$(call sim_test, rot_iterative, tb_ms_rot,  dv/unit/tb_ms_rot.f,  $(TOP_MODEL), 4, -G ITERATIVE=1, ms_rot ms_rot_issue ms_rot_spill)
$(call sim_test, rot_unit_2,      tb_ms_rot, dv/unit/tb_ms_rot.f, $(TOP_MODEL), 11, , ms_rot ms_rot_issue)
$(call sim_test, rot_iterative_2, tb_ms_rot, dv/unit/tb_ms_rot.f, $(TOP_MODEL), 13, -G ITERATIVE=1, ms_rot ms_rot_issue ms_rot_spill)

VERILATOR_TESTS += span_unit rot_iterative
REGRESS_TESTS   += span_long rot_unit_2 rot_iterative_2

# ----------------------------------------------------------------------------
# LLR
# ----------------------------------------------------------------------------
LLR_MODEL  := $(patsubst $(ROOT)/%,%,$(wildcard $(ROOT)/dv/model/*.c))
LLR_RANDOM := ms_llr ms_llr_metric ms_llr_min16 ms_llr_apri ms_llr_final ms_ram_1r1w

$(call sim_test, llr_uplink,         tb_ms_llr,           dv/unit/tb_ms_llr.f, $(LLR_MODEL), 1, +batches=30,  $(LLR_RANDOM))
$(call sim_test, llr_iterative,      tb_ms_llr_iterative, dv/unit/tb_ms_llr.f, $(LLR_MODEL), 2, +batches=30,  $(LLR_RANDOM))
$(call sim_test, llr_uplink_long,    tb_ms_llr,           dv/unit/tb_ms_llr.f, $(LLR_MODEL), 5, +batches=250, $(LLR_RANDOM))
$(call sim_test, llr_iterative_long, tb_ms_llr_iterative, dv/unit/tb_ms_llr.f, $(LLR_MODEL), 6, +batches=250, $(LLR_RANDOM))

LLR_APRI_RANDOM := ms_llr_apri_in ms_llr_apri_unpack ms_fifo ms_ram_1r1w

$(call sim_test, llr_apri_in,      tb_ms_llr_apri_in, dv/unit/tb_ms_llr_apri_in.f, , 4, +epochs=6 +jobs=10,  $(LLR_APRI_RANDOM))
$(call sim_test, llr_apri_in_long, tb_ms_llr_apri_in, dv/unit/tb_ms_llr_apri_in.f, , 9, +epochs=24 +jobs=12, $(LLR_APRI_RANDOM))

VERILATOR_TESTS += llr_uplink llr_iterative llr_apri_in
REGRESS_TESTS   += llr_apri_in_long llr_uplink_long llr_iterative_long

# ----------------------------------------------------------------------------
# Decomposition
# ----------------------------------------------------------------------------
SQRD_RANDOM := ms_sqrd ms_sqrd_array ms_sqrd_input ms_sqrd_output ms_sqrd_pivot ms_sqrd_cordic ms_sqrd_recip ms_sqrd_comp

$(call sim_test, sqrd_unit, tb_ms_sqrd, dv/unit/tb_ms_sqrd.f, $(TOP_MODEL), 1, , $(SQRD_RANDOM))
$(call sim_test, sqrd_long, tb_ms_sqrd, dv/unit/tb_ms_sqrd.f, $(TOP_MODEL), 7, +tiles=300 +full, )

VERILATOR_TESTS += sqrd_unit
REGRESS_TESTS   += sqrd_long

# ----------------------------------------------------------------------------
# Tile stores
# ----------------------------------------------------------------------------
TILE_SOURCES := dv/unit/tb_ms_tile.f

$(call sim_test, tile_random, tb_ms_tile, $(TILE_SOURCES), , 1, +cycles=6000, ms_tile ms_tile_own ms_ram_1rw ms_ram_1r1w)
$(call sim_test, tile_long,   tb_ms_tile, $(TILE_SOURCES), , 5, +cycles=20000, ms_tile ms_tile_own ms_ram_1rw ms_ram_1r1w)

VERILATOR_TESTS += tile_random
REGRESS_TESTS   += tile_long

# ----------------------------------------------------------------------------
# Output packing
# ----------------------------------------------------------------------------
$(call sim_test, pack_uplink,    tb_ms_pack, dv/unit/tb_ms_pack.f, , 1, -G ITERATIVE=0 +jobs=40, ms_pack)
$(call sim_test, pack_iterative, tb_ms_pack, dv/unit/tb_ms_pack.f, , 2, +jobs=40, ms_pack)
$(call sim_test, pack_long,      tb_ms_pack, dv/unit/tb_ms_pack.f, , 3, +jobs=400, ms_pack)

VERILATOR_TESTS += pack_uplink
REGRESS_TESTS   += pack_long

# ----------------------------------------------------------------------------
# Top level, iterative build
# ----------------------------------------------------------------------------
ITER_SOURCES := rtl/iterative.f dv/tb/tb_iterative.f $(TOP_CHECKERS)

# $(call iter_test,name,seed,sequence,case,plusargs,random-start-modules)
iter_test = $(call sim_test,$(1),tb,$(ITER_SOURCES),$(TOP_MODEL),$(2), \
            +test=$(strip $(3)) +case=$(strip $(4)) +case_seed=$(strip $(2)) +root=$(ROOT) $(5),$(6))

$(call sim_test, decoder_model, tb_decoder, dv/tb/tb_decoder.f, $(TOP_MODEL), 4, +jobs=25)

# The uplink sweeps with no stream flags
$(call iter_test, iter_sweep_n1, 111, run, sweep_n1, +watchdog=1000000)
$(call iter_test, iter_sweep_n2, 112, run, sweep_n2, +watchdog=1000000)
$(call iter_test, iter_sweep_n3, 113, run, sweep_n3, +watchdog=1000000)
$(call iter_test, iter_sweep_n4, 114, run, sweep_n4, +watchdog=1000000)

# The sweeps of 9 to 16 ports on this build
$(call iter_test, iter_sweep_wide_n1, 641, run, sweep_wide_n1, +watchdog=1000000 +all_ok)
$(call iter_test, iter_sweep_wide_n2, 642, run, sweep_wide_n2, +watchdog=1000000 +all_ok)
$(call iter_test, iter_sweep_wide_n3, 643, run, sweep_wide_n3, +watchdog=1000000 +all_ok)
$(call iter_test, iter_sweep_wide_n4, 644, run, sweep_wide_n4, +watchdog=1000000 +all_ok)

# The uplink sweeps on this build repeat the checks of top_sweep_n1 to n4 and
# top_sweep_wide_n1 to n4 on it. In CI, iter_random_1 and iter_random_2 run
# jobs of every N, M and modulation on this build, with and without its
# flags, so the sweeps run in make regress
REGRESS_TESTS += iter_sweep_n1 iter_sweep_n2 iter_sweep_n3 iter_sweep_n4

# The sweeps of 5 to 8 layers on this build. In CI, iter_random_1 and
# iter_random_2 draw jobs of 5 to 8 layers once the layer limit allows them.
$(call iter_test, iter_sweep_n5, 885, run, sweep_n5, +watchdog=1000000 +all_ok +llr_count)
$(call iter_test, iter_sweep_n6, 886, run, sweep_n6, +watchdog=1000000 +all_ok +llr_count)
$(call iter_test, iter_sweep_n7, 887, run, sweep_n7, +watchdog=1000000 +all_ok +llr_count)
$(call iter_test, iter_sweep_n8, 888, run, sweep_n8, +watchdog=1000000 +all_ok +llr_count)

REGRESS_TESTS += iter_sweep_n5 iter_sweep_n6 iter_sweep_n7 iter_sweep_n8
REGRESS_TESTS += iter_sweep_wide_n1 iter_sweep_wide_n2 iter_sweep_wide_n3 iter_sweep_wide_n4

ITER_DECODER_FAST := +apri_valid=100 +extr_ready=100

$(call iter_test, iter_spill_reload,      121, spill_reload,      iter_spill_reload,      +watchdog=600000)
$(call iter_test, iter_decoder_stalls,    122, iter_run,          iter_decoder_stalls_short, +watchdog=2000000 +apri_valid=45 +extr_ready=40)
$(call iter_test, iter_tlast_early,       123, tlast_early,       iter_tlast_early,       +watchdog=600000)
$(call iter_test, iter_frames_killed,     124, frames_killed,     iter_frames_killed,     +watchdog=600000)
$(call iter_test, iter_stream_ring,       125, stream_ring,       iter_stream_ring,       +watchdog=600000)
$(call iter_test, iter_throughput,        126, iter_throughput,   iter_throughput,        +watchdog=400000 $(TOP_AXI_FAST) $(ITER_DECODER_FAST))
$(call iter_test, iter_reload_read_error, 127, iter_faults,       iter_reload_read_error, +watchdog=600000)
$(call iter_test, iter_spill_write_error, 128, iter_faults,       iter_spill_write_error, +watchdog=600000)
$(call iter_test, iter_backpressure,      129, iter_backpressure, iter_backpressure,      +watchdog=1500000 $(TOP_AXI_HOLD))
$(call iter_test, iter_reset,             130, iter_reset,        iter_reset,             +watchdog=600000, ms_top_iterative)
$(call iter_test, iter_modulation,        131, iter_run,          iter_modulation,        +watchdog=600000)
$(call iter_test, iter_err_clear,         132, err_clear,         iter_err_clear,         +watchdog=2500000)
$(call iter_test, iter_reset_alone,       133, iter_reset_alone,  iter_reset_alone,       +watchdog=600000, ms_top_iterative)

# Kills late in STREAM_OUT jobs, so that their frames carry some vectors. The
# decoder offers a-priori beats slowly, so the tiles before a framing error
# are launched before its TLAST arrives.
$(call iter_test, iter_stream_counts,         134, iter_run,    iter_stream_counts,         +watchdog=1000000)
$(call iter_test, iter_stream_counts_framing, 135, tlast_early, iter_stream_counts_framing, +watchdog=1500000 +apri_valid=10)

# APRIORI jobs killed while the decoder holds back their a-priori beats
$(call iter_test, iter_torn_abort,      136, torn_runs, iter_torn_abort,      +watchdog=1000000 +apri_valid=100)
$(call iter_test, iter_torn_read_error, 137, torn_runs, iter_torn_read_error, +watchdog=1000000 +apri_valid=100)

# Layer-permutation jobs with both streams, mixed with normal stream jobs
# under decoder stalls, and PERMUTE descriptors that the check refuses
$(call iter_test, iter_permute_streams, 138, iter_permute, iter_permute_streams, +watchdog=1500000 +apri_valid=45 +extr_ready=40)
$(call iter_test, iter_permute_valid,   139, iter_refused, iter_permute_valid,   +watchdog=1000000)

# The descriptor check with the stream flags of this build, and the vector
# store filled run by run
$(call iter_test, iter_validity,     611, validity,     validity,     +watchdog=2000000)

# The shared validity case and the error log clear on this build repeat the
# checks of top_validity and top_err_clear, and iter_validity_flags checks the
# flags of this build
REGRESS_TESTS += iter_validity iter_err_clear
$(call iter_test, iter_reverse_fill, 613, reverse_fill, reverse_fill, +watchdog=600000)

# Sixteen ports: a spill pass and a reload pass at the full rate with the
# spilled image checked, jobs of both streams under decoder stalls, and the
# descriptor check of the stream, context and PERMUTE flags past 8 ports
$(call iter_test, iter_validity_flags,      175, iter_validity_flags, iter_validity_flags, +watchdog=2000000)
$(call iter_test, iter_spill_rate_m16,      171, iter_spill_rate, iter_spill_rate_m16,      +watchdog=400000 +min_ports=16 $(TOP_AXI_WIDE_RATE) $(ITER_DECODER_FAST))
$(call iter_test, iter_streams_m16,         172, iter_stalls,     iter_streams_m16,         +watchdog=1500000 +min_ports=9 +apri_valid=45 +extr_ready=40)
$(call iter_test, iter_spill_rate_m16_long, 173, iter_spill_rate, iter_spill_rate_m16_long, +watchdog=800000 +min_ports=16 $(TOP_AXI_WIDE_RATE) $(ITER_DECODER_FAST))
$(call iter_test, iter_streams_m16_seed2,   174, iter_stalls,     iter_streams_m16,         +watchdog=1500000 +min_ports=9 +apri_valid=30 +extr_ready=30)


# PERMUTE jobs, whose tiles take one part per layer, between stream jobs of
# 10 to 16 ports, whose tiles take two parts, and a spill and reload at 16
$(call iter_test, iter_permute_wide,        176, iter_permute,    iter_permute_wide,        +watchdog=2000000 +apri_valid=45 +extr_ready=40)

REGRESS_TESTS += iter_spill_rate_m16_long iter_streams_m16_seed2 iter_permute_wide

# The decoder stalls over every M of each N
$(call iter_test, iter_decoder_stalls_long, 122, iter_run, iter_decoder_stalls, +watchdog=2000000 +apri_valid=45 +extr_ready=40)

REGRESS_TESTS += iter_decoder_stalls_long

# Eight layers: the spill and reload passes at 8 cycles per vector with the
# context of the 8-layer format, and stream jobs of 5 to 8 layers with frames
# of up to 1,344 beats under decoder stalls, with two jobs of the split search
# among them
$(call iter_test, iter_spill_rate_n8,      181, iter_spill_rate, iter_spill_rate_n8,      +watchdog=600000 +min_layers=8 +min_ports=16 $(TOP_AXI_WIDE_RATE) $(ITER_DECODER_FAST))
$(call iter_test, iter_streams_n8,         182, iter_stalls,     iter_streams_n8,         +watchdog=1500000 +apri_valid=45 +extr_ready=40)
$(call iter_test, iter_spill_rate_n8_long, 183, iter_spill_rate, iter_spill_rate_n8_long, +watchdog=1200000 +min_layers=8 +min_ports=16 $(TOP_AXI_WIDE_RATE) $(ITER_DECODER_FAST))
$(call iter_test, iter_streams_n8_seed2,   184, iter_stalls,     iter_streams_n8,         +watchdog=1500000 +apri_valid=30 +extr_ready=30)

REGRESS_TESTS += iter_spill_rate_n8_long iter_streams_n8_seed2

VERILATOR_TESTS += iter_spill_rate_m16 iter_frames_killed

# Mixed random jobs, faults and stalls, drawn by the sequence from the seed.
# make regress-iter adds one test per seed of ITER_RANDOM_SEEDS.
# $(call iter_random_test,name,seed)
iter_random_test = $(call sim_test,$(1),tb,$(ITER_SOURCES),$(TOP_MODEL),$(2), \
                   +test=iter_random +case_seed=$(strip $(2)) +root=$(ROOT) +watchdog=1000000)

$(call iter_random_test, iter_random_1, 141)
$(call iter_random_test, iter_random_2, 142)
$(call iter_random_test, iter_random_3, 143)

REGRESS_TESTS += iter_random_3

$(foreach seed,$(ITER_RANDOM_SEEDS),$(call iter_random_test,iter_random_seed_$(seed),$(seed)))

# ----------------------------------------------------------------------------
# Gate level
# ----------------------------------------------------------------------------
# The RTL runs of the reset check let an unknown output be traced to the RTL
# or to synthesis. The netlist runs are declared only when the top
# Makefile's gate targets pass the netlists of make synth and the cell
# models, which lie outside the repository.
$(call sim_test, gate_reset_rtl,           tb_gate_reset, rtl/uplink.f dv/gate/tb_gate_reset.sv, , 1, , )
$(call sim_test, gate_reset_iterative_rtl, tb_gate_reset, rtl/iterative.f dv/gate/gate_reset_iterative.f, , 1, , )

ifneq ($(strip $(GATE_NETLIST)),)
GATE_MODELS := $(GATE_CELLS) $(GATE_NETLIST)

$(call sim_test, gate_short,         tb,            dv/gate/gate_tb.f dv/tb/tb.f, $(TOP_MODEL), 11, \
       +test=run +case=gate_short +case_seed=11 +root=$(ROOT) +watchdog=400000 $(SIM_GATE), )
$(call sim_test, gate_sweep_n1,      tb,            dv/gate/gate_tb.f dv/tb/tb.f, $(TOP_MODEL), 11, \
       +test=run +case=sweep_n1 +case_seed=11 +root=$(ROOT) +watchdog=1000000 $(SIM_GATE), )
$(call sim_test, gate_reset_netlist, tb_gate_reset, dv/unit/asap7_macros.v dv/gate/tb_gate_reset.sv, , 1, $(SIM_GATE), )
$(call sim_test, gate_permute,       tb,            dv/gate/gate_tb.f dv/tb/tb.f, $(TOP_MODEL), 31, \
       +test=run +case=gate_permute +case_seed=31 +root=$(ROOT) +watchdog=400000 $(SIM_GATE), )

TEST_SOURCES.gate_short         += $(GATE_MODELS)
TEST_SOURCES.gate_permute       += $(GATE_MODELS)
TEST_SOURCES.gate_sweep_n1      += $(GATE_MODELS)
TEST_SOURCES.gate_reset_netlist += $(GATE_MODELS)
endif

# A spill job, then a reload of its context with both streams on the
# decoder model, which stalls them at random
ifneq ($(strip $(GATE_NETLIST_ITERATIVE)),)
GATE_MODELS_ITERATIVE := $(GATE_CELLS) $(GATE_NETLIST_ITERATIVE)

$(call sim_test, gate_iter_reload,             tb,            dv/gate/gate_tb.f dv/tb/tb_iterative.f, $(TOP_MODEL), 21, \
       +test=spill_reload +case=gate_iter_reload +case_seed=21 +root=$(ROOT) +watchdog=400000 $(SIM_GATE), )
$(call sim_test, gate_reset_iterative_netlist, tb_gate_reset, dv/unit/asap7_macros.v dv/gate/gate_reset_iterative.f, , 1, $(SIM_GATE), )
$(call sim_test, gate_iter_permute,            tb,            dv/gate/gate_tb.f dv/tb/tb_iterative.f, $(TOP_MODEL), 32, \
       +test=run +case=gate_permute +case_seed=32 +root=$(ROOT) +watchdog=400000 $(SIM_GATE), )

TEST_SOURCES.gate_iter_reload             += $(GATE_MODELS_ITERATIVE)
TEST_SOURCES.gate_iter_permute            += $(GATE_MODELS_ITERATIVE)
TEST_SOURCES.gate_reset_iterative_netlist += $(GATE_MODELS_ITERATIVE)
endif
