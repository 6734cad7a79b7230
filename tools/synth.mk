# Synthesis and per-unit timing at the ASAP7 slow corner, outside CI

SYNTH          ?= gatesyn
SYNTH_DIR      ?= $(or $(BUILD),build)/synth
SYNTH_CORES    ?= 8
SYNTH_LANES    ?= 4
SYNTH_MACS     ?= 16
SYNTH_MSK_LANES ?= 2
SYNTH_THREADS  ?= $(shell nproc)
ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
UNIT           ?= apy_lane
UNIT_PARAMS    ?=
UNIT_FILES     ?= rtl/apy.f

.PHONY: synth synth-unit synth-rns synth-msk

# One block: $(call synth_block,TOP,PARAMS,FOLDER,FILE_LIST)
# A missing report, a line of it that can't be read or a unit that misses the
# clock fails the target.
define synth_block
	@test -f "$(ASAP7_PLATFORM)/lib/NLDM/fakeram7_256x256.lib" \
	  || { echo "no ASAP7 platform at '$(ASAP7_PLATFORM)' (set FLOW_HOME or ASAP7_PLATFORM)"; exit 1; }
	@rm -rf $(3) && mkdir -p $(3)
	@echo "synth $(1) $(2)"
	@$(SYNTH) tools/synth.tcl top $(1) params "$(2)" platform $(ASAP7_PLATFORM) \
	  sdc syn/apy.sdc reset syn/time_reset.tcl files $(4) threads $(SYNTH_THREADS) out $(3) > $(3)/synth.log 2>&1 \
	  || { tail -20 $(3)/synth.log; exit 1; }
	@for report in results.txt cells.txt units.txt netlist.v; do \
	  test -s $(3)/$$report || { echo "missing report $(3)/$$report"; exit 1; }; \
	done
	@grep -h -E "FLOW-04[0-6]" $(3)/synth.log | tee $(3)/summary.txt
	@cat $(3)/units.txt
	@awk -f tools/synth_units.awk $(3)/units.txt
endef

# Reset timing of a top's netlist: $(call synth_reset,TOP,FOLDER)
# gatesyn times no hold, so laypnr times every reset pin of the netlist again
# for recovery and removal (reset.txt). Each unit must count the same reset
# registers as in units.txt, and only the synchronizer's may go untimed.
define synth_reset
	@echo "reset timing $(1)"
	@SYNTH_TOP=$(1) SYNTH_OUT=$(2) SYNTH_SDC=syn/apy.sdc SYNTH_RESET_HOOK=syn/time_reset.tcl \
	  ASAP7_PLATFORM=$(ASAP7_PLATFORM) \
	  $(PNR) -no_init -no_splash -threads $(SYNTH_THREADS) -exit tools/reset_timing.tcl \
	  > $(2)/reset_timing.log 2>&1 || { tail -20 $(2)/reset_timing.log; exit 1; }
	@test -s $(2)/reset.txt || { echo "missing report $(2)/reset.txt"; exit 1; }
	@cat $(2)/reset.txt
	@awk -f tools/synth_reset.awk $(2)/units.txt $(2)/reset.txt
endef

# The default build, every unit kept as a module of its own
synth:
	$(call synth_block,apy_top,CORES $(SYNTH_CORES) LANES $(SYNTH_LANES),$(SYNTH_DIR)/apy_top,rtl/apy.f)
	$(call synth_reset,apy_top,$(SYNTH_DIR)/apy_top)

# The RNS pipeline at its default size
synth-rns:
	$(call synth_block,apy_rns_top,MACS $(SYNTH_MACS),$(SYNTH_DIR)/apy_rns_top,rtl/rns.f)
	$(call synth_reset,apy_rns_top,$(SYNTH_DIR)/apy_rns_top)

# Apiary-Mask at two masked lanes
synth-msk:
	$(call synth_block,apy_msk_top,LANES $(SYNTH_MSK_LANES),$(SYNTH_DIR)/apy_msk_top,rtl/msk.f)
	$(call synth_reset,apy_msk_top,$(SYNTH_DIR)/apy_msk_top)

# One module alone, as in make synth-unit UNIT=apy_seq
synth-unit:
	$(call synth_block,$(UNIT),$(UNIT_PARAMS),$(SYNTH_DIR)/$(UNIT),$(UNIT_FILES))
