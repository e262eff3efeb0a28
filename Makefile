# Bemidji-TOE build targets
BUILDS := large small
BUILD_DIR := build
JOBS ?= $(shell nproc)
SHELL := /bin/bash

# Tests and mutants share one compiler cache
export JOBS
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache

.PHONY: ci lint test elab model mutants coverage coverage-report formal clean

# Line, branch and covergroup counts in the test builds (make ci sets 1)
COVERAGE ?= 0
export COVERAGE

# Every stage prints its wall time. Lint, elab and formal run beside the tests,
# whose first minutes leave cores free, and their logs follow the tests' log.
# The tests count coverage, and the report reads their data. Mutants start
# only when all of these have passed, and build with the same options so that
# they find the test builds' C++ in the compiler cache.
stage = start=$$(date +%s); $(2); status=$$?; echo "stage $(1): $$(($$(date +%s) - start)) s"; exit $$status

ci:
	@mkdir -p $(BUILD_DIR)
	@($(call stage,lint and elab,$(MAKE) --no-print-directory -k -j $(JOBS) -O lint elab >$(BUILD_DIR)/checks.log 2>&1)) & \
	checks=$$!; \
	($(call stage,formal,$(MAKE) --no-print-directory formal >$(BUILD_DIR)/formal.log 2>&1)) & \
	formal=$$!; \
	($(call stage,test,$(MAKE) --no-print-directory test COVERAGE=1)); test_status=$$?; \
	($(call stage,coverage,$(MAKE) --no-print-directory coverage-report)); coverage_status=$$?; \
	wait $$checks; checks_status=$$?; \
	wait $$formal; formal_status=$$?; \
	cat $(BUILD_DIR)/checks.log $(BUILD_DIR)/formal.log; \
	[ $$checks_status -eq 0 ] && [ $$test_status -eq 0 ] && [ $$coverage_status -eq 0 ] && [ $$formal_status -eq 0 ]
	@$(call stage,mutants,$(MAKE) --no-print-directory mutants COVERAGE=1)

# Each build's Verilator lint, slang and Yosys elaboration are separate jobs
lint: $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))

elab: $(foreach b,$(BUILDS),elab-$(b))

lint-verilator-%:
	@echo "lint verilator $*"
	@verilator --lint-only -Wall rtl/lint.vlt --top-module bmj_top -f rtl/bmj_$*.f

lint-slang-%:
	@echo "lint slang $*"
	@slang -q --top bmj_top -f rtl/bmj_$*.f

elab-%:
	@echo "elab yosys $*"
	@mkdir -p $(BUILD_DIR)/elab
	@syn/elab.sh $* $(BUILD_DIR)/elab

test:
	@BUILD_DIR=$(BUILD_DIR)/test dv/run_tests.sh '$(FILTER)'

# The tests again with coverage, then the report. A unit below the target is
# listed in the report; missing or unreadable data fails.
coverage:
	@BUILD_DIR=$(BUILD_DIR)/test COVERAGE=1 dv/run_tests.sh '$(FILTER)'; status=$$?; \
	$(MAKE) --no-print-directory coverage-report && exit $$status

coverage-report:
	@dv/coverage/report.py $(BUILD_DIR)/test $(BUILD_DIR)/coverage

model:
	@model/run.sh $(BUILD_DIR)/model

# The eqy proofs run beside the mutant runs
mutants:
	@mkdir -p $(BUILD_DIR)
	@MUTANT_DIR=$(BUILD_DIR)/mutants dv/mutants/equiv.sh >$(BUILD_DIR)/equiv.log 2>&1 & equiv=$$!; \
	MUTANT_DIR=$(BUILD_DIR)/mutants BASELINE_BUILD=$(BUILD_DIR)/test dv/mutants/run.sh $(UNITS); status=$$?; \
	wait $$equiv; equiv_status=$$?; cat $(BUILD_DIR)/equiv.log; \
	[ $$status -eq 0 ] && [ $$equiv_status -eq 0 ]

formal:
	@BUILD_DIR=$(BUILD_DIR)/formal formal/run.sh $(FILTER)

# Constrained-random soak on more seeds and longer runs (outside CI)
SOAK_SEEDS ?= 101 102 103 104 105 106 107 108
SOAK_CYCLES ?= 1000000
SOAK_CONNS ?= 800
SOAK_BULK ?= 3
SOAK_BULK_BYTES ?= 1048576

.PHONY: soak
soak:
	@BUILD_DIR=$(BUILD_DIR)/soak dv/run_tests.sh '^soak_1 '
	@failed=0; for s in $(SOAK_SEEDS); do d=$(BUILD_DIR)/soak/seed_$$s; mkdir -p $$d; \
	  (cd $$d && ../obj/bmj_tb_top_dv_top_tb_large.f/sim +verilator+seed+$$s +test=soak \
	  +soak_cycles=$(SOAK_CYCLES) +soak_conns=$(SOAK_CONNS) +soak_bulk=$(SOAK_BULK) +soak_bulk_bytes=$(SOAK_BULK_BYTES) \
	  +soak_passive=1 >sim.log 2>&1); \
	  if grep -q "TEST PASSED" $$d/sim.log; then echo "PASS soak seed $$s"; \
	  else echo "FAIL soak seed $$s (see $$d/sim.log)"; failed=$$((failed + 1)); fi; \
	done; [ $$failed -eq 0 ]

# Synthesis, placement and timing, unit by unit. A unit named in
# SYNTH_SIZES runs at the size given there (unit:PARAM=VALUE,PARAM=VALUE),
# every other one at full size. SYNTH_JOBS units run at once, each on
# SYNTH_CORES cores. SYNTH_PLACE=0 in the environment stops each run after
# synthesis, and SYNTH_RESUME=1 places a run that was synthesized before.
# The report fails on a unit that did not finish or has negative slack.
SYNTH_UNITS ?= bmj_tx_build bmj_lookup bmj_tx_sched bmj_rx_tcp bmj_conn bmj_rx_place \
  bmj_host bmj_dma bmj_ctx bmj_timer bmj_rx_parse bmj_exc bmj_tx_compute bmj_stats
SYNTH_SIZES ?= bmj_tx_build:N_CONN=256 bmj_lookup:N_CONN=256 bmj_tx_sched:N_CONN=256 \
  bmj_conn:N_CONN=256 bmj_rx_place:N_CONN=256 bmj_host:N_QP=16,N_CONN=1024 \
  bmj_ctx:N_CONN=256 bmj_timer:N_CONN=256
SYNTH_JOBS ?= 3
SYNTH_CORES ?= $(shell echo $$(( $$(nproc) / $(SYNTH_JOBS) > 1 ? $$(nproc) / $(SYNTH_JOBS) : 1 )))
SYNTH_STEP_MINUTES ?= 40
SYNTH_PLACE_MINUTES ?= 90
export SYNTH_STEP_MINUTES SYNTH_PLACE_MINUTES

# A unit's size parameters as syn/*.sh take them ("N_CONN 256")
unit_size = $(shell printf '%s\n' $(2) | sed -n "s/^$(1)://p" | tr ',=' '  ')

.PHONY: synth
synth:
	@mkdir -p $(BUILD_DIR)/synth
	@$(MAKE) --no-print-directory -k -j $(SYNTH_JOBS) $(addprefix synth-,$(SYNTH_UNITS))
	@syn/report.py $(BUILD_DIR)/synth $(SYNTH_UNITS)

synth-%:
	@NUM_CORES=$(SYNTH_CORES) syn/synth.sh $* $(BUILD_DIR)/synth "$(call unit_size,$*,$(SYNTH_SIZES))" || true

# Layout to the routed chip, unit by unit, every unit of the block. A unit
# past about 40,000 cells at full size runs at the reduced size given in
# PNR_SIZES. PNR_JOBS units run at once, each on PNR_CORES cores, and
# PNR_WRAP is a command each run is wrapped in, such as a job-slot lock.
# The report fails on any unit that misses the layout.
PNR_UNITS ?= bmj_rx_tcp bmj_tx_build bmj_lookup bmj_tx_sched bmj_conn bmj_ctx bmj_timer \
  bmj_dma bmj_host bmj_rx_place bmj_rx_parse bmj_exc bmj_tx_compute bmj_stats
PNR_SIZES ?= bmj_dma:DATA_W=64,N_RTAG=16,N_WBURST=32 bmj_host:N_QP=8,N_CONN=256 bmj_rx_place:N_CONN=512,N_QP=4,N_RING=2
PNR_JOBS ?= 2
PNR_CORES ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 1 ? $$(nproc) / $(PNR_JOBS) : 1 )))
PNR_WRAP ?=

.PHONY: pnr
pnr:
	@mkdir -p $(BUILD_DIR)/pnr
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS))
	@syn/pnr_report.py $(BUILD_DIR)/pnr $(PNR_UNITS)

pnr-%:
	@NUM_CORES=$(PNR_CORES) $(PNR_WRAP) syn/pnr.sh $* $(BUILD_DIR)/pnr "$(call unit_size,$*,$(PNR_SIZES))" || true

clean:
	rm -rf $(BUILD_DIR)
