# Apiary-Mask: unit testbenches in both simulators, and lint of the top and of
# each unit. Included by the project Makefile after unit_run is defined.

MSK_UNIT_TESTS := trivium reduce mask seed cross lane core_smoke dma
MSK_LINT_UNITS := apy_msk_trivium apy_msk_reduce apy_msk_seed apy_msk_mask apy_msk_mod_add \
  apy_msk_cross apy_msk_lane
# Builds of the top and of the mask unit by LANES, the default first
MSK_LINT_LANES ?= 2 1 4
MSK_ELAB_LANES ?= 2 1 4

.PHONY: msk-unit lint-msk

msk-unit: $(MSK_UNIT_TESTS:%=unit-msk_%)

unit-msk_%:
	@mkdir -p $(BUILD)/unit
	@$(call unit_run,dv/msk/unit/$*,tb_msk_$*,msk_$*)

lint-msk:
	@for lanes in $(MSK_LINT_LANES); do \
	  echo "lint apy_msk_top LANES=$$lanes"; \
	  verilator --lint-only -Wall -j 1 dv/lint/msk.vlt -f rtl/msk.f --top-module apy_msk_top -GLANES=$$lanes || exit 1; \
	  slang --quiet --threads 1 -f rtl/msk.f --top apy_msk_top -G LANES=$$lanes || exit 1; \
	done
	@for unit in $(MSK_LINT_UNITS); do \
	  echo "lint $$unit"; \
	  verilator --lint-only -Wall -j 1 dv/msk/lint.vlt -f rtl/msk_units.f --top-module $$unit || exit 1; \
	  slang --quiet --threads 1 -f rtl/msk_units.f --top $$unit || exit 1; \
	done
	@for lanes in $(MSK_LINT_LANES); do \
	  for unit in apy_msk_seed apy_msk_mask; do \
	    echo "lint $$unit LANES=$$lanes"; \
	    verilator --lint-only -Wall -j 1 dv/msk/lint.vlt -f rtl/msk_units.f --top-module $$unit \
	      -GLANES=$$lanes || exit 1; \
	    slang --quiet --threads 1 -f rtl/msk_units.f --top $$unit -G LANES=$$lanes || exit 1; \
	  done; \
	done
