# SymbiYosys proofs, each a .sby file of this folder or one task of it (file.task)
GRP_TASKS := term0 term1 term3 term4 term5 term6 hdrm0 hdrm1 hdrm2 hdrm3 hdrm4 hdrm5 \
	hdrm6_0 hdrm6_1 hdrm6_2 hdrm6_3 hdrm7
GATE_TASKS := commit csr lanes ecn stat
BMC_TASKS := gs gh qs gr domain
ACCT_TASKS := match_qs match_gs match_qr match_gr match_gh match_ports next match_pools \
	views route limited rule bounded total ports in_totals out_totals pools regs init reach

# longest first, so that two jobs finish close together
FORMAL_PROOFS := \
	bv_adm_enq.lane1 \
	$(addprefix bv_commit_returns.,next ret_gr1 forward parts1) \
	bv_commit_acct.stage2 \
	bv_top_lanes.order \
	bv_top_lanes.ready \
	$(addprefix bv_gate_hold.,$(GATE_TASKS)) \
	bv_commit_enq.gh \
	bv_commit_enq.gr \
	bv_commit_enq.qr \
	bv_commit_bmc.qr \
	$(addprefix bv_adm_grp.,$(GRP_TASKS)) \
	$(addprefix bv_acct_update.,$(ACCT_TASKS)) \
	bv_adm_rls \
	bv_adm_enq.fits \
	$(addprefix bv_commit_bmc.,$(BMC_TASKS)) \
	bv_adm_enq.split \
	bv_adm_rooms.pools \
	bv_adm_rooms.lanes \
	bv_adm_enq.rooms \
	bv_adm_enq.lane0 \
	bv_adm_rooms.helpers \
	bv_commit_enq.pools \
	bv_commit_enq.carried \
	bv_adm_rooms.pairs \
	bv_adm_enq_window \
	bv_commit_enq.window \
	bv_commit_enq.split \
	bv_pfc_xoff \
	bv_adm_fwd \
	bv_adm_que \
	bv_adm_ret \
	bv_acct_slots \
	bv_commit_acct.verdicts \
	bv_commit_acct.split \
	bv_commit_acct.fields \
	bv_commit_acct.regs \
	$(addprefix bv_commit_returns.,helpers totals bounds window returns parts2 parts3 parts4) \
	$(addprefix bv_commit_returns.ret_,gr0 gs0 gs1 gh0 gh1 qr0 qr1 qs0 qs1)

# bv_sched arbiter at four queues
SCHED_ARB_PROOFS := $(addprefix bv_sched_arb.,deficit list pick cover)
FORMAL_PROOFS += $(SCHED_ARB_PROOFS)

# bv_sched's backlog, shaper and pause units and its top level
SCHED_UNIT_PROOFS := \
	bv_sched_top.picks \
	bv_sched_top.clear \
	bv_sched_shaper \
	bv_sched_pause \
	bv_sched_backlog.cells15 \
	bv_sched_backlog.cells12

FORMAL_PROOFS += $(SCHED_UNIT_PROOFS)

# proofs that do not finish yet, each listed with its reason in the known issues
# of the formal document; they run and report, and their result does not fail the target
FORMAL_KNOWN :=

FORMAL_OUT := build/formal
FORMAL_TIMEOUT ?= 600

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

sby_file = $(firstword $(subst ., ,$(1)))
sby_task = $(word 2,$(subst ., ,$(1)))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# every proof runs, then the summary fails the target if one did not pass
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@failed=0; \
	printf '\n%-26s %-8s %8s\n' proof status seconds; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$$(cat $(FORMAL_OUT)/$$proof.result 2>/dev/null || echo "missing -"); \
	  printf '%-26s %-8s %8s\n' $$proof $$result; \
	  case "$$result" in \
	    PASS*) ;; \
	    *) if [[ " $(FORMAL_KNOWN) " == *" $$proof "* ]]; then \
	         echo "  $$proof did not pass and is a listed known issue"; \
	       else failed=1; fi ;; \
	  esac; \
	done; \
	exit $$failed

# a proof passes only when sby reports PASS, so an error, a time-out or an unknown fails
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_OUT)
	@rm -rf $(FORMAL_OUT)/$* $(FORMAL_OUT)/$*.result
	@start=$$SECONDS; \
	status=0; \
	(cd formal && timeout $(FORMAL_TIMEOUT) sby -f $(call sby_file,$*).sby $(call sby_task,$*) \
	  -d ../$(FORMAL_OUT)/$*) > $(FORMAL_OUT)/$*.log 2>&1 || status=$$?; \
	verdict=$$(cut -d ' ' -f 1 $(FORMAL_OUT)/$*/status 2>/dev/null || true); \
	if [ $$status -eq 124 ]; then verdict=TIMEOUT; fi; \
	echo "$${verdict:-ERROR} $$((SECONDS - start))" > $(FORMAL_OUT)/$*.result; \
	echo "formal: $* $$(cat $(FORMAL_OUT)/$*.result) s"
