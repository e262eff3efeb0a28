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

clean:
	rm -rf $(BUILD_DIR)
