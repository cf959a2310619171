# Line, branch and cover-point coverage in Verilator

COV_DIR        := $(BUILD)/coverage
COV_RUN_DIR    := $(COV_DIR)/runs
COV_CONFIG     := dv/coverage/coverage.vlt
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_TESTS      := dv/coverage/verilator_tests.txt
COV_TIMEOUT    ?= 2400
COV_SOURCES    := $(shell find rtl dv -name '*.sv' -o -name '*.f' -o -name '*.vlt' 2>/dev/null)

# Verilator counts lines and branches of the design (the config turns it off for the testbench and
# the checkers) and the cover properties. Registers start from a value that a run can randomize.
COV_VERILATE   := verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
                  --x-assign unique --x-initial unique --timescale-override 1ns/1ps \
                  -Wno-fatal -Wno-lint -Wno-style -Wno-ENUMVALUE -Wno-IMPURE $(COV_CONFIG)

# Keep the top-level build small. The testbench and reference-model functions carry
# no_inline_task, so each becomes one C++ function instead of a copy at every call site, and
# Verilator's IMPURE flag on those that use module or package variables is turned off. The tasks
# that assign a signal which an always_ff also drives, and their callers, stay inlined because
# Verilator rejects that mix across a function call (BLKANDNBLK).
COV_TOP_OPTIONS := --output-split 20000 --output-split-cfuncs 2000
COV_TOP_CXX     ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COV_UNIT_CXX    ?=
COV_TIME        := /usr/bin/time -f '%U %S'

# A skip line that names the test list itself skips every top-level test
COV_SKIPPED    := $(shell awk '!/^[[:space:]]*(\#|$$)/ && $$2 == "skip" {print $$1}' $(COV_TESTS) 2>/dev/null)
COV_UNITS      := $(filter-out $(COV_SKIPPED),$(UNIT_TESTS:%=unit_%) unit_ref_model)
COV_TOPS_ALL   := $(if $(filter $(TEST_LIST),$(COV_SKIPPED)),,$(filter-out $(COV_SKIPPED),$(TOP_TESTS)))

# Start the longest top-level runs first, so that none of them is left running alone at the end
COV_LONG_RUNS  := safe_exit_bist_fault safe_exit_request reg_race_rules reg_reenable_exit \
                  ecc_degraded_quicksort meet_redirect_exit bist_retire_refused bist_r8_btb_way \
                  btb_straddle_jump btb_straddle_self safe_bist_fault safe_exit_pin \
                  meet_request_reenable meet_decoder_redirect
COV_TOPS       := $(filter $(COV_LONG_RUNS),$(COV_TOPS_ALL)) $(filter-out $(COV_LONG_RUNS),$(COV_TOPS_ALL))
COV_RESULTS    := $(COV_TOPS:%=$(COV_RUN_DIR)/%.result) $(COV_UNITS:%=$(COV_RUN_DIR)/%.result)
COV_BUILDS     := $(if $(COV_TOPS),top) $(COV_UNITS)

.PHONY: coverage coverage-build

# $(call cov_build,NAME,FILE_LISTS,CXX_OPTIONS,VERILATOR_OPTIONS): verilate, then compile the C++
# as a sub-make, which takes its jobs from the job slots of this make. NAME.build.time gets the
# start and end in seconds since the epoch, then the user and system CPU seconds of both steps.
define cov_build
	@mkdir -p $(@D)
	@echo "coverage: building $(1)"
	@rm -f $(COV_DIR)/$(1).build.time; date +%s > $(COV_DIR)/$(1).build.start
	@$(COV_TIME) -o $(COV_DIR)/$(1).verilate.cpu $(COV_VERILATE) $(4) --top-module tb $(addprefix -f ,$(2)) \
	  --Mdir $(@D) >$(COV_DIR)/$(1).build.log 2>&1 \
	  || { tail -20 $(COV_DIR)/$(1).build.log; echo "coverage: verilation of $(1) failed, log $(COV_DIR)/$(1).build.log"; exit 1; }
	@$(COV_TIME) -o $(COV_DIR)/$(1).compile.cpu $(MAKE) --no-print-directory -C $(@D) -f Vtb.mk $(3) \
	  >>$(COV_DIR)/$(1).build.log 2>&1 \
	  || { tail -20 $(COV_DIR)/$(1).build.log; echo "coverage: C++ build of $(1) failed, log $(COV_DIR)/$(1).build.log"; exit 1; }
	@start=$$(cat $(COV_DIR)/$(1).build.start); end=$$(date +%s); \
	echo "$$start $$end $$(cat $(COV_DIR)/$(1).verilate.cpu $(COV_DIR)/$(1).compile.cpu)" > $(COV_DIR)/$(1).build.time; \
	echo "coverage: built $(1) in $$((end - start)) s"
endef

# Builds, one per testbench. Static pattern rules, so that a unit's run never falls to the
# top-level rule while its build is missing.
$(COV_DIR)/top/Vtb: $(COV_SOURCES)
	$(call cov_build,top,$(MODEL_LIST) $(RTL_LIST) $(CHECKER_LIST) $(TB_LIST),$(COV_TOP_CXX),$(COV_TOP_OPTIONS))

$(COV_DIR)/unit_ref_model/Vtb: $(COV_SOURCES)
	$(call cov_build,unit_ref_model,dv/model/ref_selftest.f,$(COV_UNIT_CXX))

$(filter-out $(COV_DIR)/unit_ref_model/Vtb,$(COV_UNITS:%=$(COV_DIR)/%/Vtb)): $(COV_DIR)/unit_%/Vtb: $(COV_SOURCES)
	$(call cov_build,unit_$*,dv/unit/$*/$*.f,$(COV_UNIT_CXX))

coverage-build: $(COV_BUILDS:%=$(COV_DIR)/%/Vtb)

# $(call cov_run,NAME,BINARY,ARGUMENTS): the verdict rules of make test, the coverage data beside the
# verdict, and in NAME.time the start and end of the run and its user and system CPU seconds.
# Verilator stops at the first error unless its error limit is raised. A run goes on to the
# testbench's own verdict instead, as in make test, so that every failure prints its line and the
# known-failure pins see them all; the run then exits 0, and run_test.sh fails it on its error lines.
# Verilator prints its own run-time errors, such as a failed $cast or a null handle, as %Error lines
# too. A testbench's own failure line is the $error of fail() in kh_tb_pkg.sv or in a unit
# testbench (a file ending in _tb.sv), whose scope Verilator names, and the group is the message
# after the marker.
COV_ERROR_LINE := %(Error|Fatal)
COV_FAILURE_LINE := ^\[[0-9]+\] %Error: (?:kh_tb_pkg\.sv:[0-9]+: Assertion failed in kh_tb_pkg|\S+_tb\.sv:[0-9]+: Assertion failed in tb)\.fail: test failure: (.*)
COV_FAIL_STATUS := 0
COV_ERROR_SAMPLES := dv/coverage/verilator_error_lines.txt
COV_ERROR_LIMIT := 100000
cov_run = mkdir -p $(COV_RUN_DIR); rm -f $(COV_RUN_DIR)/$(1).dat $(COV_RUN_DIR)/$(1).time; start=$$(date +%s); \
  $(COV_TIME) -o $(COV_RUN_DIR)/$(1).cpu scripts/run_test.sh --errors '$(COV_ERROR_LINE)' --fail-status $(COV_FAIL_STATUS) \
    $(1) $(COV_RUN_DIR) $(COV_TIMEOUT) $(2) +verilator+error+limit+$(COV_ERROR_LIMIT) \
    +verilator+coverage+file+$(COV_RUN_DIR)/$(1).dat $(3); \
  echo "$$start $$(date +%s) $$(cat $(COV_RUN_DIR)/$(1).cpu)" > $(COV_RUN_DIR)/$(1).time

# Runs
$(COV_RUN_DIR)/unit_ref_model.result: $(COV_DIR)/unit_ref_model/Vtb FORCE | $(KERNEL_DIR)/.built
	@$(call cov_run,unit_ref_model,$<,+verilator+seed+$(UNIT_SEED) +kernel_dir=$(KERNEL_DIR))

$(filter-out $(COV_RUN_DIR)/unit_ref_model.result,$(COV_UNITS:%=$(COV_RUN_DIR)/%.result)): $(COV_RUN_DIR)/unit_%.result: \
  $(COV_DIR)/unit_%/Vtb FORCE
	@$(call cov_run,unit_$*,$<,+verilator+seed+$(UNIT_SEED) $(UNIT_ARGS_$*))

# A +random_start test randomizes every register at time zero from its seed
$(COV_TOPS:%=$(COV_RUN_DIR)/%.result): $(COV_RUN_DIR)/%.result: $(COV_DIR)/top/Vtb FORCE | $(KERNEL_DIR)/.built
	@line=$$(awk -v name='$*' '!/^[[:space:]]*#/ && $$1 == name' $(TEST_LIST)); \
	seed=$$(echo "$$line" | awk '{print $$NF}'); \
	plusargs=$$(echo "$$line" | awk '{for (i = 2; i < NF; i++) printf "%s ", $$i}'); \
	extra=""; \
	case " $$plusargs " in *" +random_start "*) extra="+verilator+rand+reset+2";; esac; \
	$(call cov_run,$*,$<,+verilator+seed+$$seed $$extra +kernel_dir=$(KERNEL_DIR) $$plusargs)

# The cover points also count in the simulator's top-level runs of make test, whose logs end with
# a line for each. With COV_SIM_RUNS=1 those runs are prerequisites of make coverage, so a call that
# names test and coverage together runs each of them once; COV_SIM_RUNS=0 reads the logs that an
# earlier make test left.
COV_SIM_RUNS   ?= 1

# The report fails below the line or branch target, on a cover point never hit that the known-issue
# list does not name, on a failed run that neither dv/coverage/verilator_tests.txt nor the known-issue
# list pins, and on a missing run, data file, time file or exclusion match
coverage: check-test-list $(COV_RESULTS) $(if $(filter 1,$(COV_SIM_RUNS)),$(TOP_RESULTS))
	@status=0; \
	python3 scripts/coverage_report.py --rtl-list $(RTL_LIST) --exclusions $(COV_EXCLUSIONS) \
	  --known $(KNOWN_ISSUES) --tests $(COV_TESTS) --failure-line '$(COV_FAILURE_LINE)' --missed $(COV_DIR)/missed.txt \
	  --top-tests '$(TOP_TESTS)' --test-list $(TEST_LIST) --build-times $(COV_BUILDS:%=$(COV_DIR)/%.build.time) \
	  --cover-logs $(TOP_RESULTS:.result=.log) --results $(COV_RESULTS) > $(COV_DIR)/report.txt || status=$$?; \
	cat $(COV_DIR)/report.txt; exit $$status
