# ============================================================================
# tests.mk : simulation test list
# ============================================================================
#
# One line per test:
#   $(call sim_test,name,top,sources,c-files,seed,plusargs,random-start-modules)
# Paths are from the repository root, and a .f source is read relative to
# its own folder. Tests named in VERILATOR_TESTS also run under Verilator.

# ----------------------------------------------------------------------------
# Shared primitives
# ----------------------------------------------------------------------------
FIFO_SOURCES := rtl/lib/ms_fifo.v rtl/lib/ms_skid.v dv/checkers/ms_fifo_checker.sv dv/unit/tb_ms_fifo.sv

$(call sim_test, fifo_random, tb_ms_fifo, $(FIFO_SOURCES), , 1, +cycles=5000, ms_fifo ms_skid)
$(call sim_test, fifo_long,   tb_ms_fifo, $(FIFO_SOURCES), , 7, +cycles=40000, ms_fifo ms_skid)

VERILATOR_TESTS += fifo_random
