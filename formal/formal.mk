# ============================================================================
# formal.mk : SymbiYosys proofs of the tree and the flow table merge
# ============================================================================

SHELL          := /bin/bash
SBY            ?= sby
NPROC          ?= $(shell nproc 2>/dev/null || echo 2)
FORMAL_DIR     ?= $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 1800

# folder.proof.task
HAZARD_GAPS := 04 05 06 07 08 09 10 11 12 13 14 15 16
FORMAL_RUNS := ttree.stl_ttree.bmc \
               ttree.stl_ttree.cover \
               hazard.stl_hazard.bmc \
               hazard.stl_hazard.cover \
               $(foreach gap,$(HAZARD_GAPS),hazard.stl_hazard.window$(gap)) \
               hazard.stl_hazard.window_cover \
               hazard.stl_hazard.flowlet01 \
               hazard.stl_hazard.flowlet11

.PHONY: formal

# A task passes only when SymbiYosys writes PASS to its status file, so a
# failed, undecided, timed-out or crashed task fails the target.
formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(NPROC) \
	  $(addprefix formal-task.,$(FORMAL_RUNS)) || true
	@status=0; \
	for run in $(FORMAL_RUNS); do \
	  set -- $${run//./ }; \
	  result=$$(cut -d' ' -f1 $(FORMAL_DIR)/$$2_$$3/status 2>/dev/null); \
	  seconds=$$(cut -d' ' -f3 $(FORMAL_DIR)/$$2_$$3/status 2>/dev/null); \
	  printf '%-26s %-8s %s s\n' "$$2 $$3" "$${result:-ERROR}" "$${seconds:--}"; \
	  [ "$$result" = PASS ] || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "formal passed"; else echo "formal FAILED (logs in $(FORMAL_DIR))"; fi; \
	exit $$status

# Each task runs in a session of its own, because the kernel's autogroup
# scheduling shares the cores by session and the tasks would otherwise split
# the share of one
formal-task.%:
	@set -- $(subst ., ,$*); \
	out=$(abspath $(FORMAL_DIR)); \
	cd formal/$$1 && setsid -w timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$out/$$2_$$3 $$2.sby $$3 \
	  > $$out/$$2_$$3.log 2>&1
