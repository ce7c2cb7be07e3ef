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

# NumPy's BLAS starts a thread on every core by default, which costs CPU
# time in each case generator and model self-test and gives the same
# numbers on one thread. OMP_NUM_THREADS is left alone, because nproc reads
# it.
export OPENBLAS_NUM_THREADS := 1

include tools/tools.mk

.PHONY: all lint lint-macros test test-sim test-model regress elab clean tools-check tools-versions check-header
.PHONY: synth synth-uplink synth-iterative synth-unit pnr check-flow-home coverage formal mutants

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Files ending in .v are read as Verilog-2005, the language of the RTL.
lint: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%) lint-macros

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

# The uplink build as synthesis reads it, with its RAMs on the macros'
# simulation models
MACRO_LINT = -DMS_RAM_MACROS -F $(call RTL_LIST,uplink) $(SYN_SOURCES) dv/unit/asap7_macros.v

lint-macros:
	verilator --lint-only -Wall +1364-2005ext+.v --top-module $(TOP.uplink) $(VERILATOR_WAIVERS) $(MACRO_LINT)
	slang --quiet -Weverything -Werror --top $(TOP.uplink) -F $(SLANG_WAIVERS) $(MACRO_LINT)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test: check-header test-model test-sim

# The model against independent NumPy and py3gpp computations
test-model:
	$(PYTHON) dv/py/test_model.py

test-sim:
	$(MAKE) -C dv test BUILD=$(abspath $(BUILD)) $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))

check-header:
	$(PYTHON) dv/py/check_header.py rtl/include/ms_defs.vh sw/ms_regs.h

# Outside CI: the model's accuracy against exhaustive ML and the float
# decomposition, and the 8-layer QPSK cases alone
.PHONY: accuracy accuracy-layers8
accuracy:
	$(PYTHON) dv/py/accuracy.py

accuracy-layers8:
	$(PYTHON) dv/py/accuracy.py --vectors 0 --skip-recon --survey 0

# Outside CI: extra seeds and long runs of the checks of make test, and
# every test of make test under Verilator with the coverage of all of them
regress:
	@mkdir -p $(BUILD); status=0; \
	$(MAKE) -C dv regress BUILD=$(abspath $(BUILD)) $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) || status=1; \
	flock $(abspath $(BUILD))/coverage.lock \
	  $(MAKE) -C dv/coverage coverage COVERAGE_ALL=1 BUILD=$(abspath $(BUILD)) \
	  $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) || status=1; \
	exit $$status

# The mixed random test of the iterative build over more seeds, outside CI.
# Fails if any seed fails or gives no result.
SEEDS        ?= 1 2 3 4 5 6 7 8 9 10
REGRESS_RUNS  = $(abspath $(BUILD))/tests/sim

.PHONY: regress-iter
regress-iter:
	-$(MAKE) -C dv BUILD=$(abspath $(BUILD)) ITER_RANDOM_SEEDS="$(SEEDS)" \
	  $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) \
	  $(foreach seed,$(SEEDS),$(REGRESS_RUNS)/iter_random_seed_$(seed)/result)
	@status=0; passed=0; \
	printf '%-8s %-6s %s\n' seed jobs result; \
	for seed in $(SEEDS); do \
	  dir=$(REGRESS_RUNS)/iter_random_seed_$$seed; \
	  verdict=$$(cat $$dir/result 2>/dev/null || echo "FAIL no result"); \
	  jobs=$$(sed -n 's/^iter_random: seed [0-9]*, \([0-9]*\) jobs.*/\1/p' $$dir/sim.log 2>/dev/null); \
	  printf '%-8s %-6s %s\n' $$seed "$${jobs:--}" "$$verdict"; \
	  if [ "$$verdict" = PASS ]; then passed=$$((passed + 1)); else status=1; fi; \
	done; \
	echo "seeds: $$passed of $(words $(SEEDS)) passed"; \
	exit $$status

# ----------------------------------------------------------------------------
# Elaboration by synthesis
# ----------------------------------------------------------------------------
elab: $(BUILDS:%=elab-%)

elab-%:
	$(call ELAB_LINT,$(TOP.$*),$(call RTL_LIST,$*))

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Synthesis maps every RAM wrapper above 4,096 bits to an ASAP7 macro, so the
# macro views are read beside the build's file list. UNIT names one module of
# the uplink build for synth-unit.
include syn/libs.mk

SYN_BUILD   = $(BUILD)/syn
SYN_SDC     = syn/ms.sdc
SYN_LIST   ?= $(call RTL_LIST,uplink)
SYN_SOURCES = rtl/lib/ms_ram_1rw_macro.v rtl/lib/ms_ram_1r1w_macro.v rtl/lib/ms_ram_macro_read.v
SYN_DEFINES = MS_RAM_MACROS
SYN_PATHS   = 10

# make synth times both builds, one after the other because each needs over
# half of the machine's memory. Both run at the default effort. The high
# effort builds a second netlist beside the first, which took the uplink
# build to 23 GB and the iterative build past the 24 GB of the machine.
synth: synth-uplink synth-iterative

# Each build also reports its worst path from one unit instance to another
SYNTH_UNITS.uplink    = $(addprefix u_top.,u_regs u_jobq u_dma u_tile u_sqrd u_rot u_span u_llr u_pack)
SYNTH_UNITS.iterative = $(SYNTH_UNITS.uplink) u_top.g_apri.u_apri_in

synth-uplink synth-iterative: SYNTH_EFFORT = medium
synth-uplink synth-iterative: SYNTH_UNITS = $(SYNTH_UNITS.$*)
synth-uplink synth-iterative: synth-%: check-flow-home
	$(call SYNTH_TIMED,$(TOP.$*),$(call RTL_LIST,$*),$(SYN_SOURCES),$(SYN_DEFINES),$(SYN_SDC),$(SYN_BUILD)/$(TOP.$*),$(SYN_PATHS))

synth-iterative: | synth-uplink

synth-unit: check-flow-home
	@test -n "$(UNIT)" || { echo "make synth-unit: set UNIT, for example UNIT=ms_span"; exit 1; }
	$(call SYNTH_TIMED,$(UNIT),$(SYN_LIST),$(SYN_SOURCES),$(SYN_DEFINES),$(SYN_SDC),$(SYN_BUILD)/$(UNIT),$(SYN_PATHS))

check-flow-home:
	@test -n "$(FLOW_HOME)" && test -d "$(ASAP7_DIR)" || \
	  { echo "FLOW_HOME must name OpenROAD-flow-scripts' flow folder with the asap7 platform"; exit 1; }

# ----------------------------------------------------------------------------
# Place and route
# ----------------------------------------------------------------------------
# Release only. Each unit is synthesized, then placed and routed by the
# OpenROAD flow from syn/config.mk at the slow and fast corners. Every unit
# is built at the parameters of its largest use, which is the iterative
# build for the units that take ITERATIVE, so synthesis reads the iterative
# file list. PNR_UNITS can name a subset, and a submodule can be named too,
# with the parameters of its largest instance in PNR_PARAMS. Synthesis runs
# at the high effort of make synth.
PNR_UNITS ?= ms_regs ms_jobq ms_dma ms_tile ms_sqrd ms_rot ms_span ms_llr_apri_in ms_llr ms_pack
PNR_BUILD  = $(BUILD)/pnr
PNR_LIST   = $(call RTL_LIST,iterative)

PNR_PARAMS.ms_regs        := ITERATIVE=1
PNR_PARAMS.ms_jobq        := ITERATIVE=1
PNR_PARAMS.ms_dma         := ITERATIVE=1
PNR_PARAMS.ms_rot         := ITERATIVE=1
PNR_PARAMS.ms_llr         := ITERATIVE=1
PNR_PARAMS.ms_pack        := ITERATIVE=1
PNR_PARAMS.ms_span_cancel := HIGHER=3

pnr: $(PNR_UNITS:%=pnr-%)

# The stage databases of a unit that passes are deleted and its final layout
# is kept, because those of all ten units take about 60 GB of disk
PNR_RESULTS = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base
PNR_STAGES  = $(addprefix $(call PNR_RESULTS,$(1))/,[1-5]_*.odb 6_1_*.odb 6_1_merged.gds route.guide)

pnr-%: SYNTH_PARAMS = $(PNR_PARAMS.$*)
pnr-%: SYNTH_EFFORT = high
pnr-%: check-flow-home
	rm -rf $(PNR_BUILD)/$*/logs $(PNR_BUILD)/$*/reports $(PNR_BUILD)/$*/results
	$(call SYNTH_TIMED,$*,$(PNR_LIST),$(SYN_SOURCES),$(SYN_DEFINES),$(SYN_SDC),$(PNR_BUILD)/$*/synth,$(SYN_PATHS))
	$(call PNR_UNIT,$*,$(abspath syn/config.mk),$(abspath $(PNR_BUILD)/$*))
	$(call PNR_REPORT,$*,$(PNR_BUILD)/$*)
	rm -f $(call PNR_STAGES,$*)

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# Line and branch coverage of the RTL from the Verilator runs of make test,
# which are made here if make test has not made them. Fails on a failed run,
# a run without coverage data, a stale exclusion, a cover property never
# hit, and a line or branch total of either build below 90%.
coverage:
	@mkdir -p $(BUILD)
	flock $(abspath $(BUILD))/coverage.lock \
	  $(MAKE) -C dv/coverage coverage BUILD=$(abspath $(BUILD)) $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Fails on a survivor that is not waived, a test that fails without its
# fault, a fault that does not build and a row whose line is gone.
mutants:
	MUTANT_JOBS=$(JOBS) MUTANT_BUILD=$(abspath $(BUILD))/mutants bash dv/mutants/run.sh

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
# Each proof runs SymbiYosys on one .sby file of formal/ (and one task of it).
# A proof passes only if SymbiYosys exits 0 and its status file reads PASS,
# so a failed, undecided, crashed or timed-out proof fails the target.
FORMAL_BUILD   = $(abspath $(BUILD))/formal
# The tile proof takes up to about 200 s on an idle machine, so the limit
# leaves room for a loaded one
FORMAL_TIMEOUT ?= 900
FORMAL_PROOFS  := slicer own_halves own_runs own_runs_cover own_parts tile cmpl

FORMAL_SBY.slicer         := slicer.sby
FORMAL_SBY.own_halves     := own.sby halves
FORMAL_SBY.own_runs       := own.sby runs
FORMAL_SBY.own_runs_cover := own.sby runs_cover
FORMAL_SBY.own_parts      := own.sby parts
FORMAL_SBY.tile           := tile.sby
FORMAL_SBY.cmpl           := cmpl.sby

.PHONY: $(FORMAL_PROOFS:%=formal-%)

formal:
	@$(MAKE) --no-print-directory $(FORMAL_PROOFS:%=formal-%) $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))

$(FORMAL_PROOFS:%=formal-%): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* $(FORMAL_SBY.$*) \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	code=$$?; \
	status=$$(cat $(FORMAL_BUILD)/$*/status 2>/dev/null); \
	if [ "$$code" = 0 ] && [ "$${status%% *}" = PASS ]; then \
	  echo "PASS   formal $*"; \
	else \
	  echo "FAIL   formal $* (exit $$code, status $${status:-missing}), see $(FORMAL_BUILD)/$*.log"; \
	  exit 1; \
	fi

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
tools-check:
	@missing=0; \
	for tool in make $(CC) $(PYTHON) verilator slang sby eqy yosys timeout $(TOOLS_CI); do \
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

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
# equiv proves the netlist of synth-unit against the RTL of UNIT, and
# equiv-routed the routed netlist of pnr-UNIT, with the stages of the
# synthesis run behind each netlist. The reference takes the top parameters
# of that run, which pnr sets per unit. equiv-units proves EQUIV_UNITS one
# after the other and fails if any proof does. equiv-top proves the logic
# of each build around its units, which stay black boxes. The flat netlist
# of a whole build is not proved, because the checker gave no answer on it
# within its budget, so the builds are proved unit by unit and around the
# units.
EQUIV_BUILD    = $(BUILD)/equiv
EQUIV_UNITS   ?= ms_regs ms_jobq ms_pack ms_rot ms_dma
ROUTED_NETLIST = $(call PNR_RESULTS,$(UNIT))/6_final.v

.PHONY: equiv equiv-routed equiv-units equiv-top $(BUILDS:%=equiv-top-%) check-unit

check-unit:
	@test -n "$(UNIT)" || { echo "set UNIT, for example UNIT=ms_regs"; exit 1; }

equiv:        EQUIV_PARAMS = $(SYNTH_PARAMS)
equiv-routed: EQUIV_PARAMS = $(PNR_PARAMS.$(UNIT))

equiv: check-unit synth-unit
	$(call EQUIV_UNIT,$(UNIT),$(SYN_LIST),$(SYN_SOURCES),$(SYN_DEFINES),$(SYN_BUILD)/$(UNIT)/$(UNIT).v,$(SYN_BUILD)/$(UNIT)/stages,$(EQUIV_BUILD)/$(UNIT)/synthesized,synthesized)

equiv-routed: check-unit check-flow-home
	$(call EQUIV_UNIT,$(UNIT),$(PNR_LIST),$(SYN_SOURCES),$(SYN_DEFINES),$(ROUTED_NETLIST),$(PNR_BUILD)/$(UNIT)/synth/stages,$(EQUIV_BUILD)/$(UNIT)/routed,routed)

EQUIV_TOP_BOXES.uplink    = ms_regs ms_jobq ms_dma ms_tile ms_sqrd ms_rot ms_span ms_llr ms_pack
EQUIV_TOP_BOXES.iterative = $(EQUIV_TOP_BOXES.uplink) ms_llr_apri_in

equiv-top: $(BUILDS:%=equiv-top-%)

$(BUILDS:%=equiv-top-%): equiv-top-%: check-flow-home
	$(call SYNTH_BOXED,$(TOP.$*),$(call RTL_LIST,$*),$(SYN_SOURCES),$(SYN_DEFINES),$(SYN_SDC),$(EQUIV_BUILD)/$(TOP.$*)/boxed,$(EQUIV_TOP_BOXES.$*))
	$(call EQUIV_UNIT,$(TOP.$*),$(call RTL_LIST,$*),$(SYN_SOURCES),$(SYN_DEFINES),$(EQUIV_BUILD)/$(TOP.$*)/boxed/$(TOP.$*).v,$(EQUIV_BUILD)/$(TOP.$*)/boxed/stages,$(EQUIV_BUILD)/$(TOP.$*)/around-units,around-units)

equiv-top-%: EQUIV_BOXES = $(EQUIV_TOP_BOXES.$*)

equiv-units:
	@status=0; \
	for unit in $(EQUIV_UNITS); do \
	  $(MAKE) --no-print-directory equiv UNIT=$$unit || status=1; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# Release only, outside CI, and after make synth. gate-test runs two
# top-level tests on the netlist of each build in GATE_BUILDS: gate_short on
# the uplink build, and gate_iter_reload, which spills a job's context and
# reloads it with both streams on the decoder model, on the iterative build,
# and on each build a 2-RB PERMUTE job at N = 4 and 256-QAM (gate_permute,
# gate_iter_permute).
# gate-sweep runs the case of top_sweep_n1 with the same seed on the uplink
# netlist. gate-reset checks that the netlist and the RTL of each build,
# started from X, leave reset with every control output known. The netlists
# run on the ASAP7 cell models without timing and on the macro models of
# dv/unit/asap7_macros.v.
GATE_BUILDS            ?= $(BUILDS)
GATE_NETLIST           ?= $(SYN_BUILD)/$(TOP.uplink)/$(TOP.uplink).v
GATE_NETLIST_ITERATIVE ?= $(SYN_BUILD)/$(TOP.iterative)/$(TOP.iterative).v
GATE_CELLS              = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
                          $(wildcard $(ASAP7_DIR)/verilog/stdcell/empty.v)
GATE_TIMEOUT           ?= 7200
GATE_RESULTS            = $(abspath $(BUILD))/tests/sim

GATE_NETLIST.uplink     = $(GATE_NETLIST)
GATE_NETLIST.iterative  = $(GATE_NETLIST_ITERATIVE)
GATE_TEST.uplink       := gate_short gate_permute
GATE_TEST.iterative    := gate_iter_reload gate_iter_permute
GATE_RESET.uplink      := gate_reset_netlist gate_reset_rtl
GATE_RESET.iterative   := gate_reset_iterative_netlist gate_reset_iterative_rtl

.PHONY: gate-test gate-sweep gate-reset

gate-test:  GATE_USED = $(GATE_BUILDS)
gate-test:  GATE_RUNS = $(foreach build,$(GATE_BUILDS),$(GATE_TEST.$(build)))
gate-sweep: GATE_USED = uplink
gate-sweep: GATE_RUNS = gate_sweep_n1
gate-reset: GATE_USED = $(GATE_BUILDS)
gate-reset: GATE_RUNS = $(foreach build,$(GATE_BUILDS),$(GATE_RESET.$(build)))

gate-test gate-sweep gate-reset: check-flow-home
	@test -n "$(strip $(GATE_USED))" && test -z "$(filter-out $(BUILDS),$(GATE_USED))" || \
	  { echo "GATE_BUILDS must name builds of: $(BUILDS)"; exit 1; }
	@$(foreach build,$(GATE_USED),test -f $(GATE_NETLIST.$(build)) || \
	  { echo "missing netlist $(GATE_NETLIST.$(build)), run make synth first"; exit 1; };)
	@test -n "$(filter-out %empty.v,$(GATE_CELLS))" && test -n "$(filter %empty.v,$(GATE_CELLS))" || \
	  { echo "ASAP7 cell models missing under $(ASAP7_DIR)/verilog/stdcell"; exit 1; }
	$(MAKE) -C dv $(GATE_RUNS:%=$(GATE_RESULTS)/%/result) \
	  BUILD=$(abspath $(BUILD)) \
	  $(if $(filter uplink,$(GATE_USED)),GATE_NETLIST=$(abspath $(GATE_NETLIST))) \
	  $(if $(filter iterative,$(GATE_USED)),GATE_NETLIST_ITERATIVE=$(abspath $(GATE_NETLIST_ITERATIVE))) \
	  GATE_CELLS="$(GATE_CELLS)" \
	  TEST_TIMEOUT=$(GATE_TIMEOUT)
	@status=0; \
	for run in $(GATE_RUNS); do \
	  test "$$(cat $(GATE_RESULTS)/$$run/result 2>/dev/null)" = PASS || status=1; \
	done; \
	exit $$status
