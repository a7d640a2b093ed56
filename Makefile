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

include tools/tools.mk
include mutants/mutants.mk
include formal/formal.mk

.PHONY: all ci lint lint-lists test elab coverage synth pnr clean help

all: ci

help:
	@echo "make ci        lint, elab, formal, mutants, coverage and test, as CI runs them"
	@echo "make lint      Verilator and slang on every shipped build"
	@echo "make test      cocotb tests of $(TEST_LIST) in the simulator"
	@echo "make elab      synthesis reader checks on every shipped build"
	@echo "make coverage  top-level tests under Verilator with line and branch coverage"
	@echo "make synth     synthesis of the full-size default build and its timing report"
	@echo "make pnr       layout of the layout build (not part of CI)"
	@echo "make mutants   planted one-line faults against their tests"
	@echo "make formal    SymbiYosys proofs of the tree and the flow-table merge"
	@echo "TEST_FILTER=text runs the list lines whose name holds the text"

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

ci:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR)
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(words $(CI_LANES)) $(addprefix ci-lane-,$(CI_LANES)); \
	seconds=$$(( $$(date +%s) - begin )); \
	for target in $(CI_SUMMARY); do \
	  echo "== ci $$target"; cat $(CI_DIR)/$$target.log 2>/dev/null; \
	done; \
	echo "== ci summary"; \
	failed=0; \
	for target in $(CI_SUMMARY); do \
	  read status took < $(CI_DIR)/$$target.result 2>/dev/null || { status=none; took=-; }; \
	  if [ "$$status" = 0 ]; then result=passed; else result=FAILED; failed=1; fi; \
	  printf '%-10s %-7s %6s s\n' $$target $$result $$took; \
	done; \
	echo "make ci took $$seconds s on $(NPROC) cores"; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(CI_DIR)/test.log | tail -1); \
	echo "$${summary:-the test runner printed no summary}"; \
	[ -n "$$summary" ] || failed=1; \
	exit $$failed

ci-lane-%:
	@for target in $(subst $(comma), ,$*); do \
	  $(MAKE) --no-print-directory ci-run-$$target || true; \
	done

ci-run-%:
	@echo "ci: $* started"; \
	begin=$$(date +%s); \
	$(MAKE) --no-print-directory $* > $(CI_DIR)/$*.log 2>&1; status=$$?; \
	took=$$(( $$(date +%s) - begin )); \
	echo "$$status $$took" > $(CI_DIR)/$*.result; \
	echo "ci: $* ended with status $$status after $$took s"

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
	  --random-start='$(SIM_RANDOM)' \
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
COV_GOAL := 90

# A failed run, a figure under the goal, a misplaced exclusion or a cover
# point of the plan that no run reached fails the target. A filtered run
# only reports its figures.
coverage:
	rm -rf $(COV_DIR)
	@status=0; \
	$(PYTHON) dv/run_cocotb.py --list $(TEST_LIST) --out $(COV_DIR)/runs \
	  --jobs $(TEST_JOBS) --top-only $(TOP) --build='$(COV_BUILD)' \
	  --run='$(COV_RUN)' --param-format='$(COV_PARAM)' \
	  --random-start='$(COV_RANDOM)' \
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
	  --exclusions dv/coverage.vlt --plan doc/verification.rst --runs $(COV_DIR)/runs || status=1; \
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

PNR_DIR := $(abspath $(BUILD_DIR)/pnr)

pnr:
	@[ -n "$(FLOW_HOME)" ] || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(PNR_DIR)
	$(call synth_run,layout,$(PNR_DIR)) 2>&1 | tee $(PNR_DIR)/synth.log
	$(call pnr_flow,$(PNR_DIR)/$(TOP).v,$(PNR_DIR)/flow,finish)
	@report=$(PNR_DIR)/flow/reports/asap7/$(TOP)/layout; \
	grep -A2 -E '^finish (report_tns|report_wns|report_worst_slack)' $$report/6_finish.rpt | grep -E '^(tns|wns|worst)'; \
	count=$$(grep -c violation $$report/5_route_drc.rpt 2>/dev/null); \
	echo "router DRC violations: $${count:-no report}"; \
	echo "reports in $$report"

clean:
	rm -rf $(BUILD_DIR)
