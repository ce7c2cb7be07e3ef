# ============================================================================
# Makefile : simulation tests under the simulator and Verilator
# ============================================================================

ROOT          := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BUILD         ?= $(ROOT)/build
TEST_BUILD    := $(abspath $(BUILD))/tests
KNOWN_ISSUES  := $(ROOT)/dv/known_issues.txt

SIM_TIMESCALE := 1ns/1ps
# Wall-clock limit in seconds. A hang is caught by the testbench's cycle
# watchdog, so this only stops a stuck tool and allows for a loaded machine.
TEST_TIMEOUT  ?= 1800

include $(ROOT)/tools/tools.mk

# One BLAS thread for the case generator of each run
export OPENBLAS_NUM_THREADS ?= 1

.PHONY: test regress verilator-runs list clean FORCE

# ----------------------------------------------------------------------------
# Test declaration
# ----------------------------------------------------------------------------
# $(call sim_test,name,top,sources,c-files,seed,plusargs,random-start-modules)
#
# Sources and C files are paths from the repository root. A source ending in
# .f is a file list whose paths are relative to the list.
TESTS           :=
VERILATOR_TESTS :=
REGRESS_TESTS   :=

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
$(foreach test,$(filter-out $(TESTS),$(REGRESS_TESTS)),$(error REGRESS_TESTS names $(test), which is not a test))
$(foreach test,$(filter $(REGRESS_TESTS),$(VERILATOR_TESTS)),$(error $(test) is in both VERILATOR_TESTS and REGRESS_TESTS))

SUITE_TESTS := $(filter-out $(REGRESS_TESTS),$(TESTS))

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
# A test passes only if the simulation exited 0 and its log holds exactly one
# TEST PASSED line and no TEST FAILED line. Exit 124 is the time-out.
define judge
@dir=$(1); \
code=$$(cat $$dir/exit_code 2>/dev/null); \
if [ -z "$$code" ]; then verdict="FAIL did not run"; \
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
# CPU time
# ----------------------------------------------------------------------------
# Each run leaves its user and system time in cpu_time. Without
# /usr/bin/time the runs go untimed and the summary names them, so a missing
# time never changes a verdict.
CPU_TIME_TOOL ?= /usr/bin/time
CPU_TIME      := $(if $(wildcard $(CPU_TIME_TOOL)),$(CPU_TIME_TOOL) -f 'cpu %U %S' -o cpu_time)
CPU_LARGEST   ?= 20

# ----------------------------------------------------------------------------
# Simulator runs
# ----------------------------------------------------------------------------
define sim_run_rules
$(TEST_BUILD)/sim/$(1)/result: FORCE
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@cd $$(@D) && $(CPU_TIME) timeout --kill-after=10 $(TEST_TIMEOUT) \
	  $$(call SIM_RUN,$(TEST_TOP.$(1)),$(TEST_SOURCES.$(1)),$(TEST_C.$(1)),$(TEST_SEED.$(1)),$(TEST_ARGS.$(1)),$(TEST_RANDOM.$(1))) \
	  > sim.log 2>&1; echo $$$$? > exit_code
	$$(call judge,$$(@D),$(1))
endef

$(foreach test,$(TESTS),$(eval $(call sim_run_rules,$(test))))

# ----------------------------------------------------------------------------
# Verilator runs
# ----------------------------------------------------------------------------
# The Verilator runs are the coverage runs of dv/coverage, made once by
# whichever of make test and make coverage comes first. The lock keeps the
# two from building the same model at once under make -j.
VLT_RUNS    := $(abspath $(BUILD))/coverage/run
VLT_BUILDS  := $(abspath $(BUILD))/coverage/build
VLT_RESULTS := $(VERILATOR_TESTS:%=$(VLT_RUNS)/%/result)
VLT_LOCK    := $(abspath $(BUILD))/coverage.lock

verilator-runs:
	@mkdir -p $(dir $(VLT_LOCK))
	@flock $(VLT_LOCK) $(MAKE) --no-print-directory -C $(ROOT)/dv/coverage runs \
	  BUILD=$(abspath $(BUILD)) RUNS="$(VERILATOR_TESTS)"

$(VLT_RESULTS): verilator-runs ;

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# Every known issue line is a test name and a reason. A listed test that
# fails is reported as KNOWN-FAIL and does not fail the run. A listed test
# that passes is reported as KNOWN-PASS, so its line can be removed.
# $(call summary,result-files)
define summary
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
for result in $(1); do \
  case $$result in $(VLT_RUNS)/*) flow=verilator ;; *) flow=sim ;; esac; \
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
$(call cpu_summary,$(1)) \
echo "known issues: $$known_fail still failing, $$known_pass now passing"; \
echo "tests: $$passed passed, $$failed failed"; \
if [ $(words $(1)) = 0 ]; then echo "no tests are declared"; status=1; fi; \
exit $$status
endef

# $(call cpu_summary,result-files)
#
# Prints the total CPU time of the runs and of the Verilator builds they
# used, and the largest of them. A Verilator build is counted once, however
# many runs share it. GNU time puts an exit status line ahead of the times
# of a failed run, so only the cpu line is read.
cpu_seconds = awk '$$1 == "cpu" { s = $$2 + $$3; found = 1 } END { if (found) printf "%.2f\n", s }'

define cpu_summary
cpu_list=$$(mktemp); builds=; untimed=; \
for result in $(1); do \
  dir=$$(dirname $$result); name=$$(basename $$dir); \
  case $$result in $(VLT_RUNS)/*) flow=verilator ;; *) flow=sim ;; esac; \
  seconds=$$($(cpu_seconds) $$dir/cpu_time 2>/dev/null); \
  if [ -n "$$seconds" ]; then echo "$$seconds $$flow $$name" >> $$cpu_list; \
  else untimed="$$untimed $$flow:$$name"; fi; \
  if [ $$flow = verilator ] && [ -s $$dir/build_of ]; then builds="$$builds $$(cat $$dir/build_of)"; fi; \
done; \
for build in $$(echo $$builds | tr ' ' '\n' | sort -u); do \
  seconds=$$($(cpu_seconds) $(VLT_BUILDS)/$$build/cpu_time 2>/dev/null); \
  if [ -n "$$seconds" ]; then echo "$$seconds build $$build" >> $$cpu_list; \
  else untimed="$$untimed build:$$build"; fi; \
done; \
echo; \
echo "CPU time (user + sys), largest $(CPU_LARGEST)"; \
sort -k1,1nr $$cpu_list | head -n $(CPU_LARGEST) | \
  awk '{ printf "  %9.1f s  %-10s %s\n", $$1, $$2, $$3 }'; \
awk '{ total += $$1 } END { printf "CPU time: %.1f s (%.1f min) in %d timed runs and builds\n", total, total / 60, NR }' $$cpu_list; \
if [ -n "$$untimed" ]; then echo "no CPU time for:$$untimed"; fi; \
rm -f $$cpu_list; \
echo;
endef

RESULTS         := $(SUITE_TESTS:%=$(TEST_BUILD)/sim/%/result) $(VLT_RESULTS)
REGRESS_RESULTS := $(REGRESS_TESTS:%=$(TEST_BUILD)/sim/%/result)

# The Verilator runs are asked for first, so that their long builds start
# early under make -j
test: $(VLT_RESULTS) $(SUITE_TESTS:%=$(TEST_BUILD)/sim/%/result)
	$(call summary,$(RESULTS))

# Extra seeds and long runs of checks that make test already makes
regress: $(REGRESS_RESULTS)
	$(call summary,$(REGRESS_RESULTS))

list:
	@$(foreach test,$(TESTS),echo "$(test) $(TEST_TOP.$(test)) seed $(TEST_SEED.$(test))";)

clean:
	rm -rf $(TEST_BUILD)

FORCE:
