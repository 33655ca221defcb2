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

ci: lint elab test mutants coverage

lint: lint-verilator lint-slang

lint-verilator lint-slang: | $(BUILD)/lint

$(BUILD)/lint:
	mkdir -p $@

lint-verilator:
	@printf '%s\n' $(LINT_BUILDS) | xargs -P $(JOBS) -I{} bash -c 'build={}; \
	  $(VERILATOR_LINT) $${build#*:} -f $(MODEL_F) -f $(RTL_F) syn/thb_syn_top.sv > /dev/null 2> $(BUILD)/lint/verilator.$${build%%:*}.log \
	  && echo "lint verilator $${build%%:*}: clean" \
	  || { echo "lint verilator $${build%%:*}: failed"; cat $(BUILD)/lint/verilator.$${build%%:*}.log; exit 1; }'

lint-slang:
	@printf '%s\n' $(LINT_BUILDS) | xargs -P $(JOBS) -I{} bash -c 'build={}; \
	  slang --quiet -Werror --top thb_syn_top $${build#*:} -f $(MODEL_F) -f $(RTL_F) syn/thb_syn_top.sv \
	  > $(BUILD)/lint/slang.$${build%%:*}.log 2>&1 \
	  && echo "lint slang $${build%%:*}: clean" \
	  || { echo "lint slang $${build%%:*}: failed"; cat $(BUILD)/lint/slang.$${build%%:*}.log; exit 1; }'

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

.PHONY: coverage
coverage:
	JOBS=$(JOBS) bash dv/coverage/run.sh $(BUILD)/coverage

.PHONY: mutants
mutants:
	@mkdir -p $(BUILD)/mutants
	SIM="$(SIM_RUN)" SEED_OPT="$(SIM_SEED_OPT)" TOP_OPT="$(SIM_TOP_OPT)" FAIL_PATTERN='$(SIM_FAIL_PATTERN)' \
	  EQUIV="$(EQUIV_RTL)" BUILD=$(BUILD)/mutants JOBS=$(JOBS) bash dv/mutants/run.sh dv/mutants/table.tsv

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
