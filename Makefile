# Sinhalite-DEMOD build and test entry points.

SHELL := /bin/bash
BUILDS := rtl/builds.txt
BUILD_DIR := build

.PHONY: all lint test elab mutants targets clean

all: lint test elab

# Verilator -Wall and slang on every shipped build listed in rtl/builds.txt
lint:
	@set -e; grep -v '^#' $(BUILDS) | while read -r top lists; do \
	  [ -n "$$top" ] || continue; \
	  args=$$(for list in $$lists; do printf -- '-f %s ' $$list; done); \
	  echo "lint $$top"; \
	  verilator --lint-only -Wall rtl/lint.vlt $$args --top-module $$top; \
	  slang --quiet --error-limit=20 -Werror $$args --top $$top; \
	done
	@echo "lint clean"

test:
	python3 dv/run_tests.py

# Yosys reads each build whole and rejects latches, loops and bad drivers
elab:
	@set -e; mkdir -p $(BUILD_DIR)/elab; grep -v '^#' $(BUILDS) | while read -r top lists; do \
	  [ -n "$$top" ] || continue; \
	  echo "elab $$top"; \
	  ELAB_TOP=$$top ELAB_FLISTS="$$lists" TMPDIR=/tmp \
	    yosys -q -l $(BUILD_DIR)/elab/$$top.log -c syn/elab.tcl >/dev/null \
	    || { tail -20 $(BUILD_DIR)/elab/$$top.log; exit 1; }; \
	done
	@echo "elab clean"

mutants:
	python3 scripts/mutants.py run

# Long runs that measure the requirement targets, outside CI. The first 200
# acquisitions of the seven batches are counted against the 98% target.
TARGET_JOBS ?= 2
targets:
	@rm -f $(BUILD_DIR)/targets/acq_batch_*.txt
	@status=0; \
	python3 dv/run_tests.py --kind target --jobs $(TARGET_JOBS) || status=1; \
	python3 dv/top/acq_count.py $(foreach n,1 2 3 4 5 6 7,$(BUILD_DIR)/targets/acq_batch_$(n).txt) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
