# ============================================================================
# Makefile : line and branch coverage of the RTL under Verilator
# ============================================================================

ROOT           := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
BUILD          ?= $(ROOT)/build
COVERAGE_BUILD := $(abspath $(BUILD))/coverage
KNOWN_ISSUES   := $(ROOT)/dv/known_issues.txt
EXCLUSIONS     := $(ROOT)/dv/coverage/exclusions.txt
PYTHON         ?= python3

SIM_TIMESCALE  := 1ns/1ps
# Wall-clock limits in seconds. A hang is caught by the testbench's cycle
# watchdog, so these only stop a stuck tool and allow for a loaded machine.
TEST_TIMEOUT   ?= 1800
BUILD_TIMEOUT  ?= 1800
LINE_GOAL      ?= 90
BRANCH_GOAL    ?= 90

CC             ?= cc
C_FLAGS        := -O2
# Two compilers a build, because one compiler of a top-level model takes
# up to 2 GB and make already runs a build or run on every core
VLT_JOBS       ?= 2
VLT_ROOT       := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
# The C++ of a model is compiled without optimization. At -O1 the main file
# of the top-level model alone compiled for over 20 minutes, where the whole
# build takes about 4 at -O0. Builds share the compiled Verilator runtime
# through ccache where it is installed.
VLT_OPT        ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
# The unit model of ms_sqrd runs far longer than it builds. Its evaluation
# code at -O1 cut its run from 236 to 25 s of CPU time and added 114 s to
# its build.
VLT_OPT_FAST   ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0
VLT_FAST_BUILD ?= sqrd_unit
VLT_CACHE      ?= $(if $(shell command -v ccache),OBJCACHE=ccache)
VLT_FLAGS      := --binary --timing --assert \
                  --timescale $(SIM_TIMESCALE) \
                  --x-initial unique --x-assign unique \
                  --coverage-line --coverage-user \
                  -Wno-fatal
vlt_make_flags = $(addprefix -MAKEFLAGS ,$(if $(filter $(1),$(VLT_FAST_BUILD)),$(VLT_OPT_FAST),$(VLT_OPT)) $(VLT_CACHE))
VLT_RUN_FLAGS  := +verilator+rand+reset+2

# User and system time of each build and run, in its cpu_time
CPU_TIME_TOOL  ?= /usr/bin/time
CPU_TIME       := $(if $(wildcard $(CPU_TIME_TOOL)),$(CPU_TIME_TOOL) -f 'cpu %U %S' -o cpu_time)

export CCACHE_DIR ?= $(COVERAGE_BUILD)/ccache
export OPENBLAS_NUM_THREADS ?= 1

.PHONY: coverage runs report FORCE

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
# The declarations of dv/tests.mk are read as they are, and any of them can
# run here. make test takes its Verilator runs (VERILATOR_TESTS) from this
# file, and coverage merges the same runs, so no test runs twice under
# Verilator. VERILATOR_TESTS is chosen to reach every point that the runs of
# all tests reach. With COVERAGE_ALL=1, which make regress sets, coverage
# merges every test instead, the long runs of make regress included.
# axi_mem_model and decoder_model are left out, because they exercise the
# behavioral models and no RTL. The top-level tests of the uplink build
# (top_*) and of the iterative build (iter_*) each tell which points their
# build elaborates.
TESTS           :=
VERILATOR_TESTS :=
REGRESS_TESTS   :=

root_paths = $(addprefix $(ROOT)/,$(1))

define sim_test_rules
TESTS += $(1)
TEST_TOP.$(1)     := $(2)
TEST_SOURCES.$(1) := $(call root_paths,$(3))
TEST_C.$(1)       := $(call root_paths,$(4))
TEST_SEED.$(1)    := $(5)
TEST_ARGS.$(1)    := $(6)
endef

sim_test = $(eval $(call sim_test_rules,$(strip $(1)),$(strip $(2)),$(3),$(4),$(strip $(5)),$(6)))

include $(ROOT)/dv/tests.mk

COVERAGE_ALL   ?= 0
COVERAGE_SKIP  := axi_mem_model decoder_model

ifeq ($(COVERAGE_ALL),1)
COVERAGE_TESTS := $(filter-out $(COVERAGE_SKIP),$(TESTS))
else
COVERAGE_TESTS := $(filter-out $(COVERAGE_SKIP),$(VERILATOR_TESTS))
endif

TOP_TESTS      := $(filter top_%,$(COVERAGE_TESTS))
ITER_TESTS     := $(filter iter_%,$(COVERAGE_TESTS))
UNIT_TESTS     := $(filter-out $(TOP_TESTS) $(ITER_TESTS),$(COVERAGE_TESTS))

# ----------------------------------------------------------------------------
# Reuse
# ----------------------------------------------------------------------------
# A build or run is kept only while the fingerprint of its inputs is
# unchanged: every file of rtl/, dv/ and tools/, the top Makefile, the
# flags, and the versions of Verilator and the C compiler. A failed or
# missing build or run is always redone.
INPUTS_STAMP := $(COVERAGE_BUILD)/inputs
INPUTS       := $(shell cd $(ROOT) && { \
                  find Makefile rtl dv tools -name __pycache__ -prune -o -type f -print | \
                    LC_ALL=C sort | xargs sha1sum; \
                  echo '$(VLT_FLAGS) $(VLT_OPT) $(VLT_OPT_FAST) $(VLT_FAST_BUILD) $(VLT_CACHE) $(VLT_RUN_FLAGS) $(C_FLAGS)'; \
                  verilator --version; $(CC) --version; \
                } 2>&1 | sha1sum | cut -d' ' -f1)

$(shell mkdir -p $(COVERAGE_BUILD) && \
  { [ "$$(cat $(INPUTS_STAMP) 2>/dev/null)" = "$(INPUTS)" ] || echo "$(INPUTS)" > $(INPUTS_STAMP); })

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# A parameter given as "-G NAME=VALUE" among the plusargs is set when the
# model is built. Tests with the same top, sources and parameters share the
# build of the first of them.
empty :=
space := $(empty) $(empty)

test_params   = $(filter -G%,$(subst -G$(space),-G,$(strip $(TEST_ARGS.$(1)))))
test_plusargs = $(filter-out -G%,$(subst -G$(space),-G,$(strip $(TEST_ARGS.$(1)))))
test_key      = $(subst $(space),|,$(strip $(TEST_TOP.$(1)) $(TEST_SOURCES.$(1)) $(TEST_C.$(1)) $(call test_params,$(1))))

$(foreach test,$(TESTS),$(eval KEY.$(test) := $(call test_key,$(test))))
$(foreach test,$(TESTS),$(eval BUILD_OF.$(test) := $(firstword $(foreach other,$(TESTS),$(if $(filter $(KEY.$(other)),$(KEY.$(test))),$(other))))))

BUILDS := $(sort $(foreach test,$(TESTS),$(BUILD_OF.$(test))))

tool_sources = $(foreach source,$(1),$(if $(filter %.f,$(source)),-F $(source),$(source)))

# With ccache, one small build goes first, so that the others find the
# Verilator runtime compiled instead of all compiling it at once.
VLT_FIRST := $(if $(VLT_CACHE),$(filter fifo_random,$(BUILDS)))
first_build = $(if $(VLT_FIRST),$(if $(filter $(VLT_FIRST),$(1)),,| $(COVERAGE_BUILD)/build/$(VLT_FIRST)/status))

# C files are compiled as C, not C++, so the DPI names stay unmangled.
define build_rules
$(COVERAGE_BUILD)/build/$(1)/status: $(INPUTS_STAMP) $(call first_build,$(1))
	@rm -rf $$(@D) && mkdir -p $$(@D)/obj
	@cd $$(@D) && ( \
	  for source in $(TEST_C.$(1)); do \
	    $(CC) $(C_FLAGS) -I$(VLT_ROOT)/include/vltstd -c $$$$source \
	      -o obj/$$$$(basename $$$$source .c).o || exit 1; \
	  done; \
	  $(CPU_TIME) timeout --kill-after=10 $(BUILD_TIMEOUT) verilator $(VLT_FLAGS) $(call vlt_make_flags,$(1)) -j $(VLT_JOBS) \
	    -Mdir obj --top-module $(TEST_TOP.$(1)) -o simv \
	    $(call test_params,$(1)) \
	    $(call tool_sources,$(TEST_SOURCES.$(1))) \
	    $(foreach source,$(notdir $(TEST_C.$(1):.c=.o)),$$(@D)/obj/$(source)) \
	) > build.log 2>&1; echo $$$$? > $$@
	@if [ "$$$$(cat $$@)" != 0 ]; then echo "FAIL   build $(1), see $$(@D)/build.log"; fi
endef

$(foreach build,$(BUILDS),$(eval $(call build_rules,$(build))))

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# The verdict is that of the simulator runs: the model exited 0 and the log
# holds exactly one TEST PASSED and no TEST FAILED. The report also requires
# the coverage data of every run that it merges.
define run_rules
$(COVERAGE_BUILD)/run/$(1)/result: $(COVERAGE_BUILD)/build/$(BUILD_OF.$(1))/status $(INPUTS_STAMP)
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@echo $(BUILD_OF.$(1)) > $$(@D)/build_of
	@cd $$(@D) && if [ "$$$$(cat $$<)" = 0 ]; then \
	  $(CPU_TIME) timeout --kill-after=10 $(TEST_TIMEOUT) $(COVERAGE_BUILD)/build/$(BUILD_OF.$(1))/obj/simv \
	    +verilator+seed+$(TEST_SEED.$(1)) $(VLT_RUN_FLAGS) \
	    +verilator+coverage+file+coverage.dat \
	    $(call test_plusargs,$(1)) \
	    > sim.log 2>&1; echo $$$$? > exit_code; fi
	@dir=$$(@D); \
	code=$$$$(cat $$$$dir/exit_code 2>/dev/null); \
	if [ "$$$$(cat $$<)" != 0 ]; then verdict="FAIL build, see build.log of $(BUILD_OF.$(1))"; \
	elif [ -z "$$$$code" ]; then verdict="FAIL did not run"; \
	elif [ "$$$$code" = 124 ] || [ "$$$$code" = 137 ]; then verdict="FAIL time-out"; \
	elif [ "$$$$code" != 0 ]; then verdict="FAIL exit $$$$code"; \
	elif [ ! -s $$$$dir/sim.log ]; then verdict="FAIL empty log"; \
	elif grep -q 'TEST FAILED' $$$$dir/sim.log; then verdict="FAIL TEST FAILED"; \
	elif [ "$$$$(grep -c -x 'TEST PASSED' $$$$dir/sim.log)" != 1 ]; then verdict="FAIL TEST PASSED missing or repeated"; \
	else verdict=PASS; fi; \
	echo "$$$$verdict" > $$@; \
	printf '%-6s %s (verilator)  %s\n' "$$$${verdict%% *}" "$(1)" "$$$$dir"
endef

$(foreach test,$(TESTS),$(eval $(call run_rules,$(test))))

# Failed builds and runs are redone
REDO := $(shell cd $(COVERAGE_BUILD) && \
          for build in $(BUILDS); do \
            [ "$$(cat build/$$build/status 2>/dev/null)" = 0 ] || echo build/$$build/status; \
          done; \
          for test in $(TESTS); do \
            [ "$$(cat run/$$test/result 2>/dev/null)" = PASS ] || echo run/$$test/result; \
          done)

$(REDO:%=$(COVERAGE_BUILD)/%): FORCE

# make test asks for the runs of VERILATOR_TESTS by name
RUNS ?=
$(foreach test,$(filter-out $(TESTS),$(RUNS)),$(error RUNS names $(test), which is not a test))

runs: $(RUNS:%=$(COVERAGE_BUILD)/run/%/result)

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
# A failed run that dv/known_issues.txt lists does not fail the target, and
# its data is left out of the merge like that of any failed run.
RESULTS := $(TOP_TESTS:%=$(COVERAGE_BUILD)/run/%/result) \
           $(ITER_TESTS:%=$(COVERAGE_BUILD)/run/%/result) \
           $(UNIT_TESTS:%=$(COVERAGE_BUILD)/run/%/result)

coverage: $(RESULTS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) report

report:
	@status=0; top_data=; iter_data=; unit_data=; \
	echo; echo "Coverage runs"; \
	for test in $(COVERAGE_TESTS); do \
	  result=$(COVERAGE_BUILD)/run/$$test/result; \
	  data=$(COVERAGE_BUILD)/run/$$test/coverage.dat; \
	  verdict=$$(cat $$result 2>/dev/null || echo "FAIL no result"); \
	  if [ "$$verdict" = PASS ] && [ ! -s $$data ]; then verdict="FAIL no coverage data"; fi; \
	  known=$$(awk -v n="$$test" '$$1 == n' $(KNOWN_ISSUES) 2>/dev/null); \
	  if [ "$$verdict" = PASS ]; then \
	    label=PASS; \
	    case " $(TOP_TESTS) " in *" $$test "*) top_data="$$top_data $$data" ;; esac; \
	    case " $(ITER_TESTS) " in *" $$test "*) iter_data="$$iter_data $$data" ;; esac; \
	    case " $(UNIT_TESTS) " in *" $$test "*) unit_data="$$unit_data $$data" ;; esac; \
	  elif [ -n "$$known" ]; then label=KNOWN-FAIL; \
	  else label=FAIL; status=1; fi; \
	  printf '  %-10s %-24s %s\n' "$$label" "$$test" "$${verdict#PASS}"; \
	done; \
	if [ -z "$$top_data" ]; then echo "no top-level run of the uplink build produced coverage data"; exit 1; fi; \
	if [ -z "$$iter_data" ]; then echo "no top-level run of the iterative build produced coverage data"; exit 1; fi; \
	verilator_coverage --write $(COVERAGE_BUILD)/top.dat $$top_data > /dev/null || exit 1; \
	verilator_coverage --write $(COVERAGE_BUILD)/iter.dat $$iter_data > /dev/null || exit 1; \
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $$top_data $$iter_data $$unit_data > /dev/null || exit 1; \
	verilator_coverage --write-info $(COVERAGE_BUILD)/merged.info $(COVERAGE_BUILD)/merged.dat > /dev/null || exit 1; \
	$(PYTHON) $(ROOT)/dv/coverage/report.py \
	  --root $(ROOT) \
	  --uplink $(COVERAGE_BUILD)/top.dat \
	  --iterative $(COVERAGE_BUILD)/iter.dat \
	  --merged $(COVERAGE_BUILD)/merged.dat \
	  --exclusions $(EXCLUSIONS) \
	  --line-goal $(LINE_GOAL) \
	  --branch-goal $(BRANCH_GOAL) \
	  --missed $(COVERAGE_BUILD)/missed.txt \
	  || status=1; \
	if [ $$status != 0 ]; then echo "coverage: FAIL"; else echo "coverage: PASS"; fi; \
	exit $$status

FORCE:
