# ============================================================================
# tools.mk : command lines of the team's EDA tools
# ============================================================================

# ----------------------------------------------------------------------------
# Programs
# ----------------------------------------------------------------------------
SIM_TOOL    ?= poppy
SYNTH_TOOL  ?= gatesyn
ROUTER_TOOL ?= laypnr
EQUIV_TOOL  ?= eqcheck

TOOLS_CI  = $(SIM_TOOL) $(SYNTH_TOOL)
TOOLS_ALL = $(SIM_TOOL) $(SYNTH_TOOL) $(ROUTER_TOOL) $(EQUIV_TOOL)

TOOLS_VERSIONS = $(SIM_TOOL) --version; \
                 $(SYNTH_TOOL) --version; \
                 $(ROUTER_TOOL) -version; \
                 $(EQUIV_TOOL) --version

TOOLS_THREADS ?= $(shell nproc)

# A .f list is read relative to its own folder
tool_sources = $(foreach source,$(1),$(if $(filter %.f,$(source)),-F $(source),$(source)))

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
# $(call SIM_RUN,top,sources,c-files,seed,plusargs,random-start-modules)
#
# Compiles and runs in the current folder, which also receives the
# simulator's own build folder. Each instance of a random-start module
# begins in a random two-state value drawn from the seed instead of X.
#
# Each run takes one thread, because make already runs a test on every
# core. The default build threads nearly doubled the CPU time of a
# top-level test and did not shorten it.
SIM_THREADS ?= 1

SIM_RUN = $(SIM_TOOL) sim \
          --timescale $(SIM_TIMESCALE) \
          --threads $(SIM_THREADS) \
          --build-threads $(SIM_THREADS) \
          $(call tool_sources,$(2)) \
          $(foreach folder,$(sort $(dir $(3))),--c-include $(folder)) $(3) \
          --top $(1) \
          --seed $(4) \
          $(if $(strip $(6)),--two-state=random:$(4)) \
          $(foreach module,$(6),--two-state-module $(module)) \
          $(5)

# ----------------------------------------------------------------------------
# Synthesis lint
# ----------------------------------------------------------------------------
# $(call ELAB_LINT,top,file-list)
#
# Fails on a latch, a combinational loop, or an undriven or multiply
# driven net.
ELAB_LINT = $(SYNTH_TOOL) lint \
            --top $(1) \
            --rules chip \
            --no-latches \
            -F $(2)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# $(call SYNTH,top,file-list,sdc,netlist,stages-folder)
#
# SYNTH_LIBS lists the Liberty files, macros last. Registers keep their
# polarity so the netlist can be proved against the RTL.
SYNTH = $(SYNTH_TOOL) \
        --top $(1) \
        $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
        --sdc $(3) \
        --same-polarity \
        --threads $(TOOLS_THREADS) \
        --stages $(5) \
        -o $(4) \
        -F $(2)

# $(call SYNTH_TIMED,top,file-list,sources,defines,sdc,out-folder,paths)
#
# Synthesis by tools/ms_synth.tcl with a timing report of the worst paths.
# The tool's exit status goes into the report check, which also fails on a
# report section that is missing. SYNTH_EFFORT is low, medium, high or max.
# SYNTH_PARAMS gives parameters of the top as NAME=VALUE words, and
# SYNTH_UNITS the instance paths of its units, between which the worst path
# is reported.
SYNTH_EFFORT ?= medium
SYNTH_PARAMS ?=
SYNTH_UNITS  ?=

SYNTH_TIMED = mkdir -p $(6) && \
              { $(SYNTH_TOOL) tools/ms_synth.tcl \
                  -top $(1) \
                  -list $(2) \
                  $(foreach source,$(3),-source $(source)) \
                  $(foreach define,$(4),-define $(define)) \
                  $(foreach param,$(SYNTH_PARAMS),-param $(param)) \
                  $(foreach unit,$(SYNTH_UNITS),-unit $(unit)) \
                  -sdc $(5) \
                  -out $(6) \
                  $(foreach lib,$(SYNTH_LIBS),-lib $(lib)) \
                  $(foreach pattern,$(SYNTH_DONT_USE),-dont_use '$(pattern)') \
                  -threads $(TOOLS_THREADS) \
                  -effort $(SYNTH_EFFORT) \
                  -paths $(7) \
                  > $(6)/synth.log 2>&1; \
                echo $$? > $(6)/synth.status; } ; \
              $(PYTHON) tools/synth_report.py \
                --log $(6)/synth.log \
                --status $(6)/synth.status \
                --paths $(7) \
                --top $(1) \
                $(if $(strip $(SYNTH_UNITS)),--units) \
                --summary $(6)/summary.txt

# ----------------------------------------------------------------------------
# Place and route
# ----------------------------------------------------------------------------
# $(call PNR,design-config,netlist)
#
# Runs the stock OpenROAD flow with the router in place of openroad and the
# synthesis netlist in place of the flow's own synthesis. A floorplan hook
# has the router give the virtual clock of the port delays the arrival of
# the clock tree at the registers, at every later step.
PNR = $(MAKE) -f $(FLOW_HOME)/Makefile \
      DESIGN_CONFIG=$(1) \
      OPENROAD_EXE=$(shell command -v $(ROUTER_TOOL)) \
      SYNTH_NETLIST_FILES=$(2) \
      POST_FLOORPLAN_TCL=$(abspath tools/align_port_clocks.tcl)

# $(call PNR_UNIT,unit,design-config,work-folder)
#
# One unit from the netlist in work-folder/synth to a routed layout, with the
# flow's logs, reports and results below work-folder.
PNR_UNIT = $(call PNR,$(2),$(3)/synth/$(1).v) \
           WORK_HOME=$(3) \
           MS_UNIT=$(1) \
           MS_NETLIST=$(3)/synth/$(1).v \
           NUM_CORES=$(TOOLS_THREADS)

# $(call PNR_REPORT,unit,work-folder)
#
# Fails on a negative setup or hold slack at either corner, a router DRC
# violation, an unrouted net, and a report section or line it cannot read.
PNR_REPORT = $(PYTHON) tools/layout_report.py \
             --unit $(1) \
             --reports $(2)/reports/asap7/$(1)/base \
             --logs $(2)/logs/asap7/$(1)/base \
             --summary $(2)/summary.txt

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
# $(call EQUIV_REF,top,file-list,reference)
EQUIV_REF = $(SYNTH_TOOL) ref \
            --top $(1) \
            -o $(3) \
            -F $(2)

# $(call EQUIV,job-file)
#
# Exit 0 is the only pass. Exit 2 means no answer and can hide a real fault.
EQUIV = $(EQUIV_TOOL) --config $(1)

# ----------------------------------------------------------------------------
# Equivalence runs
# ----------------------------------------------------------------------------
# $(call EQUIV_UNIT,top,file-list,sources,defines,netlist,stages,folder,label)
#
# Writes the reference of top from the RTL and proves the netlist against it
# by tools/ms_equiv.py, with the stages of the synthesis run behind the
# netlist as hints. EQUIV_PARAMS gives the parameters of the top that the
# netlist was built with, as NAME=VALUE words, and EQUIV_BOXES the modules
# that it keeps as black boxes. EQUIV_MEMORY caps the checker's memory in GB
# (0 leaves it to the checker). Exit 0 of the checker is the only pass.
EQUIV_BUDGET ?= 3600
EQUIV_MEMORY ?= 0
EQUIV_CLOCKS ?= clk

EQUIV_UNIT = $(PYTHON) tools/ms_equiv.py \
             --top $(1) \
             --list $(2) \
             $(foreach source,$(3),--source $(source)) \
             $(foreach define,$(4),--define $(define)) \
             $(foreach param,$(EQUIV_PARAMS),--param $(param)) \
             $(foreach box,$(EQUIV_BOXES),--blackbox $(box)) \
             $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
             $(foreach clock,$(EQUIV_CLOCKS),--clock $(clock)) \
             $(foreach cell,$(EQUIV_IGNORED_CELLS),--ignore-cell '$(cell)') \
             --netlist $(5) \
             --stages $(6) \
             --work $(7) \
             --label $(8) \
             --budget $(EQUIV_BUDGET) \
             --memory $(EQUIV_MEMORY) \
             --synth-tool $(SYNTH_TOOL) \
             --equiv-tool $(EQUIV_TOOL)

# $(call SYNTH_BOXED,top,file-list,sources,defines,sdc,out-folder,boxes)
#
# Synthesis of top with the modules in boxes kept as black boxes, for a
# proof of the logic around them. Boxes are named by their parameters, as
# the reference names them.
SYNTH_BOXED = mkdir -p $(6) && \
              $(SYNTH_TOOL) \
                --top $(1) \
                $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
                $(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)') \
                --sdc $(5) \
                --same-polarity \
                --threads $(TOOLS_THREADS) \
                --stages $(6)/stages \
                --boxes-by-parameters \
                $(foreach box,$(7),--blackbox $(box)) \
                $(foreach define,$(4),-D $(define)) \
                -o $(6)/$(1).v \
                -F $(2) $(3) \
                > $(6)/synth.log 2>&1 || \
              { echo "synthesis of $(1) failed, see $(6)/synth.log"; exit 1; }

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# Added to SIM_RUN's plusargs for a netlist, which runs on the cell models
# with their specify blocks off
SIM_GATE = -nospecify
