# Zermatt-DSP build targets

PYTHON ?= python3
BUILDS ?= main small mid default
JOBS ?= $(shell nproc)
PYTEST_ARGS ?=
BUILD_DIR := build
TOP := zm_top

.PHONY: all lint test elab clean

all: lint test elab

lint:
	@mkdir -p $(BUILD_DIR)/lint
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -F rtl/build_$$b.f; \
	  echo "lint: slang $$b"; \
	  slang --quiet --top $(TOP) -F rtl/build_$$b.f; \
	done
	@echo "lint: passed"

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@set -e; for b in main small; do \
	  echo "elab: yosys $$b"; \
	  yosys -q -l $(BUILD_DIR)/elab/$$b.log -p "read_slang -F rtl/build_$$b.f --top $(TOP); script syn/elab_check.ys"; \
	done
	@echo "elab: passed"

test:
	$(PYTHON) -m pytest -n $(JOBS) -q $(PYTEST_ARGS) dv/tests

clean:
	rm -rf $(BUILD_DIR)
