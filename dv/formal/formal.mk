# Proofs and the constant-time miters in simulation (make formal)

FORMAL_BUILD = $(BUILD)/formal

# Constant-time miters in simulation: the engine's core and key bank, and the RNS units
FORMAL_CT_SIM   = $(FORMAL_BUILD)/ct_sim
FORMAL_CT_TOP   = tb_core_ct
FORMAL_CT_FILES = -f dv/formal/ct/sim.f
FORMAL_RNS_SIM   = $(FORMAL_BUILD)/rns_ct_sim
FORMAL_RNS_TOP   = tb_rns_ct
FORMAL_RNS_FILES = -f dv/formal/rns/ct/sim.f

# Verilator build and run, one compile job: $(call formal_verilator,FILES,TOP,DIR)
formal_verilator = verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -j 1 \
  $(1) --top-module $(2) -Mdir $(3)/obj && $(3)/obj/V$(2) +verilator+seed+$(SEED)

# One simulation check: $(call formal_ct_check,NAME,SIMULATOR,TOP,COMMAND,LOG). A non-zero exit or
# a log without the PASS line counts as a failure.
formal_ct_check = start=$$(date +%s); \
  if { $(4); } > $(5) 2>&1 && grep -q "$(3) PASS" $(5); then result=PASS; \
  else result=FAIL; failed=$$((failed + 1)); grep -i -m 5 -E 'error|killed|no space left' $(5); tail -5 $(5); fi; \
  printf '%-10s %-10s %s (%s s)\n' $(1) $(2) $$result $$(($$(date +%s) - start))

.PHONY: formal

# Every check runs even after a failure, so that one run reports them all
formal:
	@mkdir -p $(FORMAL_CT_SIM) $(FORMAL_RNS_SIM)
	@failed=0; \
	dv/formal/run.sh $(FORMAL_BUILD) || failed=$$((failed + 1)); \
	$(call formal_ct_check,ct-sim,simulator,$(FORMAL_CT_TOP),$(call sim_run,$(FORMAL_CT_FILES),$(FORMAL_CT_TOP),$(SEED),,),$(FORMAL_CT_SIM)/sim.log); \
	$(call formal_ct_check,ct-sim,verilator,$(FORMAL_CT_TOP),$(call formal_verilator,$(FORMAL_CT_FILES),$(FORMAL_CT_TOP),$(FORMAL_CT_SIM)),$(FORMAL_CT_SIM)/verilator.log); \
	$(call formal_ct_check,rns-ct-sim,simulator,$(FORMAL_RNS_TOP),$(call sim_run,$(FORMAL_RNS_FILES),$(FORMAL_RNS_TOP),$(SEED),,),$(FORMAL_RNS_SIM)/sim.log); \
	$(call formal_ct_check,rns-ct-sim,verilator,$(FORMAL_RNS_TOP),$(call formal_verilator,$(FORMAL_RNS_FILES),$(FORMAL_RNS_TOP),$(FORMAL_RNS_SIM)),$(FORMAL_RNS_SIM)/verilator.log); \
	if [ $$failed -ne 0 ]; then echo "formal: FAIL"; exit 1; fi; \
	echo "formal: every proof and every constant-time simulation passed"
