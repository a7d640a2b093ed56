# ============================================================================
# formal.mk : SymbiYosys proofs of the blocks at reduced sizes
# ============================================================================

SHELL          := /bin/bash
SBY            ?= sby
NPROC          ?= $(shell nproc 2>/dev/null || echo 2)
FORMAL_DIR     ?= $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 1800

# folder.proof.task
FORMAL_RUNS := ttree.stl_ttree.bmc \
               ttree.stl_ttree.cover \
               conn.stl_conn.bmc \
               conn.stl_conn.ramp \
               conn.stl_conn.cover \
               hazard.stl_hazard.bmc \
               hazard.stl_hazard.cover \
               hazard.stl_hazard.window \
               hazard.stl_hazard.window_cover \
               hazard.stl_hazard.flowlet01 \
               hazard.stl_hazard.flowlet11 \
               sync.stl_sync.bmc \
               sync.stl_sync.cover

# The longest tasks start first
FORMAL_FIRST := conn.stl_conn.bmc \
                hazard.stl_hazard.window \
                hazard.stl_hazard.cover \
                hazard.stl_hazard.window_cover \
                hazard.stl_hazard.bmc \
                sync.stl_sync.bmc

.PHONY: formal

# A task passes only when SymbiYosys writes PASS to its status file, so a
# failed, undecided, timed-out or crashed task fails the target.
formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(NPROC) \
	  $(addprefix formal-task.,$(filter $(FORMAL_RUNS),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_RUNS))) || true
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
# the share of one. Under RUN_SLOTS a task holds a run slot (see the Makefile).
formal-task.%:
	@set -- $(subst ., ,$*); \
	out=$(abspath $(FORMAL_DIR)); \
	$(if $(RUN_SLOTS),exec 9<>$(RUN_SLOTS) && read -r -n 1 -u 9 &&) \
	cd formal/$$1 && setsid -w timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$out/$$2_$$3 $$2.sby $$3 \
	  > $$out/$$2_$$3.log 2>&1; \
	status=$$?; \
	$(if $(RUN_SLOTS),printf + >&9;) \
	exit $$status
