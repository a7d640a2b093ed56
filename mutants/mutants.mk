# ============================================================================
# mutants.mk : runs the planted RTL faults of the mutant table
# ============================================================================

MUTANT_DIR     ?= $(BUILD_DIR)/mutants
MUTANT_JOBS    ?= $(NPROC)
MUTANT_TIMEOUT ?= 600

.PHONY: mutants

# MUTANT_IDS=m01,m02 runs only those rows. MUTANT_BASELINES names the folder
# of a test run of the working tree that is going on or has ended, whose runs
# stand in for the unchanged runs of the rows' tests. A mutant run stops at
# its first failed test or assertion, which is all that its verdict needs.
mutants:
	$(PYTHON) mutants/run.py --out $(MUTANT_DIR) --jobs $(MUTANT_JOBS) \
	  --run='$(SIM_RUN) $(SIM_STOP)' --param-format='$(SIM_PARAM)' \
	  --random-start='$(SIM_RANDOM)' $(if $(RUN_SLOTS),--slots $(RUN_SLOTS)) \
	  $(if $(MUTANT_BASELINES),--worktree --baselines $(MUTANT_BASELINES)) \
	  $(if $(MUTANT_IDS),--only '$(MUTANT_IDS)') \
	  timeout=$(MUTANT_TIMEOUT)
