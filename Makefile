# ============================================================================
# Makefile : lint, test, elaboration, coverage, synthesis and layout
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c

TOP         := stl_top
BUILDS      := default minimal
BUILD_DIR   ?= build
PYTHON      ?= python3
TEST_LIST   ?= dv/tests/list.txt
TEST_JOBS   ?= $(NPROC)
COV_JOBS    ?= $(TEST_JOBS)

include tools/tools.mk
include mutants/mutants.mk
include formal/formal.mk
include formal/murphi/murphi.mk

.PHONY: all ci lint lint-lists test elab coverage synth pnr pnr-synth pnr-flow pnr-activity \
        pnr-report pnr-check equiv gates clean help

all: ci

help:
	@echo "make ci        lint, elab, formal, mutants, coverage and test, as CI runs them"
	@echo "make lint      Verilator and slang on every shipped build"
	@echo "make test      cocotb tests of $(TEST_LIST) in the simulator"
	@echo "make elab      synthesis reader checks on every shipped build"
	@echo "make coverage  top-level tests under Verilator with line and branch coverage, after make test"
	@echo "make synth     synthesis of the full-size default build and its timing report"
	@echo "make pnr       layout of the layout build and its sign-off (not part of CI)"
	@echo "make equiv     equivalence of the routed netlist and the RTL"
	@echo "make gates     smoke and reset tests on the synthesized layout netlist"
	@echo "make mutants   planted one-line faults against their tests"
	@echo "make formal    SymbiYosys proofs of the tree, the flow-table merge and the live counts"
	@echo "make model     Murphi models of the state sync protocol and walk (not part of CI)"
	@echo "TEST_FILTER="text ..." runs the list lines whose name holds one of the texts"

# ----------------------------------------------------------------------------
# CI
# ----------------------------------------------------------------------------
# The targets run in lanes side by side, each lane in its order, so the long
# simulation targets start at once instead of after the short ones. A target
# writes its output to its own log, and the logs are printed in the summary
# order once every lane has ended. The test summary line goes last.
CI_DIR     := $(BUILD_DIR)/ci
CI_LANES   ?= test mutants coverage formal,elab,lint
CI_SUMMARY := lint elab formal mutants coverage test
comma      := ,

# Every simulation, model build and proof of every lane takes one of NPROC
# run slots, the bytes of a named pipe, and gives it back when it ends. More
# runs than cores cost a quarter more CPU time each, because they evict each
# other's caches. The mutants take the unchanged runs of their tests from the
# test lane, which runs the same tree. Wall-clock limits are stretched because
# a run can still share its core with a lint or a report.
CI_SLOTS   := $(abspath $(CI_DIR)/slots)
CI_JOBS    := TEST_JOBS=$(NPROC) MUTANT_JOBS=$(NPROC) COV_JOBS=$(NPROC) SIM_TIME_SCALE=3 \
              RUN_SLOTS=$(CI_SLOTS) MUTANT_BASELINES=$(BUILD_DIR)/test

ci:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR) && mkfifo $(CI_SLOTS)
	@begin=$$(date +%s); \
	exec 3<>$(CI_SLOTS); \
	printf '%*s' $(NPROC) '' | tr ' ' + >&3; \
	$(MAKE) --no-print-directory -k -j$(words $(CI_LANES)) $(addprefix ci-lane-,$(CI_LANES)); \
	seconds=$$(( $$(date +%s) - begin )); \
	for target in $(CI_SUMMARY); do \
	  echo "== ci $$target"; cat $(CI_DIR)/$$target.log 2>/dev/null; \
	done; \
	echo "== ci summary"; \
	failed=0; \
	total=0; \
	printf '%-10s %-7s %8s %8s\n' target result wall cpu; \
	for target in $(CI_SUMMARY); do \
	  read status took cpu < $(CI_DIR)/$$target.result 2>/dev/null || { status=none; took=-; cpu=0; }; \
	  if [ "$$status" = 0 ]; then result=passed; else result=FAILED; failed=1; fi; \
	  printf '%-10s %-7s %6s s %6s s\n' $$target $$result $$took $$cpu; \
	  total=$$(( total + cpu )); \
	done; \
	echo "make ci took $$seconds s on $(NPROC) cores, $$total s of CPU, load $$(cut -d' ' -f1-3 /proc/loadavg)"; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(CI_DIR)/test.log | tail -1); \
	echo "$${summary:-the test runner printed no summary}"; \
	[ -n "$$summary" ] || failed=1; \
	exit $$failed

ci-lane-%:
	@for target in $(subst $(comma), ,$*); do \
	  $(MAKE) --no-print-directory ci-run-$$target || true; \
	done

# CPU time is that of every process the target waited for, in user and system mode
ci-run-%:
	@echo "ci: $* started"; \
	begin=$$(date +%s); \
	TIMEFORMAT='%0U + %0S'; \
	{ time $(MAKE) --no-print-directory $(CI_JOBS) $* > $(CI_DIR)/$*.log 2>&1; } 2> $(CI_DIR)/$*.cpu; \
	status=$$?; \
	took=$$(( $$(date +%s) - begin )); \
	cpu=$$(( $$(cat $(CI_DIR)/$*.cpu) )); \
	echo "$$status $$took $$cpu" > $(CI_DIR)/$*.result; \
	echo "ci: $* ended with status $$status after $$took s, $$cpu s of CPU"

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
RTL_FILES := $(sort $(wildcard rtl/*.v))

# Every build list must name every RTL file
lint-lists:
	@status=0; \
	for list in rtl/stl_default.f rtl/stl_minimal.f rtl/stl_layout.f; do \
	  for file in $(RTL_FILES); do \
	    grep -qx "$$file" $$list || { echo "$$list lacks $$file"; status=1; }; \
	  done; \
	  for file in $$(grep -E '^rtl/.*\.v$$' $$list); do \
	    [ -f $$file ] || { echo "$$list names missing $$file"; status=1; }; \
	  done; \
	done; exit $$status

lint: lint-lists
	@status=0; \
	for build in $(BUILDS); do \
	  echo "== lint $$build: verilator"; \
	  $(call lint_verilator,$$build) || status=1; \
	  echo "== lint $$build: slang"; \
	  $(call lint_slang,$$build) || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "lint passed"; else echo "lint FAILED"; fi; \
	exit $$status

# ----------------------------------------------------------------------------
# Simulation tests
# ----------------------------------------------------------------------------
test:
	$(PYTHON) dv/run_cocotb.py --list $(TEST_LIST) --out $(BUILD_DIR)/test \
	  --jobs $(TEST_JOBS) --run='$(SIM_RUN)' --param-format='$(SIM_PARAM)' \
	  --random-start='$(SIM_RANDOM)' $(if $(RUN_SLOTS),--slots $(RUN_SLOTS)) \
	  $(if $(TEST_FILTER),--filter '$(TEST_FILTER)')

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
elab:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD_DIR)
	@status=0; \
	for build in $(BUILDS); do \
	  echo "== elab $$build: drivers, loops and latches"; \
	  $(call elab_check,$$build) || status=1; \
	  echo "== elab $$build: memories and undriven reads"; \
	  $(call elab_words,$$build,$(BUILD_DIR)/elab_$$build.log) || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "elab passed"; else echo "elab FAILED"; fi; \
	exit $$status

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
COV_DIR  := $(BUILD_DIR)/coverage

# Coverage counts the two shipped builds, so the layout build's lines are left out
COV_BUILDS := default,minimal
COV_GOAL := 90

# Lines marked coverage=no run in make test only, which keeps the coverage
# runs short while both figures stay well above the goal. Their cover points are
# read from the runs of make test in the same build folder, once that runner
# has ended. The target fails on a failed run, a figure under the goal, a
# misplaced exclusion, a cover point of the plan that no passed run reached,
# or a coverage=no line that make test did not run or that failed there other
# than by the known miss of its line. A filtered run takes every line that it
# names and only reports its figures.
coverage:
	rm -rf $(COV_DIR)
	@status=0; \
	$(PYTHON) dv/run_cocotb.py --list $(TEST_LIST) --out $(COV_DIR)/runs $(if $(TEST_FILTER),,--coverage) \
	  --jobs $(COV_JOBS) --top-only $(TOP) --builds $(COV_BUILDS) --build='$(COV_BUILD)' \
	  --run='$(COV_RUN)' --param-format='$(COV_PARAM)' \
	  --random-start='$(COV_RANDOM)' $(if $(RUN_SLOTS),--slots $(RUN_SLOTS)) \
	  $(if $(TEST_FILTER),--filter '$(TEST_FILTER)') || status=1; \
	data=$$(ls $(COV_DIR)/runs/*/coverage.dat 2>/dev/null); \
	if [ -z "$$data" ]; then echo "coverage FAILED: no coverage data"; exit 1; fi; \
	$(call cov_merge,$(COV_DIR)/merged.dat,$$data) > $(COV_DIR)/merge.log && \
	$(call cov_report,$(COV_DIR)/merged.dat,$(COV_DIR)/annotate) > $(COV_DIR)/summary.txt || \
	  { echo "coverage FAILED: the report could not be made"; exit 1; }; \
	echo "coverage of $(TOP) over $$(echo $$data | wc -w) runs, annotated in $(COV_DIR)/annotate"; \
	if [ -n "$(TEST_FILTER)" ]; then \
	  grep -E '^ +(line|branch) +:' $(COV_DIR)/summary.txt; \
	  echo "filtered run, goal and cover points not checked"; exit $$status; \
	fi; \
	$(PYTHON) dv/coverage_check.py --summary $(COV_DIR)/summary.txt --goal $(COV_GOAL) \
	  --exclusions dv/coverage.vlt --plan doc/verification.rst --runs $(COV_DIR)/runs \
	  --test-runs $(BUILD_DIR)/test --list $(TEST_LIST) || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage FAILED"; fi; \
	exit $$status

# ----------------------------------------------------------------------------
# Synthesis and layout
# ----------------------------------------------------------------------------
SYN_DIR := $(BUILD_DIR)/synth

synth:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYN_DIR)
	$(call synth_run,default,$(SYN_DIR)) 2>&1 | tee $(SYN_DIR)/synth.log
	$(PYTHON) syn/report.py --netlist $(SYN_DIR)/$(TOP).v \
	  --results $(SYN_DIR)/results.txt --estimate $(SYN_DIR)/estimate.txt

PNR_DIR     := $(abspath $(BUILD_DIR)/pnr)
PNR_FLOW    ?= $(PNR_DIR)/flow
PNR_RESULTS  = $(PNR_FLOW)/results/asap7/$(TOP)/layout
PNR_REPORTS  = $(PNR_FLOW)/reports/asap7/$(TOP)/layout
PNR_LOGS     = $(PNR_FLOW)/logs/asap7/$(TOP)/layout
SIGNOFF_DIR := $(PNR_DIR)/signoff
POWER_DIR   := $(PNR_DIR)/power
EQ_DIR      := $(PNR_DIR)/eq

# Each step can be rerun alone on the results of the steps before it
pnr:
	$(MAKE) pnr-synth
	$(MAKE) pnr-flow
	$(MAKE) pnr-activity
	$(MAKE) pnr-report
	@status=0; \
	$(MAKE) --no-print-directory pnr-check || status=1; \
	$(MAKE) --no-print-directory equiv || status=1; \
	exit $$status

pnr-synth:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(PNR_DIR)
	$(call synth_run,layout,$(PNR_DIR)) 2>&1 | tee $(PNR_DIR)/synth.log

pnr-flow:
	$(call pnr_flow,$(PNR_DIR)/$(TOP).v,$(PNR_FLOW),finish)

# Switching activity of the power test, replayed on the routed netlist. Only
# its test_power runs, so the run with the state sync active stays out of the
# activity and the recorded traffic is that of the ALONE block as before.
pnr-activity:
	mkdir -p $(POWER_DIR)
	COCOTB_TEST_FILTER='^test_power\.test_power$$' $(PYTHON) syn/gates.py --netlist $(PNR_RESULTS)/6_final.v --models $(GATES_MODELS) \
	  --out $(POWER_DIR) --rtl-run='$(SIM_RUN)' --param-format='$(SIM_PARAM)' \
	  --replay-run='$(REPLAY_RUN)' --activity='$(GATES_ACTIVITY)' \
	  --record dv/tests/test_power.py=$(POWER_DIR)/nets.saif
	$(PYTHON) syn/activity.py --saif $(POWER_DIR)/nets.saif --scope stl_replay_tb.dut \
	  --netlist $(PNR_RESULTS)/6_final.v --top $(TOP) --output $(POWER_DIR)/pins.saif

pnr-report:
	mkdir -p $(SIGNOFF_DIR)
	SIGNOFF_DIR=$(SIGNOFF_DIR) SIGNOFF_SAIF=$(POWER_DIR)/pins.saif \
	  $(call pnr_script,$(PNR_FLOW),syn/signoff.tcl) LOG_DIR=$(SIGNOFF_DIR)

pnr-check:
	$(PYTHON) syn/signoff.py --logs $(PNR_LOGS) --reports $(PNR_REPORTS) \
	  --signoff $(SIGNOFF_DIR) --power

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist and gate-level tests
# ----------------------------------------------------------------------------
EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v

# The checker refuses inputs in its own folder, so they are copied one below
equiv:
	@[ -f $(EQ_NETLIST) ] || { echo "equivalence FAILED: no netlist $(EQ_NETLIST)"; exit 1; }
	@[ -d $(PNR_DIR)/stages ] || { echo "equivalence FAILED: no synthesis stages in $(PNR_DIR)"; exit 1; }
	rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	cp $(EQ_NETLIST) $(EQ_DIR)/in/netlist.v
	cp -r $(PNR_DIR)/stages $(EQ_DIR)/in/stages
	$(call eq_reference,layout,$(EQ_DIR)/in/reference.v) > $(EQ_DIR)/reference.log 2>&1
	$(call eq_job,in/reference.v,in/netlist.v,in/stages) > $(EQ_DIR)/job.yaml
	$(call eq_run,$(EQ_DIR),job.yaml) 2>&1 | tee $(EQ_DIR)/equiv.log; \
	status=$$?; \
	if [ $$status -eq 0 ]; then echo "equivalence passed: $(EQ_NETLIST)"; \
	else echo "equivalence FAILED with exit $$status: $(EQ_NETLIST)"; fi; \
	exit $$status

GATES_NETLIST ?= $(PNR_DIR)/$(TOP).v

gates:
	$(PYTHON) syn/gates.py --netlist $(GATES_NETLIST) --models $(GATES_MODELS) \
	  --out $(BUILD_DIR)/gates --run='$(GATES_RUN)' --rtl-run='$(SIM_RUN)' \
	  --param-format='$(SIM_PARAM)' --replay-run='$(REPLAY_RUN)' \
	  --cocotb dv/tests/test_reset_x.py --replay dv/tests/test_smoke.py

clean:
	rm -rf $(BUILD_DIR)
