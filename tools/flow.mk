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

# Synthesis: elaboration check that refuses latches, combinational loops, and undriven or
# multiply driven nets under the hand-written chip rules
SYNTH          := gatesyn
synth_version   = $(SYNTH) --version

# $(call synth_check,TOP,MACRO_PORTS,FILE_LIST)
synth_check     = $(SYNTH) lint --top $(1) --rules chip --no-latches --ours $(2) --empty-blackboxes -f $(3)

# Place and route, and equivalence (not yet used by a target)
PNR            := laypnr
pnr_version     = $(PNR) --version
EQUIV          := eqcheck
equiv_version   = $(EQUIV) --version
