# Team tool command lines, included by the top-level Makefile

# Simulator: compiles and runs in one step, exits 1 on $error or a failed assertion
SIM            := poppy
SIM_FLAGS      ?=
sim_version     = $(SIM) --version

# $(call sim_run,FILE_LIST,TOP,SEED,EXTRA): compile and run a testbench
sim_run         = $(SIM) sim $(SIM_FLAGS) -f $(1) --top $(2) --seed $(3) $(4)

# $(call sim_compile,FILE_LIST,TOP): compile only, to tell a build error from a failing test
sim_compile     = $(SIM) sim $(SIM_FLAGS) -f $(1) --top $(2) --lint-only

# $(call sim_random_start,SEED,MODULE): random start state of every register in MODULE
sim_random_start = --two-state=random:$(1) --two-state-module $(2)

# Error lines of a run. Every $error, $fatal and failed assertion prints a line that begins with
# ERROR: or FATAL:, while a run-time error of the simulator itself (a failed $cast, an access through
# a null handle) prints FILE:LINE: error: with no tag in front. Either makes the run exit with status 1.
sim_error_line  := ^(ERROR|FATAL):|^[^[:space:]:]+:[0-9]+: error:
sim_fail_status := 1

# A testbench's own failure line, from the $error of fail() in dv/tb/kh_tb_pkg.sv or in a unit
# testbench under dv/, which alone print the marker; a checker under rtl/ never matches. The group
# is the message after the marker.
sim_failure_line := ^ERROR: dv/\S+\.sv:[0-9]+: test failure: (.*)

# Samples of those error lines, from which make verdict-check plants its logs
sim_error_samples := tools/sim_error_lines.txt

# Synthesis: elaboration check that refuses latches, combinational loops, and undriven or
# multiply driven nets under the hand-written chip rules
SYNTH          := gatesyn
synth_version   = $(SYNTH) --version

# $(call synth_check,TOP,MACRO_PORTS,FILE_LIST)
synth_check     = $(SYNTH) lint --top $(1) --rules chip --no-latches --ours $(2) --empty-blackboxes -f $(3)

# Place and route, and equivalence
PNR            := laypnr
pnr_version     = $(PNR) --version
EQUIV          := eqcheck
equiv_version   = $(EQUIV) --version

# Synthesis of the whole design at ASAP7's slow corner (SS, 0.63 V, 100 C) with RVT cells alone,
# the Vt that the layout's cell LEF and GDS carry. The macros' Liberty (in ns) comes last, because
# the first library sets the time unit (ps).
SYNTH_PLATFORM    ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR      = $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_CELL_LIBS    = $(addprefix $(SYNTH_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                       asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                       asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                       asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                       asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS   = $(sort $(wildcard $(SYNTH_LIB_DIR)/fakeram*.lib))
SYNTH_LEFS         = $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
                     $(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                     $(sort $(wildcard $(SYNTH_PLATFORM)/lef/fakeram*.lef))
SYNTH_DONT_USE     = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS     ?= 8
SYNTH_EFFORT      ?= medium
SYNTH_SCRIPT       = $(CURDIR)/tools/synth.tcl
SYNTH_SUMMARY      = $(CURDIR)/tools/synth_summary.py

# $(call synth_run,TREE,TOP,FILE_LIST,SDC,RESET,UNITS,OUT_DIR): synthesize TOP from the sources
# of TREE (FILE_LIST names them relative to TREE); SDC and OUT_DIR are absolute
synth_run = (cd $(1) && \
  SYNTH_TOP='$(2)' SYNTH_FILE_LIST='$(3)' SYNTH_SDC='$(4)' SYNTH_RESET='$(5)' SYNTH_UNITS='$(6)' \
  SYNTH_OUT='$(7)' SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
  SYNTH_LEFS='$(SYNTH_LEFS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(SYNTH_THREADS)' \
  SYNTH_EFFORT='$(SYNTH_EFFORT)' $(SYNTH) $(SYNTH_SCRIPT))

# $(call synth_summary,OUT_DIR,UNITS,SOURCE): the summary table of the reports in OUT_DIR, whose
# sources SOURCE names
synth_summary = python3 $(SYNTH_SUMMARY) --dir $(1) --units '$(2)' --source "$(3)"

# Layout units: each unit is synthesized alone, with the stages that guide its equivalence check
PNR_CORES         ?= 4
PNR_EXE            = $(shell command -v $(PNR))
PNR_SYNTH_SCRIPT   = $(CURDIR)/tools/unit_synth.tcl
EQUIV_SCRIPT       = $(CURDIR)/tools/equiv_unit.sh
EQUIV_BUDGET      ?= 3600
EQUIV_LIBS         = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# $(call pnr_synth,TOP,FILE_LIST,SDC,RESET,OUT_DIR): SDC and OUT_DIR are absolute
pnr_synth = SYNTH_TOP='$(1)' SYNTH_FILE_LIST='$(2)' SYNTH_SDC='$(3)' SYNTH_RESET='$(4)' \
  SYNTH_OUT='$(5)' SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
  SYNTH_LEFS='$(SYNTH_LEFS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(PNR_CORES)' \
  SYNTH_EFFORT='$(SYNTH_EFFORT)' $(SYNTH) $(PNR_SYNTH_SCRIPT)

# Clock tree options, the flow's own two and a skew limit. Without the limit laypnr's tree builder
# clocks the registers of a unit with macros about 250 ps after the macros, which every input pays
# for in hold buffers and every registered output in setup time.
PNR_CTS_ARGS      ?= -sink_clustering_enable -repair_clock_nets -max_skew 50

# $(call pnr_flow,CONFIG,TOP,NETLIST,WORK_DIR): the stock flow with laypnr in place of openroad, all
# paths absolute. The flow gets a make of its own, so that no option of this one reaches it.
pnr_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG='$(1)' PNR_TOP='$(2)' PNR_NETLIST='$(3)' WORK_HOME='$(4)' \
  OPENROAD_EXE='$(PNR_EXE)' NUM_CORES=$(PNR_CORES) CTS_ARGS='$(PNR_CTS_ARGS)'

# $(call equiv_unit,TOP,FILE_LIST,NETLIST,STAGES_DIR,WORK_DIR): writes WORK_DIR/equivalence.result
equiv_unit = $(EQUIV_SCRIPT) '$(1)' '$(2)' '$(3)' '$(4)' '$(5)' $(EQUIV_BUDGET) $(PNR_CORES) $(EQUIV_LIBS)

# Netlist simulation: the kit's cell models with timing off, so that registers start at x
SIM_CELL_MODELS    = $(sort $(wildcard $(SYNTH_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))

# $(call sim_netlist_run,NETLIST,FILE_LIST,TOP,SEED,EXTRA): FILE_LIST holds the models and the testbench
sim_netlist_run = $(SIM) sim $(SIM_FLAGS) -nospecify --timescale 1ns/1ps $(addprefix -v ,$(SIM_CELL_MODELS)) $(1) -f $(2) \
  --top $(3) --seed $(4) $(5)

# Timing of the assembled block: the top level is synthesized with the layout units as black boxes,
# and laypnr times it with the units' routed netlists and parasitics
PNR_TOP_SYNTH_SCRIPT = $(CURDIR)/tools/top_synth.tcl
PNR_TOP_THREADS     ?= 2

# $(call pnr_top_synth,TOP,FILE_LIST,SDC,RESET,BOXES,OUT_DIR): SDC and OUT_DIR are absolute
pnr_top_synth = SYNTH_TOP='$(1)' SYNTH_FILE_LIST='$(2)' SYNTH_SDC='$(3)' SYNTH_RESET='$(4)' \
  SYNTH_BOXES='$(5)' SYNTH_OUT='$(6)' SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' \
  SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' SYNTH_LEFS='$(SYNTH_LEFS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
  SYNTH_THREADS='$(PNR_TOP_THREADS)' SYNTH_EFFORT='$(SYNTH_EFFORT)' $(SYNTH) $(PNR_TOP_SYNTH_SCRIPT)

# $(call pnr_top_timing,SCRIPT): an OpenROAD Tcl script, with its settings in the environment
pnr_top_timing = $(PNR) -no_init -no_splash -exit -threads $(PNR_TOP_THREADS) $(1)

# Mutant equivalence: the mutated module is synthesized and its netlist proved against the design's
# RTL and the mutant's own, both from reset
EQUIV_MUTANT_SCRIPT  = $(CURDIR)/tools/equiv_mutant.sh
EQUIV_MUTANT_BUDGET ?= 1800
EQUIV_MUTANT_THREADS ?= 2

# $(call equiv_mutant,TOP,DESIGN_TREE,MUTANT_TREE,FILE_LIST,SDC,RESET,WORK_DIR): writes
# WORK_DIR/equivalence.result
equiv_mutant = $(EQUIV_MUTANT_SCRIPT) '$(1)' '$(2)' '$(3)' '$(4)' '$(5)' '$(6)' '$(7)' \
  $(EQUIV_MUTANT_BUDGET) $(EQUIV_MUTANT_THREADS) '$(SYNTH_DONT_USE)' $(EQUIV_LIBS)
