SHELL := /bin/bash

include tools/tools.mk

BUILD ?= build
JOBS ?= $(shell nproc)
RTL_F := rtl/thb.f
MODEL_F := rtl/models.f

# shipped builds for lint: name and top parameters
LINT_BUILDS := \
  default: \
  banks8:-GNUM_BANKS=8 \
  banks32:-GNUM_BANKS=32 \
  depth16:-GQUEUE_DEPTH=16 \
  depth64:-GQUEUE_DEPTH=64 \
  row12:-GROW_WIDTH=12 \
  row15:-GROW_WIDTH=15 \
  id1:-GAXI_ID_WIDTH=1 \
  id16:-GAXI_ID_WIDTH=16

VERILATOR_LINT := verilator --lint-only -Wall --top-module thb_syn_top

.PHONY: all ci lint lint-verilator lint-slang elab test model clean

all: ci

ci: lint elab test mutants

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for build in $(LINT_BUILDS); do \
	  name=$${build%%:*}; params=$${build#*:}; \
	  echo "lint verilator $$name"; \
	  $(VERILATOR_LINT) $$params -f $(MODEL_F) -f $(RTL_F) syn/thb_syn_top.sv; \
	done

lint-slang:
	@set -e; for build in $(LINT_BUILDS); do \
	  name=$${build%%:*}; params=$${build#*:}; \
	  echo "lint slang $$name"; \
	  slang --quiet -Werror --top thb_syn_top $${params} -f $(MODEL_F) -f $(RTL_F) syn/thb_syn_top.sv; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	$(SYNTH_LINT) --top thb_top $(SYNTH_LINT_OURS) rtl/models/*.sv -f $(RTL_F) \
	  > $(BUILD)/elab/lint.log 2>&1 || { cat $(BUILD)/elab/lint.log; exit 1; }
	@grep -E "^(ERROR|WARNING)" $(BUILD)/elab/lint.log || true
	@echo "elab: no latch, loop, undriven or multiply driven net"

test:
	@mkdir -p $(BUILD)/test
	SIM="$(SIM_RUN)" SEED_OPT="$(SIM_SEED_OPT)" TOP_OPT="$(SIM_TOP_OPT)" BUILD=$(BUILD)/test JOBS=$(JOBS) \
	  bash dv/run_tests.sh dv/tests.txt

model:
	bash model/run.sh $(BUILD)/model

.PHONY: mutants
mutants:
	@mkdir -p $(BUILD)/mutants
	SIM="$(SIM_RUN)" SEED_OPT="$(SIM_SEED_OPT)" TOP_OPT="$(SIM_TOP_OPT)" FAIL_PATTERN='$(SIM_FAIL_PATTERN)' \
	  BUILD=$(BUILD)/mutants JOBS=$(JOBS) bash dv/mutants/run.sh dv/mutants/table.tsv

.PHONY: formal
formal:
	bash formal/run.sh $(BUILD)/formal

.PHONY: synth
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) $(BUILD)/synth $(RTL_F) syn/thb_syn_top.sv syn/thb.sdc $(JOBS) \
	  > $(BUILD)/synth/synth.log 2>&1 || { tail -20 $(BUILD)/synth/synth.log; exit 1; }
	@cat $(BUILD)/synth/summary.txt

clean:
	rm -rf $(BUILD)
