# Mask block: its model checks, vectors, top-level tests in both simulators at
# LANES = 1, 2 and 4, runs from a random initial state, and its figures. Included
# by the Makefile after BUILD, PY, VENV, JOBS, SEED and SIMULATORS are set.

MSK_VECTORS     := $(BUILD)/msk_vectors
MSK_RTL         ?= rtl/msk.f
MSK_BIND        ?= $(wildcard dv/msk/bind.f)
MSK_COVER       ?=
MSK_TESTS       ?= all
MSK_RANDOM_INIT_TESTS ?= msk_smoke,msk_operations,msk_n64_l4,msk_reset_mid_job,msk_abort_key_wait,msk_smoke_lanes1
# Cases run again at LANES = 1, as tests named <case>_lanes1
MSK_LANES1_CASES ?= msk_smoke,msk_operations,msk_random,msk_public,msk_q_max,msk_timing
MSK_VECTOR_SOURCES := $(shell find dv/model dv/tests/cases/msk -type f -not -path '*/__pycache__/*')

MSK_RUN = $(PY) dv/run_top.py --block msk --vectors $(MSK_VECTORS) --rtl $(MSK_RTL) \
  --bind "$(MSK_BIND)" --tb dv/msk_tb/tb.f --sim "$(SIM_TEMPLATE)" --jobs $(JOBS) \
  --verilator-build-jobs $(VERILATOR_BUILD_JOBS)

.PHONY: msk-model msk-vectors msk-rtl msk-top msk-top-random msk-perf msk-ct-compare msk-test

msk-model: $(VENV)/.done
	$(PY) dv/model/test_msk_model.py

$(MSK_VECTORS)/.done: $(MSK_VECTOR_SOURCES) $(VENV)/.done
	rm -rf $(MSK_VECTORS)
	$(PY) dv/model/gen_vectors.py --block msk --out $(MSK_VECTORS) --test all
	$(PY) dv/model/gen_vectors.py --block msk --out $(MSK_VECTORS) --test $(MSK_LANES1_CASES) --lanes 1
	touch $@

msk-vectors: $(MSK_VECTORS)/.done

# The tests need the block's file list; without it they fail here, never skip
msk-rtl:
	@test -f $(MSK_RTL) || { echo "no Mask RTL file list $(MSK_RTL): the Mask top-level tests cannot run"; exit 1; }

msk-top: msk-vectors msk-rtl
	$(MSK_RUN) --build $(BUILD)/msk_top --simulators $(SIMULATORS) --tests $(MSK_TESTS) \
	  --coverage --cover "$(MSK_COVER)" --compare \
	  --verilator-make-flags "$(VERILATOR_COMPILER_FLAGS)"

msk-top-random: msk-vectors msk-rtl
	$(MSK_RUN) --build $(BUILD)/msk_top_random --simulators sim --tests $(MSK_RANDOM_INIT_TESTS) \
	  --extra "$(call SIM_RANDOM_INIT,$(SEED),apy_msk_top) +tb_random_start"

# The figures read the simulator's logs of msk-top
msk-perf: msk-top
	$(PY) dv/msk/msk_perf_report.py --vectors $(MSK_VECTORS) --build $(BUILD)/msk_top \
	  --out $(BUILD)/msk_top/results.txt

# Every handshake, register answer, interrupt edge and completion of msk_ct_a and
# msk_ct_b, compared cycle by cycle. MSK_CT_BUILD moves the run, for a planted copy.
MSK_CT_BUILD ?= $(BUILD)/msk_ct

msk-ct-compare: msk-vectors msk-rtl
	@mkdir -p $(MSK_CT_BUILD)
	@for test in msk_ct_a msk_ct_b; do \
	  rm -f $(MSK_CT_BUILD)/$$test.trace; \
	  $(MSK_RUN) --build $(MSK_CT_BUILD) --simulators sim --tests $$test \
	    --extra "+trace=$(MSK_CT_BUILD)/$$test.trace" || exit 1; \
	done
	$(PY) dv/msk/msk_perf_report.py \
	  --vectors-a $(MSK_VECTORS)/msk_ct_a --vectors-b $(MSK_VECTORS)/msk_ct_b \
	  --trace-a $(MSK_CT_BUILD)/msk_ct_a.trace --trace-b $(MSK_CT_BUILD)/msk_ct_b.trace \
	  --out $(MSK_CT_BUILD)/results.txt

msk-test: msk-model msk-top msk-top-random msk-perf msk-ct-compare
