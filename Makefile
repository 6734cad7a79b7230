# Apiary-NTT build and test entry points

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

BUILD       ?= build
VENV        := $(BUILD)/venv
PY          := $(VENV)/bin/python
SEED        ?= 1
JOBS        ?= $(shell nproc)
TESTS       ?= all
SIMULATORS  ?= sim,verilator

# Shipped builds as CORES:LANES, the default first
LINT_BUILDS ?= 8:4 1:2 2:2 4:8 16:4
ELAB_BUILDS ?= 8:4 1:2

# RNS pipeline builds by MACS, the default first
RNS_LINT_BUILDS ?= 16 8 32
RNS_ELAB_BUILDS ?= 16 8

UNIT_TESTS  := lane agen keybank fifo_ram dma
RNS_UNIT_TESTS := lane table mac dma ctrl

# Verilator runs the top-level tests of builds up to this many cores. The
# sixteen-core model is left to the simulator: its build took a quarter of CI's
# processor time, and line, branch and cover-point coverage is the same
# without it (make test VERILATOR_MAX_CORES=16 compares it too).
VERILATOR_MAX_CORES ?= 8

# C++ optimization of Verilator models. The default -Os took more than twice
# the processor time of -O1 to compile, and -O1 runs were only a fifth slower.
VERILATOR_COMPILER_FLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# The sixteen-core model compiles at -O0. At two cores -O0 took 40% less
# processor time to compile than -O1 but ran a test six times slower, which
# pays off only for the largest model, with its three tests.
VERILATOR_LARGE_CORES          ?= 16
VERILATOR_LARGE_COMPILER_FLAGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Compile jobs of one top-level Verilator build at most. Each job takes a slot of
# make's job server, or of JOBS without one.
VERILATOR_BUILD_JOBS ?= 2

# The top-level runner: the simulator's tests in batches of one build, Verilator
# builds and runs, each holding a slot
TOP_RUN = $(PY) dv/run_top.py --sim "$(SIM_TEMPLATE)" --sim-batch "$(SIM_BATCH_TEMPLATE)" --jobs $(JOBS) \
  --verilator-build-jobs $(VERILATOR_BUILD_JOBS) --verilator-make-flags "$(VERILATOR_COMPILER_FLAGS)" \
  --verilator-large-cores $(VERILATOR_LARGE_CORES) --verilator-large-make-flags "$(VERILATOR_LARGE_COMPILER_FLAGS)"

# Vectors are written again only when the model or a test case changes
VECTORS        := $(BUILD)/vectors
VECTOR_SOURCES := $(shell find dv/model dv/tests/cases -type f -not -path '*/__pycache__/*')

# Tests also run from a random initial state of every flop
RANDOM_INIT_TESTS ?= job_n64,lanes4_mixed,reset_traffic,dr7_abort,ring_config,multicore_c2,rst_mid_burst,dma_config_busy

include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/msk/msk.mk
include dv/msk/msk_tb.mk

.PHONY: all lint lint-rns test elab model mutants pnr equiv gate mutants-draw unit top model-test vectors venv clean perf ct-compare top-random
.PHONY: rns-vectors rns-top rns-top-random rns-perf rns-ct-compare rns-test ci ci-steps FORCE

all: lint test elab

$(VENV)/.done:
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet numpy galois
	touch $@

venv: $(VENV)/.done

# Lint: Verilator and slang on each shipped build, a target each
ENGINE_LINT := $(foreach build,$(LINT_BUILDS),lint-$(subst :,-,$(build)))

lint: $(ENGINE_LINT) lint-rns lint-msk

$(ENGINE_LINT): lint-%:
	verilator --lint-only -Wall -j 1 -f rtl/apy.f --top-module apy_top \
	  -GCORES=$(word 1,$(subst -, ,$*)) -GLANES=$(word 2,$(subst -, ,$*))
	slang --quiet --threads 1 -f rtl/apy.f --top apy_top \
	  -G CORES=$(word 1,$(subst -, ,$*)) -G LANES=$(word 2,$(subst -, ,$*))

lint-rns:
	@for macs in $(RNS_LINT_BUILDS); do \
	  echo "lint apy_rns_top MACS=$$macs"; \
	  verilator --lint-only -Wall -j 1 dv/lint/rns.vlt -f rtl/rns.f --top-module apy_rns_top -GMACS=$$macs || exit 1; \
	  slang --quiet --threads 1 -f rtl/rns.f --top apy_rns_top -G MACS=$$macs || exit 1; \
	done

# Synthesis lint: latches, loops, undriven and multiply driven nets
elab:
	@for build in $(ELAB_BUILDS); do \
	  cores=$${build%%:*}; lanes=$${build##*:}; \
	  echo "elab CORES=$$cores LANES=$$lanes"; \
	  $(call elab_run,apy_top,rtl/apy.f,-G CORES=$$cores -G LANES=$$lanes) || exit 1; \
	done
	@for macs in $(RNS_ELAB_BUILDS); do \
	  echo "elab apy_rns_top MACS=$$macs"; \
	  $(call elab_run,apy_rns_top,rtl/rns.f,-G MACS=$$macs) || exit 1; \
	done
	@for lanes in $(MSK_ELAB_LANES); do \
	  echo "elab apy_msk_top LANES=$$lanes"; \
	  $(call elab_run,apy_msk_top,rtl/msk.f,-G LANES=$$lanes) || exit 1; \
	done

test: model-test unit top top-random perf rns-test msk-test

model-test: venv
	$(PY) dv/model/test_model.py

# One unit testbench in both simulators: $(call unit_run,FOLDER,TOP,NAME)
define unit_run
	  echo "unit $(3) (simulator)"; \
	  $(call sim_run,-f $(1)/files.f,$(2),$(SEED),,) > $(BUILD)/unit/$(3).sim.log 2>&1 \
	    || { tail -20 $(BUILD)/unit/$(3).sim.log; exit 1; }; \
	  grep -q PASS $(BUILD)/unit/$(3).sim.log || { echo "no PASS line"; exit 1; }; \
	  echo "unit $(3) (verilator)"; \
	  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -j 1 --coverage-line --coverage-user \
	    -MAKEFLAGS "$(VERILATOR_COMPILER_FLAGS)" -f $(1)/files.f --top-module $(2) \
	    -Mdir $(BUILD)/unit/$(3).obj \
	    > $(BUILD)/unit/$(3).build.log 2>&1 || { tail -20 $(BUILD)/unit/$(3).build.log; exit 1; }; \
	  $(BUILD)/unit/$(3).obj/V$(2) +verilator+coverage+file+$(BUILD)/unit/$(3).coverage.dat \
	    > $(BUILD)/unit/$(3).verilator.log 2>&1 \
	    || { tail -20 $(BUILD)/unit/$(3).verilator.log; exit 1; }; \
	  grep -q PASS $(BUILD)/unit/$(3).verilator.log || { echo "no PASS line"; exit 1; }
endef

unit: $(UNIT_TESTS:%=unit-%) $(RNS_UNIT_TESTS:%=unit-rns_%) msk-unit

unit-rns_%:
	@mkdir -p $(BUILD)/unit
	@$(call unit_run,dv/rns/unit/$*,tb_rns_$*,rns_$*)

unit-%:
	@mkdir -p $(BUILD)/unit
	@$(call unit_run,dv/unit/$*,tb_$*,$*)

top-random: vectors
	$(TOP_RUN) --vectors $(VECTORS) --build $(BUILD)/top_random --simulators sim \
	  --tests $(RANDOM_INIT_TESTS) --extra "$(call SIM_RANDOM_INIT,$(SEED)) +tb_random_start"

# Figures of the default build from the top-level logs, and the constant-time pair
perf: top ct-compare
	$(PY) dv/perf_report.py --build $(BUILD)/top --trace-a $(BUILD)/ct/ct_a.trace \
	  --trace-b $(BUILD)/ct/ct_b.trace --out $(BUILD)/top/results.txt

# Manager-port handshakes of ct_a and ct_b, compared cycle by cycle
ct-compare: vectors
	@mkdir -p $(BUILD)/ct
	@for test in ct_a ct_b; do \
	  rm -f $(BUILD)/ct/$$test.trace; \
	  $(PY) dv/run_top.py --vectors $(VECTORS) --build $(BUILD)/ct --sim "$(SIM_TEMPLATE)" \
	    --simulators sim --tests $$test --extra "+trace=$(BUILD)/ct/$$test.trace" || exit 1; \
	done
	$(PY) dv/perf_report.py --trace-a $(BUILD)/ct/ct_a.trace --trace-b $(BUILD)/ct/ct_b.trace \
	  --out $(BUILD)/ct/results.txt

$(VECTORS)/.done: $(VECTOR_SOURCES) $(VENV)/.done
	rm -rf $(VECTORS)
	$(PY) dv/model/gen_vectors.py --out $(VECTORS) --test all
	touch $@

vectors: $(VECTORS)/.done

# Tests run in both simulators must end on the same cycle with the same manager-port trace
top: vectors
	$(TOP_RUN) --vectors $(VECTORS) --build $(BUILD)/top --simulators $(SIMULATORS) --tests $(TESTS) \
	  --coverage --compare --verilator-max-cores $(VERILATOR_MAX_CORES)

# Protocol models, outside CI
model:
	command -v rumur > /dev/null || apt-get install -y -qq rumur
	MODEL_BUILD_DIR=$(CURDIR)/$(BUILD)/murphi dv/murphi/run.sh

# Planted faults: the table is drawn once, then every row runs against its test
mutants-draw:
	dv/mutants/draw.sh

mutants: vectors rns-vectors msk-vectors
	$(PY) dv/mutants/run.py --table dv/mutants/table.tsv --build $(BUILD)/mutants --vectors $(VECTORS) \
	  --rns-vectors $(RNS_VECTORS) --msk-vectors $(MSK_VECTORS) \
	  --sim "$(SIM_TEMPLATE)" --sim-lint "$(SIM_LINT_TEMPLATE)" --jobs $(JOBS)

# RNS pipeline: its vectors, top-level tests in both simulators, runs from a
# random initial state and the figures
RNS_VECTORS     := $(BUILD)/rns_vectors
RNS_TESTS       ?= all
RNS_BIND        ?= dv/rns_tb/bind.f
RNS_COVER       ?=
RNS_RANDOM_INIT_TESTS ?= rns_smoke,rns_bconv_smoke,rns_ksip_smoke,rns_reset_mid_job

RNS_RUN = $(TOP_RUN) --block rns --vectors $(RNS_VECTORS) --rtl rtl/rns.f \
  --bind "$(RNS_BIND)" --tb dv/rns_tb/tb.f

$(RNS_VECTORS)/.done: $(VECTOR_SOURCES) $(VENV)/.done
	rm -rf $(RNS_VECTORS)
	$(PY) dv/model/gen_vectors.py --block rns --out $(RNS_VECTORS) --test all
	touch $@

rns-vectors: $(RNS_VECTORS)/.done

rns-top: rns-vectors
	$(RNS_RUN) --build $(BUILD)/rns_top --simulators $(SIMULATORS) --tests $(RNS_TESTS) \
	  --coverage --cover "$(RNS_COVER)" --compare

rns-top-random: rns-vectors
	$(RNS_RUN) --build $(BUILD)/rns_top_random --simulators sim --tests $(RNS_RANDOM_INIT_TESTS) \
	  --extra "$(call SIM_RANDOM_INIT,$(SEED),apy_rns_top) +tb_random_start"

# The figures read the simulator's logs of rns-top
rns-perf: rns-top
	$(PY) dv/rns_perf_report.py --build $(BUILD)/rns_top --out $(BUILD)/rns_top/results.txt

# Manager-port handshakes and completion cycles of rns_ct_a and rns_ct_b, compared cycle by cycle
rns-ct-compare: rns-vectors
	@mkdir -p $(BUILD)/rns_ct
	@for test in rns_ct_a rns_ct_b; do \
	  rm -f $(BUILD)/rns_ct/$$test.trace; \
	  $(RNS_RUN) --build $(BUILD)/rns_ct --simulators sim --tests $$test \
	    --extra "+trace=$(BUILD)/rns_ct/$$test.trace" || exit 1; \
	done
	$(PY) dv/rns_perf_report.py --trace-a $(BUILD)/rns_ct/rns_ct_a.trace \
	  --trace-b $(BUILD)/rns_ct/rns_ct_b.trace --out $(BUILD)/rns_ct/results.txt

rns-test: rns-top rns-top-random rns-perf rns-ct-compare

clean:
	rm -rf $(BUILD)

# CI runs every step below as a target of its own, side by side under make's job
# server (make -j ci), each into its own log. A block adds its steps to these lists.
LINT_STEPS  := $(ENGINE_LINT) lint-rns lint-msk
TEST_STEPS  := top unit rns-top top-random rns-top-random ct-compare rns-ct-compare model-test perf rns-perf \
               msk-model msk-top msk-top-random msk-perf msk-ct-compare
CHECK_STEPS := formal mutants elab coverage
CI_FIRST    := top formal
CI_STEPS     = $(CI_FIRST) $(filter-out $(CI_FIRST),$(TEST_STEPS) $(CHECK_STEPS) $(LINT_STEPS))
CI_LOGS     ?= $(BUILD)/ci

# Steps that read the results of others wait for them
CI_AFTER_perf     := top ct-compare
CI_AFTER_rns-perf := rns-top
CI_AFTER_msk-perf := msk-top
CI_AFTER_coverage := unit top rns-top msk-top

ci: $(addprefix $(CI_LOGS)/,$(addsuffix .step,$(CI_STEPS)))

ci-steps:
	@echo $(CI_STEPS)

# A step's exit status, then its wall, user and system seconds
.SECONDEXPANSION:
$(CI_LOGS)/%.step: $$(addprefix $(CI_LOGS)/,$$(addsuffix .step,$$(CI_AFTER_$$*))) FORCE
	@mkdir -p $(CI_LOGS)
	@echo "$* starts"
	@bash -c 'TIMEFORMAT="%0R %0U %0S"; { time $(MAKE) --no-print-directory $(addprefix -o ,$(CI_AFTER_$*)) $* \
	  >$(CI_LOGS)/$*.log 2>&1; } 2>$(CI_LOGS)/$*.time; echo "$$? $$(cat $(CI_LOGS)/$*.time)" >$@'
	@read -r code wall user system <$@; echo "$* ends ($$code) after $$wall s"; exit $$code

FORCE:
