# ============================================================================
# Makefile : muleshoe-lsd lint, tests and elaboration
# ============================================================================

BUILD  ?= build
JOBS   ?= $(shell nproc)
CC     ?= cc
PYTHON ?= python3

BUILDS        := uplink iterative
TOP.uplink    := ms_top_uplink
TOP.iterative := ms_top_iterative
RTL_LIST       = rtl/$(1).f

VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS     := rtl/lint/slang.f

include tools/tools.mk

.PHONY: all lint test test-sim elab clean tools-check tools-versions check-header
.PHONY: synth pnr coverage formal mutants model

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Files ending in .v are read as Verilog-2005, the language of the RTL.
lint: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%)

lint-verilator-%:
	verilator --lint-only -Wall +1364-2005ext+.v \
	  --top-module $(TOP.$*) \
	  $(VERILATOR_WAIVERS) \
	  -F $(call RTL_LIST,$*)

lint-slang-%:
	slang --quiet -Weverything -Werror \
	  --top $(TOP.$*) \
	  -F $(SLANG_WAIVERS) \
	  -F $(call RTL_LIST,$*)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test: check-header test-sim

test-sim:
	$(MAKE) -C dv test BUILD=$(abspath $(BUILD)) $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))

check-header:
	$(PYTHON) dv/py/check_header.py rtl/include/ms_defs.vh sw/ms_regs.h

# ----------------------------------------------------------------------------
# Elaboration by synthesis
# ----------------------------------------------------------------------------
elab: $(BUILDS:%=elab-%)

elab-%:
	$(call ELAB_LINT,$(TOP.$*),$(call RTL_LIST,$*))

# ----------------------------------------------------------------------------
# Flows not built yet
# ----------------------------------------------------------------------------
synth pnr coverage formal mutants model:
	@echo "make $@: not built yet"
	@exit 1

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
tools-check:
	@missing=0; \
	for tool in make $(CC) $(PYTHON) verilator slang timeout $(TOOLS_CI); do \
	  if command -v $$tool > /dev/null; then echo "found $$tool"; \
	  else echo "missing tool: $$tool"; missing=1; fi; \
	done; \
	exit $$missing

tools-versions:
	@$(TOOLS_VERSIONS)
	@verilator --version
	@slang --version

clean:
	rm -rf $(BUILD)
