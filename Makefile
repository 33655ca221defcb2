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

# lane sequencer builds for lint: name and top parameters
LANE_F := rtl/thb_lane.f
LANE_LINT_BUILDS := \
  default: \
  channels1:-GNUM_CHANNELS=1 \
  wdr192:-GMAX_WDR_BITS=192 \
  wdr2048:-GMAX_WDR_BITS=2048 \
  tap4:-GTAP_WIDTH=4 \
  tap8:-GTAP_WIDTH=8 \
  testmap:-GLANE_MAP=1

.PHONY: all ci lint lint-verilator lint-slang lint-format lane-lint elab test lane-test lane-test-channels model clean

all: ci

ci: lint elab test coverage formal mutants

lint: lint-verilator lint-slang lint-format lane-lint

lint-verilator lint-slang lane-lint: | $(BUILD)/lint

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

# Every SystemVerilog file must be left unchanged by verible-verilog-format with its default options.
# The formatter's fail-safe mode is turned off, because it would pass a file that does not parse.
FORMAT_FILES = $(shell git ls-files -- '*.sv' '*.svh' '*.v' | grep -E '^(rtl|dv|formal|syn)/')

lint-format:
	@command -v verible-verilog-format > /dev/null || { echo "lint format: verible-verilog-format not found"; exit 1; }
	@[ -n "$(FORMAT_FILES)" ] || { echo "lint format: no SystemVerilog files listed by git"; exit 1; }
	@printf '%s\n' $(FORMAT_FILES) | xargs -P $(JOBS) -I{} bash -c 'set -o pipefail; \
	  verible-verilog-format --failsafe_success=false {} | cmp -s - {} \
	  || { echo "lint format: {} differs from the formatter output or does not parse"; exit 1; }'
	@echo "lint format: $(words $(FORMAT_FILES)) files clean"

lane-lint:
	@printf '%s\n' $(LANE_LINT_BUILDS) | xargs -P $(JOBS) -I{} bash -c 'build={}; \
	  log=$(BUILD)/lint/lane.verilator.$${build%%:*}.log; \
	  verilator --lint-only -Wall --top-module thb_lane_top $${build#*:} -f $(MODEL_F) -f $(LANE_F) > /dev/null 2> $$log \
	  && echo "lane lint verilator $${build%%:*}: clean" \
	  || { echo "lane lint verilator $${build%%:*}: failed"; cat $$log; exit 1; }; \
	  log=$(BUILD)/lint/lane.slang.$${build%%:*}.log; \
	  slang --quiet -Werror --top thb_lane_top $${build#*:} -f $(MODEL_F) -f $(LANE_F) > $$log 2>&1 \
	  && echo "lane lint slang $${build%%:*}: clean" \
	  || { echo "lane lint slang $${build%%:*}: failed"; cat $$log; exit 1; }'

elab:
	@mkdir -p $(BUILD)/elab
	$(SYNTH_LINT) --top thb_top $(SYNTH_LINT_OURS) rtl/models/*.sv -f $(RTL_F) \
	  > $(BUILD)/elab/lint.log 2>&1 || { cat $(BUILD)/elab/lint.log; exit 1; }
	@grep -E "^(ERROR|WARNING)" $(BUILD)/elab/lint.log || true
	@echo "elab: no latch, loop, undriven or multiply driven net"

test: lane-test
	@mkdir -p $(BUILD)/test
	SIM="$(SIM_RUN)" SEED_OPT="$(SIM_SEED_OPT)" TOP_OPT="$(SIM_TOP_OPT)" BUILD=$(BUILD)/test JOBS=$(JOBS) \
	  RANDOM_STATE_OPT="$(call SIM_RANDOM_STATE,{seed})" bash dv/run_tests.sh dv/tests.txt

# lane sequencer tests; the channel counts 3 to 7 run outside CI
LANE_RUN = SIM="$(SIM_RUN)" SEED_OPT="$(SIM_SEED_OPT)" TOP_OPT="$(SIM_TOP_OPT)" JOBS=$(JOBS) \
  RANDOM_STATE_OPT="$(call SIM_RANDOM_STATE,{seed})" LANE_STATE_MODULE=thb_lane_top

lane-test:
	@mkdir -p $(BUILD)/lane-test
	$(LANE_RUN) BUILD=$(BUILD)/lane-test bash dv/run_tests.sh dv/lane/tests.txt

lane-test-channels:
	@mkdir -p $(BUILD)/lane-test-channels
	$(LANE_RUN) BUILD=$(BUILD)/lane-test-channels bash dv/run_tests.sh dv/lane/tests_channels.txt

model:
	bash model/run.sh $(BUILD)/model

.PHONY: coverage lane-coverage
coverage:
	JOBS=$(JOBS) bash dv/coverage/run.sh $(BUILD)/coverage

# The high-end build runs the default build's coverage tests. It is left out of CI, because its C++
# compile alone takes over 15 minutes.
.PHONY: coverage-high
coverage-high:
	@mkdir -p $(BUILD)
	sed -n 's/^default /high /p' dv/coverage/tests.txt > $(BUILD)/coverage-high.tests.txt
	BUILD_LIST=dv/coverage/builds_high.txt TEST_LIST=$(BUILD)/coverage-high.tests.txt JOBS=$(JOBS) \
	  bash dv/coverage/run.sh $(BUILD)/coverage-high

# Lane sequencer line and branch coverage over its own tests. It stays out of CI until its build
# has been seen to finish within the budget of a CI run.
lane-coverage:
	JOBS=$(JOBS) bash dv/coverage/lane_run.sh $(BUILD)/coverage-lane

.PHONY: mutants lane-mutants
mutants:
	@mkdir -p $(BUILD)/mutants
	SIM="$(SIM_RUN)" SEED_OPT="$(SIM_SEED_OPT)" TOP_OPT="$(SIM_TOP_OPT)" FAIL_PATTERN='$(SIM_FAIL_PATTERN)' \
	  EQUIV="$(EQUIV_RTL)" BUILD=$(BUILD)/mutants JOBS=$(JOBS) bash dv/mutants/run.sh dv/mutants/table.tsv

# Lane sequencer mutants, in a table and lists of their own. They stay out of CI until every row has
# been run once.
lane-mutants:
	@mkdir -p $(BUILD)/lane-mutants
	SIM="$(SIM_RUN)" SEED_OPT="$(SIM_SEED_OPT)" TOP_OPT="$(SIM_TOP_OPT)" FAIL_PATTERN='$(SIM_FAIL_PATTERN)' \
	  EQUIV="$(EQUIV_RTL)" BUILD=$(BUILD)/lane-mutants JOBS=$(JOBS) bash dv/mutants/run.sh dv/mutants/lane_table.tsv

.PHONY: formal
formal:
	FORMAL_JOBS=$(JOBS) bash formal/run.sh $(BUILD)/formal

.PHONY: synth
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) $(BUILD)/synth $(RTL_F) syn/thb_syn_top.sv syn/thb.sdc $(JOBS) \
	  > $(BUILD)/synth/synth.log 2>&1 || { tail -20 $(BUILD)/synth/synth.log; exit 1; }
	@cat $(BUILD)/synth/summary.txt

# lane sequencer synthesis at the default build, by unit
LANE_SYN_TOP := syn/lane/thb_lane_syn_top.sv
LANE_SDC := syn/lane/thb_lane.sdc
LANE_UNITS := "registers" u_top/u_regs/* "flow control" u_top/u_flow/* "scan engine" u_top/u_scan/* \
  "scan buffer" u_top/u_buffer/* "interconnect" u_top/u_ict/* "repair" u_top/u_repair/* \
  "training" u_top/u_train/* "lane results" u_top/u_results/*
LANE_SYNTH_ENV := SYNTH_TOP=thb_lane_syn_top SYNTH_UNITS='$(LANE_UNITS)'

.PHONY: lane-synth
lane-synth:
	@mkdir -p $(BUILD)/lane-synth
	$(LANE_SYNTH_ENV) $(SYNTH_RUN) $(BUILD)/lane-synth $(LANE_F) $(LANE_SYN_TOP) $(LANE_SDC) $(JOBS) \
	  > $(BUILD)/lane-synth/synth.log 2>&1 || { tail -20 $(BUILD)/lane-synth/synth.log; exit 1; }
	@cat $(BUILD)/lane-synth/summary.txt

# layout at the parameters of PNR_PARAMS (NAME=VALUE ..), default size if empty
PNR_PARAMS ?=
PNR_BUILD := $(abspath $(BUILD)/pnr)
PNR_FLOW_DIR := $(PNR_BUILD)/flow
PNR_REPORTS := $(PNR_FLOW_DIR)/reports/asap7/thb/base
PNR_RESULTS := $(PNR_FLOW_DIR)/results/asap7/thb/base
PNR_LOGS := $(PNR_FLOW_DIR)/logs/asap7/thb/base
GATE_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v rtl/models/*.sv

.PHONY: pnr
pnr:
	@rm -rf $(PNR_BUILD) && mkdir -p $(PNR_BUILD)/synth $(PNR_BUILD)/gate && touch $(PNR_BUILD)/failed
	$(SYNTH_RUN) $(PNR_BUILD)/synth $(RTL_F) syn/thb_syn_top.sv syn/thb.sdc $(JOBS) $(PNR_BUILD)/synth/stages \
	  $(PNR_PARAMS) > $(PNR_BUILD)/synth/synth.log 2>&1 || { tail -20 $(PNR_BUILD)/synth/synth.log; exit 1; }
	@cat $(PNR_BUILD)/synth/summary.txt
	@# the bench without the bound assertions, whose RTL signals the netlist lacks
	grep -v -e rtl/thb.f -e rtl/models.f -e dv/sva/ dv/tb.f > $(PNR_BUILD)/gate/tb.f
	$(SIM_RUN) $(SIM_GATE_OPTS) rtl/thb_pkg.sv rtl/thb_ecc_pkg.sv $(GATE_MODELS) $(PNR_BUILD)/synth/thb_syn_top.v \
	  syn/pnr/thb_top_netlist.sv -f $(PNR_BUILD)/gate/tb.f $(SIM_TOP_OPT) tb $(SIM_SEED_OPT) 1 $(addprefix -G,$(PNR_PARAMS)) \
	  +TEST=test_smoke_rw > $(PNR_BUILD)/gate/smoke.log 2>&1 && grep -H "TEST PASSED" $(PNR_BUILD)/gate/smoke.log \
	  || { tail -20 $(PNR_BUILD)/gate/smoke.log; echo "gate-level test_smoke_rw" >> $(PNR_BUILD)/failed; }
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(PNR_FLOW_DIR) NUM_CORES=$(JOBS) \
	  PNR_NETLIST=$(PNR_BUILD)/synth/thb_syn_top.v > $(PNR_BUILD)/flow.log 2>&1 || { tail -30 $(PNR_BUILD)/flow.log; exit 1; }
	python3 syn/pnr/check_reports.py $(PNR_REPORTS) $(PNR_LOGS) || echo "layout reports" >> $(PNR_BUILD)/failed
	$(EQUIV_RUN) $(PNR_BUILD)/equiv $(PNR_RESULTS)/6_final.v $(PNR_BUILD)/synth/stages $(RTL_F) syn/thb_syn_top.sv \
	  $(PNR_PARAMS) || echo "equivalence of the routed netlist" >> $(PNR_BUILD)/failed
	@# the reset check must fail on a copy whose asynchronous resets are cut
	sed "s/\.RESETN([^)]*)/.RESETN(1'b1)/" $(PNR_BUILD)/synth/thb_syn_top.v > $(PNR_BUILD)/gate/unreset.v
	for netlist in $(PNR_BUILD)/synth/thb_syn_top.v $(PNR_RESULTS)/6_final.v $(PNR_BUILD)/gate/unreset.v; do \
	  log=$(PNR_BUILD)/gate/reset.$$(basename $$netlist .v).log; \
	  $(SIM_RUN) $(SIM_GATE_OPTS) rtl/thb_pkg.sv $(GATE_MODELS) $$netlist syn/pnr/thb_reset_tb.sv \
	    $(SIM_TOP_OPT) thb_reset_tb $(filter -GAXI_ID_WIDTH=%,$(addprefix -G,$(PNR_PARAMS))) > $$log 2>&1; \
	  echo "$$netlist: $$(grep -h -o "RESET CHECK [A-Z]*" $$log || echo no verdict)"; \
	done
	@grep -q "RESET CHECK PASSED" $(PNR_BUILD)/gate/reset.thb_syn_top.log || echo "reset check, synthesized" >> $(PNR_BUILD)/failed
	@grep -q "RESET CHECK PASSED" $(PNR_BUILD)/gate/reset.6_final.log || echo "reset check, routed" >> $(PNR_BUILD)/failed
	@grep -q "RESET CHECK FAILED" $(PNR_BUILD)/gate/reset.unreset.log || echo "reset check missed cut resets" >> $(PNR_BUILD)/failed
	@if [ -s $(PNR_BUILD)/failed ]; then echo "pnr failed:"; sed 's/^/  /' $(PNR_BUILD)/failed; exit 1; fi
	@echo "pnr: every step passed"

# lane sequencer layout of the default build, with the checks of pnr
LANE_PNR_BUILD := $(abspath $(BUILD)/lane-pnr)
LANE_PNR_FLOW_DIR := $(LANE_PNR_BUILD)/flow
LANE_PNR_REPORTS := $(LANE_PNR_FLOW_DIR)/reports/asap7/thb_lane/base
LANE_PNR_RESULTS := $(LANE_PNR_FLOW_DIR)/results/asap7/thb_lane/base
LANE_PNR_LOGS := $(LANE_PNR_FLOW_DIR)/logs/asap7/thb_lane/base
LANE_GATE_TEST := lane_command_after_reset
LANE_GATE_MODELS := $(GATE_MODELS)

.PHONY: lane-pnr
lane-pnr:
	@rm -rf $(LANE_PNR_BUILD) && mkdir -p $(LANE_PNR_BUILD)/synth $(LANE_PNR_BUILD)/gate && touch $(LANE_PNR_BUILD)/failed
	$(LANE_SYNTH_ENV) $(SYNTH_RUN) $(LANE_PNR_BUILD)/synth $(LANE_F) $(LANE_SYN_TOP) $(LANE_SDC) $(JOBS) \
	  $(LANE_PNR_BUILD)/synth/stages > $(LANE_PNR_BUILD)/synth/synth.log 2>&1 \
	  || { tail -20 $(LANE_PNR_BUILD)/synth/synth.log; exit 1; }
	@cat $(LANE_PNR_BUILD)/synth/summary.txt
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/lane/config.mk) WORK_HOME=$(LANE_PNR_FLOW_DIR) NUM_CORES=$(JOBS) \
	  PNR_NETLIST=$(LANE_PNR_BUILD)/synth/thb_lane_syn_top.v > $(LANE_PNR_BUILD)/flow.log 2>&1 \
	  || { tail -30 $(LANE_PNR_BUILD)/flow.log; exit 1; }
	python3 syn/pnr/check_reports.py $(LANE_PNR_REPORTS) $(LANE_PNR_LOGS) || echo "layout reports" >> $(LANE_PNR_BUILD)/failed
	$(LANE_SYNTH_ENV) $(EQUIV_RUN) $(LANE_PNR_BUILD)/equiv $(LANE_PNR_RESULTS)/6_final.v $(LANE_PNR_BUILD)/synth/stages \
	  $(LANE_F) $(LANE_SYN_TOP) || echo "equivalence of the routed netlist" >> $(LANE_PNR_BUILD)/failed
	@# the lane bench with the netlist in place of the RTL
	@if [ -f dv/lane/files.f ] && grep -q "^$(LANE_GATE_TEST) " dv/lane/tests.txt; then \
	  grep -v -e '^rtl/' -e '^dv/sva/' dv/lane/files.f > $(LANE_PNR_BUILD)/gate/tb.f; \
	  $(SIM_RUN) $(SIM_GATE_OPTS) rtl/thb_lane_pkg.sv $(LANE_GATE_MODELS) $(LANE_PNR_BUILD)/synth/thb_lane_syn_top.v \
	    syn/lane/thb_lane_top_netlist.sv -f $(LANE_PNR_BUILD)/gate/tb.f $(SIM_TOP_OPT) thb_lane_tb $(SIM_SEED_OPT) 1 \
	    +TEST=$(LANE_GATE_TEST) > $(LANE_PNR_BUILD)/gate/test.log 2>&1 && grep -H "TEST PASSED" $(LANE_PNR_BUILD)/gate/test.log \
	    || { tail -20 $(LANE_PNR_BUILD)/gate/test.log; echo "gate-level $(LANE_GATE_TEST)" >> $(LANE_PNR_BUILD)/failed; }; \
	else \
	  echo "gate-level test $(LANE_GATE_TEST) missing from dv/lane"; \
	  echo "gate-level test $(LANE_GATE_TEST) missing" >> $(LANE_PNR_BUILD)/failed; \
	fi
	@# the reset check must fail on a copy whose asynchronous resets are cut
	sed "s/\.RESETN([^)]*)/.RESETN(1'b1)/" $(LANE_PNR_BUILD)/synth/thb_lane_syn_top.v > $(LANE_PNR_BUILD)/gate/unreset.v
	for netlist in $(LANE_PNR_BUILD)/synth/thb_lane_syn_top.v $(LANE_PNR_RESULTS)/6_final.v $(LANE_PNR_BUILD)/gate/unreset.v; do \
	  log=$(LANE_PNR_BUILD)/gate/reset.$$(basename $$netlist .v).log; \
	  $(SIM_RUN) $(SIM_GATE_OPTS) rtl/thb_lane_pkg.sv $(LANE_GATE_MODELS) $$netlist syn/lane/thb_lane_reset_tb.sv \
	    $(SIM_TOP_OPT) thb_lane_reset_tb > $$log 2>&1; \
	  echo "$$netlist: $$(grep -h -o "RESET CHECK [A-Z]*" $$log || echo no verdict)"; \
	done
	@grep -q "RESET CHECK PASSED" $(LANE_PNR_BUILD)/gate/reset.thb_lane_syn_top.log || echo "reset check, synthesized" >> $(LANE_PNR_BUILD)/failed
	@grep -q "RESET CHECK PASSED" $(LANE_PNR_BUILD)/gate/reset.6_final.log || echo "reset check, routed" >> $(LANE_PNR_BUILD)/failed
	@grep -q "RESET CHECK FAILED" $(LANE_PNR_BUILD)/gate/reset.unreset.log || echo "reset check missed cut resets" >> $(LANE_PNR_BUILD)/failed
	@if [ -s $(LANE_PNR_BUILD)/failed ]; then echo "lane-pnr failed:"; sed 's/^/  /' $(LANE_PNR_BUILD)/failed; exit 1; fi
	@echo "lane-pnr: every step passed"

clean:
	rm -rf $(BUILD)
