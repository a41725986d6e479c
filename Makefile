SHELL := /bin/bash
.DEFAULT_GOAL := ci

BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1

RTL_F := rtl/hbf_rtl.f
CHK_F := rtl/hbf_chk.f
REDUCED_DEFS := +define+HBF_GROUPS=2 +define+HBF_ENGINES=2 +define+HBF_BANK_WORDS=72

VERILATOR ?= verilator
VFLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	--x-assign unique --x-initial unique -O2 -CFLAGS -O1

.PHONY: ci lint test elab top-build random-long mutants clean

ci:
	bash scripts/ci.sh $(BUILD)

# lint: Verilator -Wall and slang on each shipped build
lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -Irtl/pkg -f $(RTL_F) --top-module hbf_top rtl/lint/hbf_waivers.vlt
	$(VERILATOR) --lint-only -Wall -Irtl/pkg $(REDUCED_DEFS) -f $(RTL_F) --top-module hbf_top rtl/lint/hbf_waivers.vlt
	slang -Irtl/pkg -f $(RTL_F) --top hbf_top -q
	slang -Irtl/pkg -DHBF_GROUPS=2 -DHBF_ENGINES=2 -DHBF_BANK_WORDS=72 -f $(RTL_F) --top hbf_top -q

# elab: yosys reads the whole design and checks its structure
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp bash scripts/elab.sh $(BUILD)/elab

# one unit testbench: dv/unit/NAME/tb.f with top module hbf_tb_NAME
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) --binary $(VFLAGS) -Irtl/pkg -f dv/unit/$*/tb.f --top-module hbf_tb_$* \
		-Mdir $(BUILD)/unit/$* -o hbf_tb_$* > $(BUILD)/unit/$*/build.log 2>&1 || \
		{ tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	cd $(BUILD)/unit/$* && ./hbf_tb_$* +seed=$(SEED) > run.log 2>&1; status=$$?; tail -5 run.log; \
		grep -q "^TEST PASSED" run.log && [ $$status -eq 0 ]

# top-level testbench with the reference model; top-build always rebuilds,
# a top-NAME test builds only when the binary is missing
TOP_BIN := $(BUILD)/top/hbf_tb_top

top-build:
	rm -f $(TOP_BIN)
	$(MAKE) --no-print-directory $(TOP_BIN)

$(TOP_BIN):
	@mkdir -p $(BUILD)/top
	$(MAKE) -C dv/model BUILD=$(abspath $(BUILD))/model
	$(VERILATOR) --binary $(VFLAGS) -Irtl/pkg -Idv/tb -f dv/tb/tb.f --top-module hbf_tb_top \
		$(abspath $(BUILD))/model/libhbf_model.a -LDFLAGS -lm \
		-Mdir $(BUILD)/top -o hbf_tb_top > $(BUILD)/top/build.log 2>&1 || \
		{ tail -40 $(BUILD)/top/build.log; exit 1; }

top-%: $(TOP_BIN)
	cd $(BUILD)/top && ./hbf_tb_top +test=$* +seed=$(SEED) $(TOP_ARGS) +verilator+rand+reset+2 +verilator+seed+$(SEED) > $*.log 2>&1; status=$$?; tail -5 $*.log; \
		grep -q "^TEST PASSED" $*.log && [ $$status -eq 0 ]

# longer random runs, outside CI
LONG_SEEDS ?= 11 12 13 14 15 16 17 18
random-long: $(TOP_BIN)
	for seed in $(LONG_SEEDS); do \
		$(MAKE) --no-print-directory top-random SEED=$$seed TOP_ARGS=+long || exit 1; \
	done

test:
	bash scripts/run_tests.sh $(BUILD)

mutants:
	python3 scripts/mutants.py run $(BUILD)/mutants

# synthesis with the stock OpenROAD flow in FLOW_HOME, outside CI
SYN_WORK = $(abspath $(BUILD))/syn
ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK)

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(abspath syn/synth_timing.tcl) RUN_LOG_NAME_STEM=1_3_synth_timing
	python3 scripts/synth_report.py $(SYN_WORK)/reports/asap7/hbf_top/base

clean:
	rm -rf $(BUILD)
