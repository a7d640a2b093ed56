# ============================================================================
# mutants.mk : runs the planted RTL faults of the mutant table
# ============================================================================

MUTANT_DIR     ?= $(BUILD_DIR)/mutants
MUTANT_JOBS    ?= $(NPROC)
MUTANT_TIMEOUT ?= 600

.PHONY: mutants

# MUTANT_IDS=m01,m02 runs only those rows
mutants:
	$(PYTHON) mutants/run.py --out $(MUTANT_DIR) --jobs $(MUTANT_JOBS) \
	  --run='$(SIM_RUN)' --param-format='$(SIM_PARAM)' \
	  --random-start='$(SIM_RANDOM)' \
	  $(if $(MUTANT_IDS),--only '$(MUTANT_IDS)') \
	  timeout=$(MUTANT_TIMEOUT)
