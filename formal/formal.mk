# Proofs: make formal runs every task of FORMAL_TASKS, each as one check of the runner

# UNIT/TASK: formal/UNIT/UNIT.sby, task TASK
FORMAL_TASKS ?= qm_bank/bmc qm_bank/cover mcam/bmc mcam/prove mcam/cover mcam/count \
  icrd/bmc icrd/bmc_any_revoke icrd/cover drain/bmc drain/prove drain/cover \
  oarb/bmc oarb/cover oarb_shaper/prove oarb_shaper/arbiter_bmc oarb_shaper/cover \
  slot_timer/prove slot_timer/cover qm_share/bmc qm_share/prove qm_share/chiptest_bmc qm_share/cover \
  qm_share/unit_prove qm_share/unit_cover plane/prove plane/cover

FORMAL_CHECKS = $(foreach proof,$(FORMAL_TASKS),--check formal/$(subst /,_,$(proof)) \
  'bash formal/run.sh $(subst /, ,$(proof))')

.PHONY: formal

formal:
	@$(RUNNER) --show-last-line $(FORMAL_CHECKS)
