# Sinhalite-DEMOD build and test entry points.

SHELL := /bin/bash
BUILDS := rtl/builds.txt
BUILD_DIR := build

.PHONY: all lint test elab mutants formal coverage targets synth gates pnr clean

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

# SymbiYosys proofs at small sizes, one line per proof
formal:
	python3 scripts/formal.py

# Line, branch and cover-point coverage of the CI tests, read from the data of
# the last SDM_COVERAGE=1 make test, which builds every RTL bench with coverage
coverage:
	python3 dv/coverage/report.py

# Long runs that measure the requirement targets, outside CI. The first 200
# acquisitions of the seven batches of each detector are counted against the
# 98% target.
TARGET_JOBS ?= 2
targets:
	@rm -f $(BUILD_DIR)/targets/acq_batch_*.txt
	@status=0; \
	python3 dv/run_tests.py --kind target --jobs $(TARGET_JOBS) || status=1; \
	python3 dv/top/acq_count.py --detector PD $(foreach n,1 2 3 4 5 6 7,$(BUILD_DIR)/targets/acq_batch_$(n).txt) || status=1; \
	python3 dv/top/acq_count.py --detector CPD $(foreach n,1 2 3 4 5 6 7,$(BUILD_DIR)/targets/acq_batch_cpd_$(n).txt) || status=1; \
	exit $$status

# ORFS synthesis for ASAP7 and slow-corner timing of the netlist, outside CI.
# SYNTH_TOP picks another build from rtl/builds.txt for a unit-by-unit run.
SYNTH_TOP ?= sdm_top
SYNTH_DIR := $(abspath $(BUILD_DIR)/synth)
SYNTH_RESULTS := $(SYNTH_DIR)/results/asap7/$(SYNTH_TOP)/base
SYNTH_REPORTS := $(SYNTH_DIR)/reports/asap7/$(SYNTH_TOP)/base

synth:
	@set -e; [ -d "$(FLOW_HOME)" ] || { echo "synth: FLOW_HOME does not point to ORFS"; exit 1; }; \
	  lists=$$(awk -v top=$(SYNTH_TOP) '$$1 == top {$$1 = ""; print}' $(BUILDS)); \
	  [ -n "$$lists" ] || { echo "synth: $(SYNTH_TOP) is not in $(BUILDS)"; exit 1; }; \
	  files=$$(python3 syn/flist.py $$lists); \
	  rm -f $(SYNTH_RESULTS)/1_* $(SYNTH_RESULTS)/clock_period.txt $(SYNTH_REPORTS)/synth_*; \
	  $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYNTH_DIR) \
	    DESIGN_NAME=$(SYNTH_TOP) SDM_SYN_DIR=$(abspath syn) SDM_VERILOG_FILES="$$files" synth
	set -o pipefail; PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 SYNTH_RESULTS=$(SYNTH_RESULTS) \
	  openroad -no_init -exit syn/sta.tcl | tee $(SYNTH_REPORTS)/sta.txt
	python3 scripts/synth_report.py $(SYNTH_REPORTS)/synth_stat.txt $(SYNTH_REPORTS)/sta.txt

# Gate-level runs of the netlist that make synth left for GATES_TOP, outside CI.
# For sdm_top: reset from an unknown state in Icarus with the platform's cell
# models, then tb_gates on the netlist and on the RTL in Verilator, whose output
# streams must be equal.
GATES_TOP ?= sdm_top

gates:
	python3 dv/gates/run_gates.py $(GATES_TOP) $(SYNTH_DIR)/results/asap7/$(GATES_TOP)/base/1_2_yosys.v

# ORFS layout for ASAP7 from synthesis to the routed block, outside CI. The full
# design does not fit in memory, so the units are laid out one by one. PNR_TOP
# picks one build of rtl/builds.txt.
PNR_UNITS := sdm_slicer sdm_symbol_sched sdm_output sdm_recovery sdm_ingest sdm_monitor sdm_agc
PNR_TOP ?= $(PNR_UNITS)
PNR_DIR := $(abspath $(BUILD_DIR)/pnr)
PNR_CORES ?= 3

pnr:
	@set -e; [ -d "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME does not point to ORFS"; exit 1; }; \
	  for top in $(PNR_TOP); do \
	    lists=$$(awk -v top=$$top '$$1 == top {$$1 = ""; print}' $(BUILDS)); \
	    [ -n "$$lists" ] || { echo "pnr: $$top is not in $(BUILDS)"; exit 1; }; \
	    files=$$(python3 syn/flist.py $$lists); \
	    flow="$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/pnr.mk) WORK_HOME=$(PNR_DIR) \
	      DESIGN_NAME=$$top SDM_SYN_DIR=$(abspath syn) NUM_CORES=$(PNR_CORES)"; \
	    $$flow clean_all >/dev/null; \
	    $$flow SDM_VERILOG_FILES="$$files" finish; \
	    python3 scripts/pnr_report.py $(PNR_DIR) $$top; \
	  done

clean:
	rm -rf $(BUILD_DIR)
