# ============================================================================
# murphi.mk : Murphi models of the state sync protocol and walk
# ============================================================================

RUMUR          ?= rumur
MODEL_CC       ?= cc
MODEL_CFLAGS   ?= -O2 -mcx16
MODEL_THREADS  ?= 2
MODEL_JOBS     ?= 1
MODEL_DIR      ?= $(BUILD_DIR)/model
MODEL_TIMEOUT  ?= 300
MODEL_SCRIPT   := formal/murphi/model_run.sh

# Runs: model | expected result | constant overrides
# A run that expects a message clears one rule switch and must stop on that
# counterexample, so each check is shown to fail without its rule.
MODEL_RUNS := protocol protocol_host protocol_faults protocol_stamp walk walk_wide \
              cex_status cex_stamp cex_lost_start cex_gate

MODEL.protocol        := stl_sync_protocol|pass|
MODEL.protocol_host   := stl_sync_protocol|pass|HOST_EVENTS=3 FAULTS=0
MODEL.protocol_faults := stl_sync_protocol|pass|HOST_EVENTS=1 FAULTS=2 WRITES=2
MODEL.protocol_stamp  := stl_sync_protocol|pass|WALK_AT_START=0 END_OWN_GEN=0
MODEL.walk            := stl_sync_walk|pass|
MODEL.walk_wide       := stl_sync_walk|pass|STAGES=4 LANE_DEPTH=6
MODEL.cex_status      := stl_sync_protocol|STATUS(WALK) at the active|STATUS_OTHER=0 FAULTS=0 WRITES=0 NORMALIZE=0
MODEL.cex_stamp       := stl_sync_protocol|standby IN_SYNC with a stale location|WALK_AT_START=0 END_OWN_GEN=0 SYNC_LEAVE=0 HOST_EVENTS=3 FAULTS=0 NORMALIZE=0
MODEL.cex_lost_start  := stl_sync_protocol|standby IN_SYNC with a stale location|SYNC_LEAVE=0 NORMALIZE=0
MODEL.cex_gate        := stl_sync_walk|walk op records dropped past the gate|INFLIGHT=STAGES-1

.PHONY: model

model:
	@rm -rf $(MODEL_DIR) && mkdir -p $(MODEL_DIR)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(MODEL_JOBS) \
	  $(addprefix model-run.,$(MODEL_RUNS)) || true
	@status=0; \
	for name in $(MODEL_RUNS); do \
	  read -r result rest < $(MODEL_DIR)/$$name.result 2>/dev/null || { result=ERROR; rest="no result"; }; \
	  printf '%-16s %-5s %s\n' "$$name" "$$result" "$$rest"; \
	  [ "$$result" = PASS ] || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "model passed"; else echo "model FAILED (logs in $(MODEL_DIR))"; fi; \
	exit $$status

model-run.%:
	@IFS='|' read -r model expect settings <<< '$(MODEL.$*)'; \
	RUMUR=$(RUMUR) MODEL_CC=$(MODEL_CC) MODEL_CFLAGS='$(MODEL_CFLAGS)' MODEL_THREADS=$(MODEL_THREADS) \
	  $(MODEL_SCRIPT) $* formal/murphi/$$model.m $(MODEL_DIR) $(MODEL_TIMEOUT) "$$expect" $$settings
