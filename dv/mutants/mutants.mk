# =============================================================================
# mutants.mk : one-line RTL faults against their tests
# =============================================================================

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_JOBS  ?= $(shell nproc)
MUTANT_IDS   := $(shell awk -F'\t' '!/^\#/ && $$1 != "id" { print $$1 }' $(MUTANT_TABLE))
MUTANT_TESTS := $(sort $(shell awk -F'\t' '!/^\#/ && $$1 != "id" { print $$7 }' $(MUTANT_TABLE)))
MUTANT_PROOFS := $(shell awk -F'\t' '!/^\#/ && $$2 == "equivalent" { print $$1 }' dv/mutants/waivers.tsv)

.PHONY: mutants $(addprefix mutant-,$(MUTANT_IDS)) $(addprefix mutant-base-,$(MUTANT_TESTS)) \
        $(addprefix mutant-proof-,$(MUTANT_PROOFS))

# Each test also runs once unmutated, so a kill counts only against a passing
# test, and every survivor called equivalent is proved again. The work folder
# starts empty, so no result of an earlier run is counted.
mutants:
	@rm -rf $(BUILD)/mutants
	@$(MAKE) --no-print-directory -k -j$(MUTANT_JOBS) \
	  $(addprefix mutant-proof-,$(MUTANT_PROOFS)) $(addprefix mutant-base-,$(MUTANT_TESTS)) \
	  $(addprefix mutant-,$(MUTANT_IDS)) || true
	@dv/mutants/run_mutant.sh --summary

$(addprefix mutant-base-,$(MUTANT_TESTS)): mutant-base-%:
	@dv/mutants/run_mutant.sh --baseline $*

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@dv/mutants/run_mutant.sh $*

# A mutant starts after its test's baseline, whose build fills the compiler
# cache with every file that the fault leaves unchanged
$(foreach pair,$(shell awk -F'\t' '!/^\#/ && $$1 != "id" { print $$1 ":" $$7 }' $(MUTANT_TABLE)), \
  $(eval mutant-$(word 1,$(subst :, ,$(pair))): mutant-base-$(word 2,$(subst :, ,$(pair)))))

$(addprefix mutant-proof-,$(MUTANT_PROOFS)): mutant-proof-%:
	@dv/mutants/prove.sh $*
