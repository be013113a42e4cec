# =============================================================================
# formal.mk : SymbiYosys proofs of the units and the block word
# =============================================================================

# Each proof is a task of one sby file, named <proof>:<file>:<task>
FORMAL_PROOFS := fifo_flop:fifo:flop fifo_ram:fifo:ram arb_five:arb:five arb_four:arb:four \
                 wr_shape:wr:shape wr_client:wr:client wr_split:wr:split wr_wdata:wr:wdata \
                 wr_ack:wr:ack wr_flush:wr:flush rd_outstanding:rd:outstanding \
                 rd_route:rd:route rd_flush:rd:flush job_once:job:prove \
                 nci_loan:nci:loan nci_banks:nci:banks ang_loan:ang:loan ang_banks:ang:banks \
                 loan_owner:loan:owner cm_loan:cm:loan cm_queue:cm:queue cm_wr:cm:wr \
                 dar_order:dar:order dar_issue:dar:issue dar_reach:dar:reach share_route:share:route \
                 bfp_expo:bfp:expo bfp_round:bfp:round bfp_exact:bfp:exact bfp_decode:bfp:decode

FORMAL_NAMES   := $(foreach proof,$(FORMAL_PROOFS),$(word 1,$(subst :, ,$(proof))))
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_NAMES))

.PHONY: formal formal-faults $(FORMAL_TARGETS)

# Every proof runs under sby with a limit of FORMAL_LIMIT seconds
FORMAL_LIMIT ?= 1200
export FORMAL_LIMIT

# Run the proofs in parallel with make -j, then list every result line with
# its seconds and limit, and fail on any result that is not PROVED, BOUNDED
# or, for a cover task, COVERED. A proof past half its limit is named, so
# that it is seen before it fails.
formal:
	@rm -f $(addsuffix /result,$(addprefix $(BUILD)/formal/,$(FORMAL_NAMES)))
	@$(MAKE) --no-print-directory -k $(FORMAL_TARGETS) || true
	@status=0; passed=0; slow=""; \
	echo "formal: results"; \
	for name in $(FORMAL_NAMES); do \
	  result=$(BUILD)/formal/$$name/result; \
	  if [ ! -f $$result ]; then echo "ERROR    $$name    no result"; status=1; continue; fi; \
	  cat $$result; \
	  if grep -qE '^(PROVED|BOUNDED|COVERED) ' $$result; then passed=$$((passed + 1)); else status=1; fi; \
	  seconds=$$(sed -n 's/.* \([0-9][0-9]*\) s of [0-9]* s$$/\1/p' $$result); \
	  if [ -n "$$seconds" ] && [ $$((2 * seconds)) -gt $(FORMAL_LIMIT) ]; then slow="$$slow $$name"; fi; \
	done; \
	if [ -n "$$slow" ]; then echo "formal: past half the $(FORMAL_LIMIT)-s limit:$$slow"; fi; \
	echo "formal: $$passed of $(words $(FORMAL_NAMES)) proofs passed"; \
	exit $$status

$(FORMAL_TARGETS): formal-%:
	@proof='$(filter $*:%,$(FORMAL_PROOFS))'; \
	set -- $$(echo $$proof | tr ':' ' '); \
	dv/formal/prove.sh $$1 dv/formal/$$2.sby $$3

# Planted faults, one per property, each on a copy of the RTL (not in CI).
# FAULTS="F50 F51" runs those rows alone.
formal-faults:
	@dv/formal/plant.sh $(FAULTS)
