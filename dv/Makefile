# ============================================================================
# Makefile : simulation tests under the simulator and Verilator
# ============================================================================

ROOT          := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BUILD         ?= $(ROOT)/build
TEST_BUILD    := $(abspath $(BUILD))/tests
KNOWN_ISSUES  := $(ROOT)/dv/known_issues.txt

SIM_TIMESCALE := 1ns/1ps
# Wall-clock limits in seconds. A hang is caught by the testbench's cycle
# watchdog, so these only stop a stuck tool and allow for a loaded machine.
TEST_TIMEOUT  ?= 1800
BUILD_TIMEOUT ?= 1800

CC            ?= cc
C_FLAGS       := -O2
VLT_JOBS      ?= 2
VLT_ROOT      := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
# The C++ of a Verilator model is compiled without optimization, because the
# build of the whole block takes far longer than its runs.
VLT_FLAGS     := --binary --timing --assert \
                 --timescale $(SIM_TIMESCALE) \
                 --x-initial unique --x-assign unique \
                 -Wno-fatal \
                 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
VLT_RUN_FLAGS := +verilator+rand+reset+2

include $(ROOT)/tools/tools.mk

.PHONY: test list clean FORCE

# ----------------------------------------------------------------------------
# Test declaration
# ----------------------------------------------------------------------------
# $(call sim_test,name,top,sources,c-files,seed,plusargs,random-start-modules)
#
# Sources and C files are paths from the repository root. A source ending in
# .f is a file list whose paths are relative to the list.
TESTS           :=
VERILATOR_TESTS :=

root_paths = $(addprefix $(ROOT)/,$(1))

define sim_test_rules
$(if $(filter $(1),$(TESTS)),$(error test $(1) is declared twice))
$(if $(5),,$(error test $(1) has no seed))
TESTS += $(1)
TEST_TOP.$(1)     := $(2)
TEST_SOURCES.$(1) := $(call root_paths,$(3))
TEST_C.$(1)       := $(call root_paths,$(4))
TEST_SEED.$(1)    := $(5)
TEST_ARGS.$(1)    := $(6)
TEST_RANDOM.$(1)  := $(7)
endef

sim_test = $(eval $(call sim_test_rules,$(strip $(1)),$(strip $(2)),$(3),$(4),$(strip $(5)),$(6),$(7)))

include $(ROOT)/dv/tests.mk

$(foreach test,$(filter-out $(TESTS),$(VERILATOR_TESTS)),$(error VERILATOR_TESTS names $(test), which is not a test))

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
# A test passes only if the simulation exited 0 and its log holds exactly one
# TEST PASSED line and no TEST FAILED line. Exit 124 is the time-out.
define judge
@dir=$(1); \
code=$$(cat $$dir/exit_code 2>/dev/null); \
if [ -f $$dir/build.failed ]; then verdict="FAIL build, see build.log"; \
elif [ -z "$$code" ]; then verdict="FAIL did not run"; \
elif [ "$$code" = 124 ] || [ "$$code" = 137 ]; then verdict="FAIL time-out"; \
elif [ "$$code" != 0 ]; then verdict="FAIL exit $$code"; \
elif [ ! -s $$dir/sim.log ]; then verdict="FAIL empty log"; \
elif grep -q 'TEST FAILED' $$dir/sim.log; then verdict="FAIL TEST FAILED"; \
elif [ "$$(grep -c -x 'TEST PASSED' $$dir/sim.log)" != 1 ]; then verdict="FAIL TEST PASSED missing or repeated"; \
else verdict=PASS; fi; \
echo "$$verdict" > $$dir/result; \
printf '%-6s %s  %s\n' "$${verdict%% *}" "$(2)" "$$dir"
endef

# ----------------------------------------------------------------------------
# Simulator runs
# ----------------------------------------------------------------------------
define sim_run_rules
$(TEST_BUILD)/sim/$(1)/result: FORCE
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@cd $$(@D) && timeout --kill-after=10 $(TEST_TIMEOUT) \
	  $$(call SIM_RUN,$(TEST_TOP.$(1)),$(TEST_SOURCES.$(1)),$(TEST_C.$(1)),$(TEST_SEED.$(1)),$(TEST_ARGS.$(1)),$(TEST_RANDOM.$(1))) \
	  > sim.log 2>&1; echo $$$$? > exit_code
	$$(call judge,$$(@D),$(1))
endef

$(foreach test,$(TESTS),$(eval $(call sim_run_rules,$(test))))

# ----------------------------------------------------------------------------
# Verilator runs
# ----------------------------------------------------------------------------
# C files are compiled as C, not C++, so the DPI names stay unmangled.
define vlt_run_rules
$(TEST_BUILD)/verilator/$(1)/result: FORCE
	@rm -rf $$(@D) && mkdir -p $$(@D)/obj
	@cd $$(@D) && { \
	  for source in $(TEST_C.$(1)); do \
	    $(CC) $(C_FLAGS) -I$(VLT_ROOT)/include/vltstd -c $$$$source \
	      -o obj/$$$$(basename $$$$source .c).o || exit 1; \
	  done; \
	  timeout --kill-after=10 $(BUILD_TIMEOUT) verilator $(VLT_FLAGS) -j $(VLT_JOBS) \
	    -Mdir obj --top-module $(TEST_TOP.$(1)) -o simv \
	    $(call tool_sources,$(TEST_SOURCES.$(1))) \
	    $(foreach source,$(notdir $(TEST_C.$(1):.c=.o)),$$(@D)/obj/$(source)); \
	} > build.log 2>&1 || echo "build failed, see build.log" > build.failed
	@cd $$(@D) && if [ ! -f build.failed ]; then \
	  timeout --kill-after=10 $(TEST_TIMEOUT) ./obj/simv \
	    +verilator+seed+$(TEST_SEED.$(1)) $(VLT_RUN_FLAGS) $(TEST_ARGS.$(1)) \
	    > sim.log 2>&1; echo $$$$? > exit_code; fi
	$$(call judge,$$(@D),$(1) (verilator))
endef

$(foreach test,$(VERILATOR_TESTS),$(eval $(call vlt_run_rules,$(test))))

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# Every known issue line is a test name and a reason. A listed test that
# fails is reported as KNOWN-FAIL and does not fail the run. A listed test
# that passes is reported as KNOWN-PASS, so its line can be removed.
RESULTS := $(TESTS:%=$(TEST_BUILD)/sim/%/result) \
           $(VERILATOR_TESTS:%=$(TEST_BUILD)/verilator/%/result)

test: $(RESULTS)
	@status=0; passed=0; failed=0; known_fail=0; known_pass=0; \
	if [ ! -f $(KNOWN_ISSUES) ]; then \
	  echo "missing $(KNOWN_ISSUES)"; exit 1; \
	fi; \
	while read -r name reason; do \
	  case "$$name" in ''|'#'*) continue ;; esac; \
	  if [ -z "$$reason" ]; then \
	    echo "known issue $$name has no reason"; status=1; \
	  elif ! echo " $(TESTS) " | grep -q " $$name "; then \
	    echo "known issue $$name is not a test"; status=1; \
	  fi; \
	done < $(KNOWN_ISSUES); \
	echo; \
	echo "Test results"; \
	for result in $(RESULTS); do \
	  flow=$$(basename $$(dirname $$(dirname $$result))); \
	  name=$$(basename $$(dirname $$result)); \
	  verdict=$$(cat $$result 2>/dev/null || echo "FAIL no result"); \
	  known=$$(awk -v n="$$name" '$$1 == n' $(KNOWN_ISSUES)); \
	  case "$$verdict" in \
	    PASS) reason=""; \
	          if [ -n "$$known" ]; then label=KNOWN-PASS; known_pass=$$((known_pass + 1)); \
	          else label=PASS; fi; passed=$$((passed + 1)) ;; \
	    *)    reason="$${verdict#FAIL }"; \
	          if [ -n "$$known" ]; then label=KNOWN-FAIL; known_fail=$$((known_fail + 1)); \
	          else label=FAIL; failed=$$((failed + 1)); status=1; fi ;; \
	  esac; \
	  printf '  %-10s %-10s %-32s %s\n' "$$label" "$$flow" "$$name" "$$reason"; \
	done; \
	echo "known issues: $$known_fail still failing, $$known_pass now passing"; \
	echo "tests: $$passed passed, $$failed failed"; \
	if [ $(words $(RESULTS)) = 0 ]; then echo "no tests are declared"; status=1; fi; \
	exit $$status

list:
	@$(foreach test,$(TESTS),echo "$(test) $(TEST_TOP.$(test)) seed $(TEST_SEED.$(test))";)

clean:
	rm -rf $(TEST_BUILD)

FORCE:
