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

# One unit at a time, smallest first. A unit that fails at full size is run
# again with 1,024 connections.
SYNTH_UNITS ?= bmj_stats bmj_rx_parse bmj_exc bmj_tx_compute bmj_dma bmj_rx_tcp \
  bmj_tx_sched bmj_conn bmj_timer bmj_rx_place bmj_lookup bmj_host bmj_ctx bmj_tx_build
SYNTH_REDUCED := bmj_tx_sched bmj_conn bmj_timer bmj_rx_place bmj_lookup bmj_host bmj_ctx bmj_tx_build

.PHONY: synth
synth:
	@mkdir -p $(BUILD_DIR)/synth
	@for unit in $(SYNTH_UNITS); do \
	  syn/synth.sh $$unit $(BUILD_DIR)/synth || \
	  if echo " $(SYNTH_REDUCED) " | grep -q " $$unit "; then \
	    syn/synth.sh $$unit $(BUILD_DIR)/synth "N_CONN 1024" || true; \
	  fi; \
	done
	@syn/report.py $(BUILD_DIR)/synth $(SYNTH_UNITS)

clean:
	rm -rf $(BUILD_DIR)
