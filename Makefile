# Bemidji-TOE build targets
BUILDS := large small
BUILD_DIR := build

.PHONY: ci lint test elab model mutants clean

ci: lint elab test mutants

lint:
	@for b in $(BUILDS); do \
	  echo "lint verilator $$b"; \
	  verilator --lint-only -Wall rtl/lint.vlt --top-module bmj_top -f rtl/bmj_$$b.f || exit 1; \
	  echo "lint slang $$b"; \
	  slang -q --top bmj_top -f rtl/bmj_$$b.f || exit 1; \
	done

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for b in $(BUILDS); do \
	  echo "elab yosys $$b"; \
	  syn/elab.sh $$b $(BUILD_DIR)/elab || exit 1; \
	done

test:
	@BUILD_DIR=$(BUILD_DIR)/test dv/run_tests.sh $(FILTER)

model:
	@model/run.sh $(BUILD_DIR)/model

mutants:
	@MUTANT_DIR=$(BUILD_DIR)/mutants dv/mutants/run.sh $(UNITS)
	@MUTANT_DIR=$(BUILD_DIR)/mutants dv/mutants/equiv.sh

.PHONY: formal
formal:
	@BUILD_DIR=$(BUILD_DIR)/formal formal/run.sh $(FILTER)

# Constrained-random soak on more seeds and longer runs (outside CI)
SOAK_SEEDS ?= 101 102 103 104 105 106 107 108
SOAK_CYCLES ?= 1000000
SOAK_CONNS ?= 800

.PHONY: soak
soak:
	@BUILD_DIR=$(BUILD_DIR)/soak dv/run_tests.sh '^soak_1 '
	@for s in $(SOAK_SEEDS); do d=$(BUILD_DIR)/soak/seed_$$s; mkdir -p $$d; \
	  (cd $$d && ../obj/bmj_tb_top_dv_top_tb_large.f/sim +verilator+seed+$$s +test=soak \
	  +soak_cycles=$(SOAK_CYCLES) +soak_conns=$(SOAK_CONNS) >sim.log 2>&1); \
	  if grep -q "TEST PASSED" $$d/sim.log; then echo "PASS soak seed $$s"; else echo "FAIL soak seed $$s (see $$d/sim.log)"; fi; \
	done

# Unit by unit, largest first, two at a time
SYNTH_UNITS ?= bmj_tx_build bmj_ctx bmj_rx_place bmj_timer bmj_lookup bmj_conn \
  bmj_tx_sched bmj_rx_tcp bmj_host bmj_dma bmj_exc bmj_rx_parse bmj_tx_compute bmj_stats

.PHONY: synth
synth:
	@mkdir -p $(BUILD_DIR)/synth
	@printf '%s\n' $(SYNTH_UNITS) | xargs -P 2 -I{} syn/synth.sh {} $(BUILD_DIR)/synth || true
	@syn/report.py $(BUILD_DIR)/synth $(SYNTH_UNITS)

clean:
	rm -rf $(BUILD_DIR)
