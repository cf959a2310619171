# Khulna-IFU build and test

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules

# Simulator and synthesis command lines
include tools/flow.mk

# Every tool runs from the repository root. File lists (*.f) name files from the root, are read
# with -f and may include another list with a "-f LIST" line.
BUILD         := build
TOP           := kh_ifu
RTL_LIST      := rtl/kh_ifu.f
CHECKER_LIST  := rtl/kh_ifu_checkers.f
MODEL_LIST    := dv/ram/ram_models.f
TB_LIST       := dv/tb/kh_tb.f
MACRO_PORTS   := syn/fakeram_ports.sv
LINT_WAIVERS  := rtl/lint_waivers.vlt
TEST_LIST     := dv/tests/top_tests.txt
KNOWN_ISSUES  := dv/tests/known_issues.txt
KERNEL_DIR    := $(BUILD)/kernels
TEST_DIR      := $(BUILD)/test
TEST_TIMEOUT  ?= 1800
RUN_TEST      := scripts/run_test.sh --errors '$(sim_error_line)' --fail-status $(sim_fail_status)
UNIT_SEED     ?= 1

# Unit tests: dv/unit/NAME/NAME.f with top module tb
UNIT_TESTS    := $(sort $(notdir $(wildcard dv/unit/*)))
UNIT_RESULTS  := $(UNIT_TESTS:%=$(TEST_DIR)/unit_%.result) $(TEST_DIR)/unit_ref_model.result

# Top-level tests: one line each in the test list, name first and seed last
TOP_TESTS     := $(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$1}' $(TEST_LIST) 2>/dev/null)
TOP_RESULTS   := $(TOP_TESTS:%=$(TEST_DIR)/%.result)

# The summary checks that every known-issue line naming one of these tests has a pin
TEST_NAMES    := $(TOP_TESTS) $(UNIT_TESTS:%=unit_%) unit_ref_model
TEST_SUMMARY  := scripts/test_summary.py --known $(KNOWN_ISSUES) --tests '$(TEST_NAMES)' \
                 --failure-line '$(sim_failure_line)'

.PHONY: help lint lint-verilator lint-slang elab test unit-tests top-tests run-test compile-test \
        kernels check-lists check-test-list verdict-check mutants mutants-ci mutants-draw mutants-equiv \
        mutant-proof synth clean FORCE \
        regs-header regs-check formal \
        $(UNIT_TESTS:%=test-%) test-ref-model

help:
	@echo "make lint           Verilator and slang on the design, alone and with its checkers,"
	@echo "                    and the register header, offsets, ID and document against $(REGS_TABLE)"
	@echo "make regs-header    generate $(REGS_HEADER) from $(REGS_TABLE)"
	@echo "make elab           synthesis elaboration check of $(TOP)"
	@echo "make test           every unit test and every line of $(TEST_LIST)"
	@echo "make verdict-check  the verdict scripts on planted runs and known-issue lists, no simulation"
	@echo "make test-NAME      one unit test: $(UNIT_TESTS:%=test-%) test-ref-model"
	@echo "make run-test TEST=NAME   one test by its name in the summary"
	@echo "make formal         every SymbiYosys proof in formal/, report in $(FORMAL_DIR)/report.txt"
	@echo "make mutants        every row of the mutant table; make mutants-ci: joined units only"
	@echo "                    (MUTANT_JOBS=N runs N rows at a time)"
	@echo "make mutants-draw UNITS='...'   add rows for units to the mutant table"
	@echo "make mutants-equiv  the equivalence proof of every row in $(MUTANT_EQUIVALENT) and of the"
	@echo "                    control rows $(MUTANT_CONTROLS), which must differ (MUTANT_ROWS='...' for some)"
	@echo "make throughput     the four kernels at a fixed commit latency and a sweep, report in build/throughput"
	@echo "make synth          synthesis at the slow corner, summary in $(SYNTH_DIR)/timing_summary.txt"
	@echo "                    (SYNTH_TREE=DIR synthesizes the rtl/ of another work tree)"
	@echo "make pnr            layout of every unit, or PNR_UNIT='ftq ...', with equivalence and a summary"
	@echo "make pnr-summary    the summary of the units' last layout runs"
	@echo "make pnr-top        timing of the assembled $(TOP) from the unit layouts, report in $(PNR_DIR)/top/summary.txt"
	@echo "make pnr-budgets    write the units' port budgets (syn/pnr/budgets/) from rtl/kh_ifu.sv"
	@echo "make netlist-sim    the synthesized netlist of $(TOP) in a kernel test and a test of its outputs"
	@echo "                    after reset from unknown state (long, not in CI)"
	@echo "make netlist-sim-planted   the reset test on a copy of the netlist with a planted bug, which must fail"
	@echo "make bist-pass      a full BIST pass at the reset interval under kernel load (long, not in CI)"
	@echo "make decay-run      millions of cycles at one upset every 10,000 cycles, WAY_COUNT decay (long, not in CI)"
	@echo "make soak           the random test lines again on SOAK_SEEDS (default 1001 to 1020), table in $(SOAK_DIR)"
	@echo "make coverage       the testbenches again in Verilator: line, branch and cover-point report in build/coverage"
	@echo "make clean          remove what these targets built"

# Every file that a shipped list names must exist
check-lists:
	@status=0; \
	for list in $(RTL_LIST) $(CHECKER_LIST) $(MODEL_LIST); do \
	  for file in $$(grep -v '^[[:space:]]*\(#\|//\|-f\|$$\)' $$list); do \
	    if [ ! -f "$$file" ]; then echo "$$list names $$file, which is missing"; status=1; fi; \
	  done; \
	done; \
	exit $$status

# Register header: generated from the register table, and checked against a fresh generation and
# the package's offsets
REGS_TABLE    := rtl/regs/kh_regs.csv
REGS_HEADER   := include/kh_ifu_regs.h
REGS_GEN      := scripts/gen_regs_header.py

regs-header:
	python3 $(REGS_GEN) --csv $(REGS_TABLE) --header $(REGS_HEADER)

regs-check:
	python3 $(REGS_GEN) --csv $(REGS_TABLE) --header $(REGS_HEADER) --check

# Lint: Verilator and slang, each on the design alone and on the design with its bound checkers
VERILATOR_LINT := verilator --lint-only -Wall --timing $(LINT_WAIVERS)
SLANG_LINT     := slang -q -Werror --error-limit 0

lint: regs-check lint-verilator lint-slang

lint-verilator: check-lists
	@echo "lint: Verilator on $(TOP)"
	$(VERILATOR_LINT) -f $(MODEL_LIST) -f $(RTL_LIST) --top-module $(TOP)
	@echo "lint: Verilator on $(TOP) with checkers"
	$(VERILATOR_LINT) -f $(MODEL_LIST) -f $(RTL_LIST) -f $(CHECKER_LIST) --top-module $(TOP)

lint-slang: check-lists
	@echo "lint: slang on $(TOP)"
	$(SLANG_LINT) -f $(MODEL_LIST) -f $(RTL_LIST) --top $(TOP)
	@echo "lint: slang on $(TOP) with checkers"
	$(SLANG_LINT) -f $(MODEL_LIST) -f $(RTL_LIST) -f $(CHECKER_LIST) --top $(TOP)

# Elaboration as synthesis reads it, with the macros as black boxes
elab: check-lists
	@echo "elab: $(TOP)"
	$(call synth_check,$(TOP),$(MACRO_PORTS),$(RTL_LIST))

# Kernel images and committed-PC traces for the kernel tests
$(KERNEL_DIR)/.built: scripts/kernel_trace.py $(wildcard dv/tests/cases/kernels/*)
	python3 scripts/kernel_trace.py $(KERNEL_DIR)
	touch $@

kernels: $(KERNEL_DIR)/.built

# Test runs: a recipe records PASS or FAIL and never stops make, so every test runs and the
# summary decides. A test named in the known-issue list is run and reported, and its failure does
# not fail the summary if it ended at its own TEST FAILED with every error line matched by a pin.
# Write the list under a name of this shell's own, so that two make calls never share a half-written
# file, and replace it only when it changed
$(TEST_DIR)/top.f: FORCE
	@mkdir -p $(@D)
	@new=$@.new.$$$$; printf -- '-f %s\n' $(MODEL_LIST) $(RTL_LIST) $(CHECKER_LIST) $(TB_LIST) > $$new; \
	cmp -s $$new $@ && rm $$new || mv $$new $@

$(TEST_DIR)/unit_%.result: FORCE
	@$(RUN_TEST) unit_$* $(TEST_DIR) $(TEST_TIMEOUT) \
	  $(call sim_run,dv/unit/$*/$*.f,tb,$(UNIT_SEED),$(UNIT_ARGS_$*))

$(TEST_DIR)/unit_ref_model.result: FORCE | $(KERNEL_DIR)/.built
	@$(RUN_TEST) unit_ref_model $(TEST_DIR) $(TEST_TIMEOUT) \
	  $(call sim_run,dv/model/ref_selftest.f,tb,$(UNIT_SEED),+kernel_dir=$(KERNEL_DIR))

# A line's fields after the name and before the seed are plusargs; +random_start also asks the
# simulator for a random start state of every register in the design
$(TEST_DIR)/%.result: $(TEST_DIR)/top.f FORCE | $(KERNEL_DIR)/.built
	@line=$$(awk -v name='$*' '!/^[[:space:]]*#/ && $$1 == name' $(TEST_LIST)); \
	seed=$$(echo "$$line" | awk '{print $$NF}'); \
	plusargs=$$(echo "$$line" | awk '{for (i = 2; i < NF; i++) printf "%s ", $$i}'); \
	extra=""; \
	case " $$plusargs " in *" +random_start "*) extra="$(call sim_random_start,$$seed,$(TOP))";; esac; \
	$(RUN_TEST) $* $(TEST_DIR) $(TEST_TIMEOUT) \
	  $(call sim_run,$(TEST_DIR)/top.f,tb,$$seed,$$extra +kernel_dir=$(KERNEL_DIR) $$plusargs)

# Each line: name, optional plusargs, a decimal seed; names are unique
check-test-list:
	@awk '!/^[[:space:]]*(#|$$)/ { \
	  if (NF < 2 || $$NF !~ /^[0-9]+$$/) { print FILENAME ":" NR ": needs a name, plusargs and a seed"; bad = 1 } \
	  if ($$1 in seen) { print FILENAME ":" NR ": " $$1 " is listed twice"; bad = 1 } \
	  seen[$$1] = 1 } END { exit bad }' $(TEST_LIST)
	@test -f $(KNOWN_ISSUES) || { echo "$(KNOWN_ISSUES) is missing"; exit 1; }

# The verdict rules of run_test.sh, the summary and the coverage report on planted runs and lists,
# without a simulation
verdict-check:
	@python3 scripts/verdict_check.py --known $(KNOWN_ISSUES) \
	  --sim-errors '$(sim_error_line)' --sim-fail-status $(sim_fail_status) --sim-samples $(sim_error_samples) \
	  --sim-failure-line '$(sim_failure_line)' \
	  --cov-errors '$(COV_ERROR_LINE)' --cov-fail-status $(COV_FAIL_STATUS) --cov-samples $(COV_ERROR_SAMPLES) \
	  --cov-failure-line '$(COV_FAILURE_LINE)'

unit-tests: $(UNIT_RESULTS)
	@$(TEST_SUMMARY) $^

top-tests: check-test-list $(TOP_RESULTS)
	@$(TEST_SUMMARY) $(TOP_RESULTS)

# The summary comes last, after any lint or elab named with it, so its line ends the output
test: check-test-list check-lists $(UNIT_RESULTS) $(TOP_RESULTS) | $(filter lint elab,$(MAKECMDGOALS))
	@$(TEST_SUMMARY) $(UNIT_RESULTS) $(TOP_RESULTS)

$(UNIT_TESTS:%=test-%): test-%: $(TEST_DIR)/unit_%.result
	@$(TEST_SUMMARY) $<

test-ref-model: $(TEST_DIR)/unit_ref_model.result
	@$(TEST_SUMMARY) $<

# One test by its summary name (unit_NAME or a top-level test name)
run-test: $(TEST_DIR)/$(TEST).result
	@$(TEST_SUMMARY) $<

# Compile only the build that TEST runs
compile-test: $(TEST_DIR)/top.f
	@case "$(TEST)" in \
	  unit_ref_model) $(call sim_compile,dv/model/ref_selftest.f,tb) ;; \
	  unit_*) $(call sim_compile,dv/unit/$(TEST:unit_%=%)/$(TEST:unit_%=%).f,tb) ;; \
	  *) $(call sim_compile,$(TEST_DIR)/top.f,tb) ;; \
	esac

# Throughput: the four kernels into a back end that never stalls, at a fixed commit latency and in a
# sweep of commit latencies. The report gives the figures and does not compare them in CI; it fails
# only when a run fails, a figure is missing or the cycle classes of a run do not add up to its
# measured cycles.
THROUGHPUT_DIR     := $(BUILD)/throughput
THROUGHPUT_KERNELS := conv_int8 fir quicksort kalman
THROUGHPUT_LATENCY := 6
THROUGHPUT_SWEEP   := 2 4 7 10 14 20
THROUGHPUT_RUNS    := $(foreach kernel,$(THROUGHPUT_KERNELS),$(foreach latency,$(sort $(THROUGHPUT_LATENCY) \
                        $(THROUGHPUT_SWEEP)),$(THROUGHPUT_DIR)/$(kernel)_commit$(latency).result))

.PHONY: throughput

$(THROUGHPUT_DIR)/%.result: $(TEST_DIR)/top.f FORCE | $(KERNEL_DIR)/.built
	@kernel=$$(echo '$*' | sed 's/_commit[0-9]*$$//'); latency=$$(echo '$*' | sed 's/.*_commit//'); \
	$(RUN_TEST) $* $(THROUGHPUT_DIR) $(TEST_TIMEOUT) \
	  $(call sim_run,$(TEST_DIR)/top.f,tb,1,+kernel_dir=$(KERNEL_DIR) +test=throughput +kernel=$$kernel +commit_latency=$$latency)

# Degraded throughput: each kernel replayed for about 160,000 instructions at the fixed commit latency,
# healthy and with two BTB ways retired through RETIRE and one upset every 10,000 cycles
THROUGHPUT_DEGRADED := $(foreach kernel,$(THROUGHPUT_KERNELS),$(THROUGHPUT_DIR)/$(kernel)_healthy.result \
                         $(THROUGHPUT_DIR)/$(kernel)_degraded.result)

$(THROUGHPUT_DIR)/%_healthy.result: $(TEST_DIR)/top.f FORCE | $(KERNEL_DIR)/.built
	@$(RUN_TEST) $*_healthy $(THROUGHPUT_DIR) $(TEST_TIMEOUT) \
	  $(call sim_run,$(TEST_DIR)/top.f,tb,1,+kernel_dir=$(KERNEL_DIR) +test=ecc_healthy +kernel=$* +commit_latency=$(THROUGHPUT_LATENCY))

$(THROUGHPUT_DIR)/%_degraded.result: $(TEST_DIR)/top.f FORCE | $(KERNEL_DIR)/.built
	@$(RUN_TEST) $*_degraded $(THROUGHPUT_DIR) $(TEST_TIMEOUT) \
	  $(call sim_run,$(TEST_DIR)/top.f,tb,1,+kernel_dir=$(KERNEL_DIR) +test=ecc_degraded +kernel=$* +commit_latency=$(THROUGHPUT_LATENCY))

# The degraded run split in two, outside make throughput: the ways retired without upsets
# (KERNEL_retired) and the upsets without retired ways (KERNEL_upsets)
$(THROUGHPUT_DIR)/%_retired.result: $(TEST_DIR)/top.f FORCE | $(KERNEL_DIR)/.built
	@$(RUN_TEST) $*_retired $(THROUGHPUT_DIR) $(TEST_TIMEOUT) \
	  $(call sim_run,$(TEST_DIR)/top.f,tb,1,+kernel_dir=$(KERNEL_DIR) +test=ecc_degraded +degraded_no_upsets +kernel=$* +commit_latency=$(THROUGHPUT_LATENCY))

$(THROUGHPUT_DIR)/%_upsets.result: $(TEST_DIR)/top.f FORCE | $(KERNEL_DIR)/.built
	@$(RUN_TEST) $*_upsets $(THROUGHPUT_DIR) $(TEST_TIMEOUT) \
	  $(call sim_run,$(TEST_DIR)/top.f,tb,1,+kernel_dir=$(KERNEL_DIR) +test=ecc_degraded +degraded_no_retire +kernel=$* +commit_latency=$(THROUGHPUT_LATENCY))

throughput: $(THROUGHPUT_RUNS) $(THROUGHPUT_DEGRADED)
	@status=0; \
	python3 scripts/throughput_report.py --dir $(THROUGHPUT_DIR) --kernels '$(THROUGHPUT_KERNELS)' \
	  --latency $(THROUGHPUT_LATENCY) --sweep '$(THROUGHPUT_SWEEP)' --degraded > $(THROUGHPUT_DIR)/report.txt || status=$$?; \
	cat $(THROUGHPUT_DIR)/report.txt; exit $$status

# Formal proofs: every formal/NAME/JOB.sby, a few at once. A failed, undecided or timed-out proof
# fails the target. Only a counterexample or an unreached cover can be a known issue, listed as
# formal:PROPERTY with a pin on that result.
FORMAL_DIR     := $(BUILD)/formal
FORMAL_JOBS    ?= 8
FORMAL_TIMEOUT ?= 240

formal:
	python3 scripts/formal.py --dir formal --out $(FORMAL_DIR) --checkers rtl/checkers \
	  --known $(KNOWN_ISSUES) --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

# Mutants: deliberate test bugs applied to copies of rtl/ in build/mutants
MUTANT_TABLE := dv/mutants/table.csv
MUTANT_UNITS := dv/mutants/units.txt
MUTANT_JOBS  ?=
MUTANT_RUN   := python3 scripts/mutants.py run --table $(MUTANT_TABLE) --units $(MUTANT_UNITS) \
                $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

mutants:
	$(MUTANT_RUN) --all

mutants-ci:
	$(MUTANT_RUN) --joined

mutants-draw:
	@test -n "$(UNITS)" || { echo "name the units: make mutants-draw UNITS='fetch align'"; exit 1; }
	python3 scripts/mutants.py draw --table $(MUTANT_TABLE) --units $(MUTANT_UNITS) $(UNITS)

# Equivalence proofs of the surviving rows. The killed control rows must come out different, so
# that a run shows that the proof still finds a difference.
MUTANT_EQUIVALENT := dv/mutants/equivalent.txt
MUTANT_CONTROLS   := 17 29
MUTANT_PROOF_DIR  := $(BUILD)/equiv
MUTANT_PROOF_SDC  := syn/kh_unit.sdc
MUTANT_ROWS       ?=

mutants-equiv:
	python3 scripts/mutant_equiv.py --table $(MUTANT_TABLE) --out $(MUTANT_PROOF_DIR) \
	  $(if $(MUTANT_ROWS),$(MUTANT_ROWS),--listed $(MUTANT_EQUIVALENT) --different $(MUTANT_CONTROLS))

# One proof, which the script above calls: MODULE of the copy TREE against the same module of rtl/
mutant-proof:
	@test -n "$(MODULE)" && test -d "$(TREE)" && test -n "$(DIR)" || \
	  { echo "mutant-proof: give MODULE, TREE (a copy of rtl/ with a row applied) and DIR"; exit 1; }
	@$(call equiv_mutant,$(MODULE),$(CURDIR),$(TREE),$(RTL_LIST),$(abspath $(MUTANT_PROOF_SDC)),rst_n,$(DIR))

# Synthesis of the whole design; the summary fails on a missing or unreadable report
SYNTH_DIR     := $(BUILD)/synth
SYNTH_SDC     := syn/kh_ifu.sdc
SYNTH_TREE    ?= .
SYNTH_RESET   := rst_n
SYNTH_UNITS   := u_bpu u_ftq u_fetch u_align u_decode u_deliver u_uop_cache u_safety

synth:
	@mkdir -p $(SYNTH_DIR)
	@rm -rf $(SYNTH_DIR)/reports $(SYNTH_DIR)/synth.log $(SYNTH_DIR)/wall_seconds.txt \
	  $(SYNTH_DIR)/timing_summary.txt $(SYNTH_DIR)/$(TOP).v
	@echo "synth: $(TOP) from $(SYNTH_TREE)/$(RTL_LIST)"
	@start=$$(date +%s); \
	$(call synth_run,$(SYNTH_TREE),$(TOP),$(RTL_LIST),$(abspath $(SYNTH_SDC)),$(SYNTH_RESET),$(SYNTH_UNITS),$(abspath $(SYNTH_DIR))) \
	  2>&1 | tee $(SYNTH_DIR)/synth.log; \
	echo $$(( $$(date +%s) - start )) > $(SYNTH_DIR)/wall_seconds.txt
	@tree=$$(cd $(SYNTH_TREE) && git rev-parse --short HEAD); \
	if [ -n "$$(cd $(SYNTH_TREE) && git status --porcelain -- rtl)" ]; then tree="$$tree with local changes in rtl/"; fi; \
	$(call synth_summary,$(SYNTH_DIR),$(SYNTH_UNITS),$$tree)

# Full BIST pass at the reset interval under kernel load, kept out of CI for its length: the pass
# length against 4,194,304 cycles, then a run without BIST to the same committed uop, for the
# throughput loss against 2 %
BIST_PASS_DIR    := $(BUILD)/bist_pass
BIST_PASS_KERNEL ?= fir
BIST_PASS_TIMEOUT ?= 3600

.PHONY: bist-pass

bist-pass: $(TEST_DIR)/top.f | $(KERNEL_DIR)/.built
	@$(RUN_TEST) bist_pass_reset $(BIST_PASS_DIR) $(BIST_PASS_TIMEOUT) \
	  $(call sim_run,$(TEST_DIR)/top.f,tb,1,+kernel_dir=$(KERNEL_DIR) +test=bist_pass_reset +kernel=$(BIST_PASS_KERNEL))
	@grep -qx PASS $(BIST_PASS_DIR)/bist_pass_reset.result || { echo "bist-pass: the run with BIST failed"; exit 1; }
	@set -- $$(sed -n 's/^BIST pass at the reset interval: \([0-9]*\) uops committed in \([0-9]*\) cycles.*/\1 \2/p' \
	  $(BIST_PASS_DIR)/bist_pass_reset.log); \
	test $$# -eq 2 || { echo "bist-pass: no committed count in the log"; exit 1; }; \
	echo "$$1 $$2" > $(BIST_PASS_DIR)/with_bist.txt
	@$(RUN_TEST) bist_pass_baseline $(BIST_PASS_DIR) $(BIST_PASS_TIMEOUT) \
	  $(call sim_run,$(TEST_DIR)/top.f,tb,1,+kernel_dir=$(KERNEL_DIR) +test=bist_pass_baseline +kernel=$(BIST_PASS_KERNEL) \
	  +pass_position=$$(cut -d' ' -f1 $(BIST_PASS_DIR)/with_bist.txt))
	@grep -qx PASS $(BIST_PASS_DIR)/bist_pass_baseline.result || { echo "bist-pass: the baseline run failed"; exit 1; }
	@set -- $$(cat $(BIST_PASS_DIR)/with_bist.txt) \
	  $$(sed -n 's/^BIST baseline: [0-9]* uops committed in \([0-9]*\) cycles.*/\1/p' $(BIST_PASS_DIR)/bist_pass_baseline.log); \
	test $$# -eq 3 || { echo "bist-pass: no cycle count in the baseline log"; exit 1; }; \
	grep '^BIST pass:' $(BIST_PASS_DIR)/bist_pass_reset.log; \
	awk -v uops=$$1 -v with_bist=$$2 -v baseline=$$3 'BEGIN { loss = (with_bist - baseline) / baseline; \
	  printf "BIST loss at the reset interval: %d uops in %d cycles with BIST, %d without, loss %.3f %% against 2 %%\n", \
	  uops, with_bist, baseline, 100 * loss; exit (loss > 0.02) }'

# Layout, unit by unit from one configuration and one SDC: synthesis of the unit, place and route
# by the router under the stock OpenROAD flow, and equivalence of the routed netlist to the unit's
# RTL. A unit whose step fails writes the step to failed.txt in its folder and stops with an error.
PNR_DIR        := $(BUILD)/pnr
PNR_CONFIG     := syn/pnr/config.mk
PNR_SDC        := syn/pnr/kh_pnr.sdc
PNR_RESET      := rst_n
PNR_UNITS      := bpu ftq fetch align decode uop_cache deliver safety
PNR_UNIT       ?= $(PNR_UNITS)
PNR_BY_SIZE    := uop_cache deliver ftq bpu fetch safety decode align
PNR_PLATFORM   := asap7
PNR_WORK        = $(abspath $(PNR_DIR))/$*
PNR_ROUTED      = $(PNR_WORK)/layout/results/$(PNR_PLATFORM)/kh_$*/base/6_final.v

# $(call pnr_failed,STEP,LOG): record the failed step of a unit and stop its recipe
pnr_failed      = echo "$(1)" > $(PNR_WORK)/failed.txt; echo "pnr: $* $(1) failed, see $(PNR_WORK)/$(2)"; exit 1

.PHONY: pnr pnr-summary pnr-budgets pnr-top $(PNR_UNITS:%=pnr-%)

# Large units first, so that a parallel make ends sooner. The units run in a make of their own
# that keeps going past a failed unit, so that the summary still reads the others, and the target
# fails if a unit or the summary did.
pnr:
	@status=0; \
	$(MAKE) --no-print-directory --keep-going \
	  $(addprefix pnr-,$(filter $(PNR_UNIT),$(PNR_BY_SIZE)) $(filter-out $(PNR_BY_SIZE),$(PNR_UNIT))) \
	  || status=1; \
	$(MAKE) --no-print-directory pnr-summary || status=1; \
	exit $$status

# The summary of the units' last runs, without running them again
pnr-summary:
	@mkdir -p $(PNR_DIR)
	@python3 scripts/pnr_summary.py --dir $(PNR_DIR) --units '$(PNR_UNIT)' | tee $(PNR_DIR)/summary.txt

# Port budgets of every unit, from the connections of the top level and the hand-written splits
pnr-budgets:
	@python3 scripts/unit_budgets.py

# A unit is laid out only under budgets that match the top level as it is now
$(PNR_UNITS:%=pnr-%): pnr-%:
	@rm -rf $(PNR_WORK); mkdir -p $(PNR_WORK)
	@python3 scripts/unit_budgets.py --check 2>&1 | tee $(PNR_WORK)/budgets.log || { \
	  $(call pnr_failed,budget check,budgets.log); }
	@git status --porcelain > $(PNR_WORK)/source_changes.txt; \
	source=$$(git rev-parse --short HEAD); \
	if [ -s $(PNR_WORK)/source_changes.txt ]; then source="$$source with local changes"; fi; \
	echo "$$source" > $(PNR_WORK)/source.txt
	@echo "pnr: $* synthesis"; start=$$(date +%s); \
	$(call pnr_synth,kh_$*,$(RTL_LIST),$(abspath $(PNR_SDC)),$(PNR_RESET),$(PNR_WORK)/synth) \
	  > $(PNR_WORK)/synth.log 2>&1 && test -f $(PNR_WORK)/synth/kh_$*.v || { $(call pnr_failed,synthesis,synth.log); }; \
	echo "synthesis $$(( $$(date +%s) - start ))" >> $(PNR_WORK)/wall_seconds.txt
	@echo "pnr: $* place and route"; start=$$(date +%s); \
	(cd $(PNR_WORK) && $(call pnr_flow,$(abspath $(PNR_CONFIG)),kh_$*,$(PNR_WORK)/synth/kh_$*.v,$(PNR_WORK)/layout)) \
	  > $(PNR_WORK)/layout.log 2>&1 && test -f $(PNR_ROUTED) || { $(call pnr_failed,place and route,layout.log); }; \
	echo "layout $$(( $$(date +%s) - start ))" >> $(PNR_WORK)/wall_seconds.txt
	@echo "pnr: $* equivalence"; start=$$(date +%s); \
	$(call equiv_unit,kh_$*,$(RTL_LIST),$(PNR_ROUTED),$(PNR_WORK)/synth/stages,$(PNR_WORK)/equivalence) \
	  > $(PNR_WORK)/equivalence.log 2>&1 || true; \
	echo "equivalence $$(( $$(date +%s) - start ))" >> $(PNR_WORK)/wall_seconds.txt; \
	result=$$(cat $(PNR_WORK)/equivalence/equivalence.result 2>/dev/null || echo "FAIL no result"); \
	echo "pnr: $* $$result"; \
	[ "$$result" = PASS ] || { $(call pnr_failed,equivalence,equivalence.log); }

# Timing of the assembled block from the routed units, at both corners under the block's own SDC.
# PNR_TOP_BUILD names another folder of unit layouts.
PNR_TOP_BUILD  ?= $(PNR_DIR)
PNR_TOP_DIR    := $(PNR_DIR)/top
PNR_TOP_CORNERS := WC BC
PNR_TOP_PATHS  ?= 5000

# The flow names the Liberty files of each corner. Its configuration needs a unit, and any unit
# gives the same files.
PNR_TOP_FLOW    = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) PNR_TOP=kh_bpu PNR_NETLIST=/dev/null WORK_HOME=$(abspath $(PNR_TOP_DIR))/flow

pnr-top:
	@rm -rf $(PNR_TOP_DIR); mkdir -p $(PNR_TOP_DIR)
	@echo "pnr-top: synthesis of $(TOP) with the units as boxes"; \
	$(call pnr_top_synth,$(TOP),$(RTL_LIST),$(abspath syn/kh_ifu.sdc),$(PNR_RESET),$(PNR_UNITS:%=kh_%),$(abspath $(PNR_TOP_DIR))/synth) \
	  > $(PNR_TOP_DIR)/synth.log 2>&1 || echo "pnr-top: synthesis failed, see $(PNR_TOP_DIR)/synth.log"
	@for corner in $(PNR_TOP_CORNERS); do \
	  libs=$$($(PNR_TOP_FLOW) print-$${corner}_LIB_FILES | sed -n "s/^$${corner}_LIB_FILES: //p"); \
	  echo "pnr-top: timing at $$corner"; \
	  PNR_TOP=$(TOP) PNR_TOP_CORNER=$$corner PNR_TOP_LIBS="$$libs" PNR_TOP_UNITS='$(PNR_UNITS)' \
	  PNR_TOP_BUILD=$(abspath $(PNR_TOP_BUILD)) PNR_TOP_PLATFORM=$(PNR_PLATFORM) \
	  PNR_TOP_OUT=$(abspath $(PNR_TOP_DIR)) PNR_TOP_PATH_COUNT=$(PNR_TOP_PATHS) \
	  PNR_TOP_NETLIST=$(abspath $(PNR_TOP_DIR))/synth/$(TOP).v PNR_TOP_SDC=$(abspath syn/kh_ifu.sdc) \
	  PNR_TOP_RESET_TCL=$(abspath syn/pnr/reset_timing.tcl) \
	  $(call pnr_top_timing,$(abspath syn/pnr/top_timing.tcl)) > $(PNR_TOP_DIR)/timing_$$corner.log 2>&1 \
	  || echo "pnr-top: timing at $$corner failed, see $(PNR_TOP_DIR)/timing_$$corner.log"; \
	done
	@python3 scripts/pnr_top_summary.py --dir $(PNR_TOP_DIR) --layouts $(PNR_TOP_BUILD) \
	  --units '$(PNR_UNITS)' --corners '$(PNR_TOP_CORNERS)' | tee $(PNR_TOP_DIR)/summary.txt

# Netlist simulation of the whole block, synthesized as make synth does it: a kernel test with the
# reference model checking every uop, and a test that every control output is known once reset ends
NETLIST_DIR     := $(BUILD)/netlist_sim
NETLIST         := $(NETLIST_DIR)/synth/$(TOP).v
NETLIST_TB_LIST := dv/netlist/netlist_tb.f
NETLIST_TESTS   ?= netlist_kernel_fir netlist_reset_known
NETLIST_ARGS_netlist_kernel_fir   := +test=kernel +kernel=fir
NETLIST_ARGS_netlist_reset_known  := +test=reset_known +kernel=fir
NETLIST_TIMEOUT ?= 14400

.PHONY: netlist-sim netlist-synth

$(NETLIST): $(shell grep -v '^[[:space:]]*\(#\|//\|$$\)' $(RTL_LIST) 2>/dev/null) $(SYNTH_SDC)
	@mkdir -p $(NETLIST_DIR)/synth
	@echo "netlist-sim: synthesis of $(TOP)"
	@$(call synth_run,.,$(TOP),$(RTL_LIST),$(abspath $(SYNTH_SDC)),$(SYNTH_RESET),$(SYNTH_UNITS),$(abspath $(NETLIST_DIR)/synth)) \
	  > $(NETLIST_DIR)/synth/synth.log 2>&1 || { echo "netlist-sim: synthesis failed, see $(NETLIST_DIR)/synth/synth.log"; exit 1; }

netlist-synth: SYNTH_THREADS = 4
netlist-synth: $(NETLIST)

$(NETLIST_DIR)/netlist.f: FORCE
	@mkdir -p $(@D)
	@printf -- '-f %s\n' $(MODEL_LIST) $(NETLIST_TB_LIST) > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

$(NETLIST_DIR)/%.result: $(NETLIST_DIR)/netlist.f FORCE | $(KERNEL_DIR)/.built
	@test -f $(NETLIST) || { echo "netlist-sim: $(NETLIST) is missing, run make netlist-synth"; exit 1; }
	@$(RUN_TEST) $* $(NETLIST_DIR) $(NETLIST_TIMEOUT) \
	  $(call sim_netlist_run,$(NETLIST),$(NETLIST_DIR)/netlist.f,netlist_tb,1,+kernel_dir=$(KERNEL_DIR) $(NETLIST_ARGS_$*))

netlist-sim: netlist-synth
	@$(MAKE) --no-print-directory $(NETLIST_TESTS:%=$(NETLIST_DIR)/%.result)
	@scripts/test_summary.py --known $(KNOWN_ISSUES) --failure-line '$(sim_failure_line)' \
	  $(NETLIST_TESTS:%=$(NETLIST_DIR)/%.result)

# Deliberate test bug on a copy of the netlist: the register behind one control output loses its
# reset and holds its power-up value, and the reset test must fail on that output
NETLIST_PLANT_DIR  := $(NETLIST_DIR)/planted
NETLIST_PLANT_PORT ?= ifu_sm_fault_pending

.PHONY: netlist-sim-planted

netlist-sim-planted: netlist-synth $(NETLIST_DIR)/netlist.f | $(KERNEL_DIR)/.built
	@python3 scripts/netlist_plant.py --netlist $(NETLIST) --port $(NETLIST_PLANT_PORT) --out $(NETLIST_PLANT_DIR)/$(TOP).v
	@$(RUN_TEST) netlist_reset_known $(NETLIST_PLANT_DIR) $(NETLIST_TIMEOUT) \
	  $(call sim_netlist_run,$(NETLIST_PLANT_DIR)/$(TOP).v,$(NETLIST_DIR)/netlist.f,netlist_tb,1,+kernel_dir=$(KERNEL_DIR) $(NETLIST_ARGS_netlist_reset_known))
	@if grep -qx PASS $(NETLIST_PLANT_DIR)/netlist_reset_known.result; then \
	  echo "netlist-sim-planted: the reset test passed on the planted netlist"; exit 1; fi
	@grep -q "control output unknown or floating" $(NETLIST_PLANT_DIR)/netlist_reset_known.log || \
	  { echo "netlist-sim-planted: the run failed, but not on the unknown output"; exit 1; }
	@echo "netlist-sim-planted: the reset test failed on $(NETLIST_PLANT_PORT) as it must"

# Long run of the WAY_COUNT decay, kept out of CI for its length: DECAY_CYCLES cycles of a kernel with
# one upset every 10,000 cycles over the prediction arrays, which must retire no way
DECAY_DIR     := $(BUILD)/decay
DECAY_KERNEL  ?= fir
DECAY_CYCLES  ?= 4000000
DECAY_TIMEOUT ?= 3600

.PHONY: decay-run

decay-run: $(TEST_DIR)/top.f | $(KERNEL_DIR)/.built
	@$(RUN_TEST) way_decay $(DECAY_DIR) $(DECAY_TIMEOUT) \
	  $(call sim_run,$(TEST_DIR)/top.f,tb,1,+kernel_dir=$(KERNEL_DIR) +test=way_decay +kernel=$(DECAY_KERNEL) \
	  +decay_cycles=$(DECAY_CYCLES))
	@grep '^way decay:' $(DECAY_DIR)/way_decay.log || { echo "decay-run: no figure in the log"; exit 1; }
	@grep -qx PASS $(DECAY_DIR)/way_decay.result || { echo "decay-run: the run failed"; exit 1; }

include dv/coverage/coverage.mk

# Seed soak, kept out of CI: each template line of the test list again with other seeds, a
# recipe per run as for the list's own lines. The seed is the part of a run's name after "_seed".
SOAK_DIR       := $(BUILD)/soak
SOAK_TEMPLATES ?= random_101 random_start_11 ucache_random_201 btb_bogus_random_301 garbage_1 loops isa \
                  illegal poison access_fault redirect_offsets rename_backpressure reset_mid \
                  reset_first_cycle target_fault apb_safety
SOAK_SEEDS     ?= $(shell seq 1001 1020)
SOAK_RUNS      := $(foreach template,$(SOAK_TEMPLATES),$(foreach seed,$(SOAK_SEEDS),$(SOAK_DIR)/$(template)_seed$(seed).result))

.PHONY: soak

$(SOAK_DIR)/%.result: $(TEST_DIR)/top.f FORCE | $(KERNEL_DIR)/.built
	@template=$$(echo '$*' | sed 's/_seed[0-9]*$$//'); seed=$$(echo '$*' | sed 's/.*_seed//'); \
	line=$$(awk -v name="$$template" '!/^[[:space:]]*#/ && $$1 == name' $(TEST_LIST)); \
	test -n "$$line" || { echo "soak: $$template is not a line of $(TEST_LIST)"; exit 1; }; \
	plusargs=$$(echo "$$line" | awk '{for (i = 2; i < NF; i++) printf "%s ", $$i}'); \
	extra=""; \
	case " $$plusargs " in *" +random_start "*) extra="$(call sim_random_start,$$seed,$(TOP))";; esac; \
	$(RUN_TEST) $* $(SOAK_DIR) $(TEST_TIMEOUT) \
	  $(call sim_run,$(TEST_DIR)/top.f,tb,$$seed,$$extra +kernel_dir=$(KERNEL_DIR) $$plusargs)

soak: $(SOAK_RUNS)
	@python3 scripts/soak_summary.py --list $(TEST_LIST) --templates '$(SOAK_TEMPLATES)' $(SOAK_RUNS) \
	  | tee $(SOAK_DIR)/summary.txt

clean:
	rm -rf $(TEST_DIR) $(KERNEL_DIR) $(BUILD)/mutants $(FORMAL_DIR) $(BUILD)/coverage $(SOAK_DIR)

FORCE:
