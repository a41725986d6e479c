SHELL := /bin/bash
.DEFAULT_GOAL := ci

BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1
SIZE ?= full

RTL_F := rtl/hbf_rtl.f
CHK_F := rtl/hbf_chk.f
REDUCED_DEFS := +define+HBF_GROUPS=2 +define+HBF_ENGINES=2 +define+HBF_BANK_WORDS=64
REDUCED_SLANG_DEFS := $(subst +define+,-D,$(REDUCED_DEFS))

VERILATOR ?= verilator
CXX_OPT ?= -O1
VFLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	--x-assign unique --x-initial unique -O2 --output-groups 0 \
	-MAKEFLAGS "-f $(abspath scripts/verilated_process.mk) CXX_OPT=$(CXX_OPT)"

# ccache, where it is installed, keeps the objects of the Verilator runtime
# and of unchanged generated files between builds and planted-fault copies.
# The include paths are absolute, so ccache rewrites those inside the tree
# relative to the build folder, or a copy of the tree would never hit.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# every simulation starts from random register and memory contents
RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: ci lint test regress elab top-build random-long mutants clean

ci:
	bash scripts/ci.sh $(BUILD)

# lint: Verilator -Wall and slang on each shipped build
lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -Irtl/pkg -f $(RTL_F) --top-module hbf_top rtl/lint/hbf_waivers.vlt
	$(VERILATOR) --lint-only -Wall -Irtl/pkg $(REDUCED_DEFS) -f $(RTL_F) --top-module hbf_top rtl/lint/hbf_waivers.vlt
	slang -Irtl/pkg -f $(RTL_F) --top hbf_top -q
	slang -Irtl/pkg $(REDUCED_SLANG_DEFS) -f $(RTL_F) --top hbf_top -q

# elab: yosys reads the whole design and checks its structure
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp bash scripts/elab.sh $(BUILD)/elab

# one unit testbench: dv/unit/NAME/tb.f with top module hbf_tb_NAME; the
# binary is rebuilt only when a source changed
COVER_FLAGS := --coverage-line --coverage-user
COVER_SOURCES := $(wildcard dv/coverage/*.sv)
UNIT_SOURCES := Makefile $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*/*.f) $(COVER_SOURCES)

.SECONDEXPANSION:
.PRECIOUS: $(BUILD)/unit/%/hbf_tb_unit $(BUILD)/top-%/hbf_tb_top $(BUILD)/top-%/Vhbf_tb_top.mk

# a unit also depends on every file outside rtl/ that its list names, the
# folders on its include path, and the headers that its C sources include
UNIT_LIST = $(shell sed -e 's|//.*||' dv/unit/$1/tb.f)
UNIT_C = $(filter %.c,$(call UNIT_LIST,$1))
UNIT_DEPS = $(patsubst $(CURDIR)/%,%,$(abspath $(wildcard dv/unit/$1/* \
	$(filter-out +% -f,$(call UNIT_LIST,$1)) \
	$(patsubst +incdir+%,%/*,$(filter +incdir+%,$(call UNIT_LIST,$1))) \
	$(if $(call UNIT_C,$1),$(shell $(CC) -MM $(UNIT_INCLUDES) $(call UNIT_C,$1))))))

# C sources of a unit testbench can include the register header and the
# model, and a unit whose C sources include the model links its library,
# built beside the unit
UNIT_INCLUDES := -Isw -Idv/model
MODEL_MAKE = $(MAKE) -C dv/model -j $(JOBS) CC="$(strip $(OBJCACHE) $(CC))"
UNIT_MODEL = $(if $(call UNIT_C,$1),$(shell grep -l hbf_model_core.h $(call UNIT_C,$1)))

# unit and reduced-size builds carry line, branch and cover-point coverage
# with the cover modules bound into the units they contain
$(BUILD)/unit/%/hbf_tb_unit: $(UNIT_SOURCES) $$(call UNIT_DEPS,$$*) $$(if $$(call UNIT_MODEL,$$*),$$(MODEL_SOURCES))
	@mkdir -p $(@D)
	$(if $(call UNIT_MODEL,$*),$(MODEL_MAKE) BUILD=$(abspath $(@D))/model > $(@D)/model.log 2>&1 || \
		{ tail -20 $(@D)/model.log; exit 1; })
	$(VERILATOR) --binary $(VFLAGS) $(COVER_FLAGS) -Irtl/pkg -f dv/unit/$*/tb.f \
		$(addprefix -CFLAGS ,$(patsubst -I%,-I$(CURDIR)/%,$(UNIT_INCLUDES))) \
		$(if $(call UNIT_MODEL,$*),$(abspath $(@D))/model/libhbf_model.a) \
		$$(bash scripts/cover_files.sh dv/unit/$*/tb.f) --top-module hbf_tb_$* \
		-Mdir $(@D) -o hbf_tb_unit > $(@D)/build.log 2>&1 || \
		{ rm -f $@; tail -40 $(@D)/build.log; exit 1; }

# a passing run leaves its coverage data in cov-SEED.dat
unit-%: $(BUILD)/unit/%/hbf_tb_unit
	cd $(BUILD)/unit/$* && rm -f cov-$(SEED).dat && \
		./hbf_tb_unit +seed=$(SEED) $(RANDOM_INIT) +verilator+coverage+file+cov-$(SEED).part > run-$(SEED).log 2>&1; \
		status=$$?; tail -5 run-$(SEED).log; \
		if [ $$status -gt 128 ]; then echo "test stopped by signal $$((status - 128))"; fi; \
		grep -q "^TEST PASSED" run-$(SEED).log && [ $$status -eq 0 ] && \
		{ mv -f cov-$(SEED).part cov-$(SEED).dat 2>/dev/null || true; }

# top-level testbench with the reference model, one build per size (SIZE is
# full or reduced); the model library is only linked, so a change in
# dv/model relinks without verilating again
TOP_SOURCES := Makefile $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh rtl/*/*.f dv/tb/*) $(COVER_SOURCES)
MODEL_SOURCES := $(wildcard dv/model/*.c dv/model/*.h dv/model/Makefile sw/*.h)
TOP_DEFS_full :=
TOP_DEFS_reduced := $(REDUCED_DEFS)
TOP_COVER_full :=
TOP_COVER_reduced = $(COVER_FLAGS)
TOP_COVER_FILES_full :=
TOP_COVER_FILES_reduced = $(shell bash scripts/cover_files.sh dv/tb/tb.f)
TOP_DIR = $(BUILD)/top-$(SIZE)

$(BUILD)/top-%/Vhbf_tb_top.mk: $(TOP_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --main $(VFLAGS) $(TOP_COVER_$*) -Irtl/pkg -Idv/tb $(TOP_DEFS_$*) \
		-f dv/tb/tb.f $(TOP_COVER_FILES_$*) --top-module hbf_tb_top \
		$(abspath $(@D))/model/libhbf_model.a -LDFLAGS -lm \
		-Mdir $(@D) -o hbf_tb_top > $(@D)/build.log 2>&1 || \
		{ rm -f $@; tail -40 $(@D)/build.log; exit 1; }

$(BUILD)/top-%/hbf_tb_top: $(BUILD)/top-%/Vhbf_tb_top.mk $(MODEL_SOURCES)
	$(MODEL_MAKE) BUILD=$(abspath $(@D))/model >> $(@D)/build.log 2>&1 || \
		{ tail -40 $(@D)/build.log; exit 1; }
	rm -f $@
	$(MAKE) -C $(@D) -f Vhbf_tb_top.mk -f $(abspath scripts/verilated_process.mk) -j $(JOBS) \
		CXX_OPT=$(CXX_OPT) >> $(@D)/build.log 2>&1 || \
		{ rm -f $@; tail -40 $(@D)/build.log; exit 1; }

top-build: $(TOP_DIR)/hbf_tb_top

# a passing reduced-size run leaves its coverage data in NAME-SEED.dat
top-%: $(TOP_DIR)/hbf_tb_top
	cd $(TOP_DIR) && rm -f $*-$(SEED).dat && \
		./hbf_tb_top +test=$* +seed=$(SEED) $(TOP_ARGS) $(RANDOM_INIT) \
		+verilator+coverage+file+$*-$(SEED).part > $*-$(SEED).log 2>&1; status=$$?; \
		tail -5 $*-$(SEED).log; grep -q "^TEST PASSED" $*-$(SEED).log && [ $$status -eq 0 ] && \
		{ mv -f $*-$(SEED).part $*-$(SEED).dat 2>/dev/null || true; }

# longer random runs, outside CI
LONG_SEEDS ?= 11 12 13 14 15 16 17 18
random-long: $(TOP_DIR)/hbf_tb_top
	for seed in $(LONG_SEEDS); do \
		$(MAKE) --no-print-directory top-random SEED=$$seed TOP_ARGS=+long || exit 1; \
	done

# unit tests and the top-level tests at the sizes of dv/tests/top_tests.txt
test:
	bash scripts/run_tests.sh $(BUILD)

# line, branch and cover-point coverage merged from the runs of the unit tests
# and of the reduced-size top-level tests, which run first where needed
.PHONY: coverage

coverage:
	TOP_SIZES=reduced SEEDS=$(SEED) bash scripts/run_tests.sh $(BUILD); status=$$?; \
		SEED=$(SEED) python3 scripts/coverage.py $(BUILD) && exit $$status

# outside CI: more seeds, every top-level test at full size and the tests
# listed as reduced at the reduced size as well
REGRESS_SEEDS ?= 1 2 3 4

# the long accuracy cases take about 40 minutes at full size
regress:
	SEEDS="$(REGRESS_SEEDS)" TOP_SIZE=both bash scripts/run_tests.sh $(BUILD)/regress
	$(MAKE) --no-print-directory top-accuracy BUILD=$(BUILD)/regress SIZE=full SEED=1 TOP_ARGS=+long

mutants:
	python3 scripts/mutants.py run $(BUILD)/mutants

# synthesis with the stock OpenROAD flow in FLOW_HOME, outside CI; the flow
# runs serially, because make runs its two-target synthesis rule twice when
# it shares job slots
SYN_WORK = $(abspath $(BUILD))/syn
ORFS = TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK)

# Bottom-up: every unit of hbf_top alone at full size, the engine through its
# four parts, and each unit once however often it is instantiated, then the
# top and the engines' own logic with every unit as a black box.
# The longest runs are listed first, so that the parallel runs end close
# together.
SYNTH_UNITS := hbf_geom hbf_interp hbf_dly hbf_iq hbf_ingress hbf_ctl hbf_xbar hbf_out \
  hbf_sum hbf_apod hbf_engine_seq hbf_timebase hbf_store
SYNTH_PARALLEL ?= 2

.PHONY: synth synth-top

# A run that fails can leave the reports of an earlier run behind, so the
# table is printed either way and the target fails with the run.
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(SYNTH_PARALLEL) synth-top $(addprefix synth-unit-,$(SYNTH_UNITS)) || \
		{ status=1; echo "synth: a run did not finish"; }; \
	python3 scripts/synth_report.py --units $(SYN_WORK) $(SYNTH_UNITS) hbf_top_shell || status=1; \
	exit $$status

# the time line of the flow's own logs, which scripts/synth_report.py reads
TIME_FORMAT = Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.

# one unit alone at full size, such as synth-unit-hbf_iq, or at its reduced
# size with SIZE=reduced
synth-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(ORFS) HBF_UNIT=$* HBF_REDUCED_DEFINES="$(PNR_DEFINES)" synth
	/usr/bin/time -a -o $(SYN_WORK)/logs/asap7/$(PNR_NICKNAME)/base/1_3_synth_timing.log -f '$(TIME_FORMAT)' \
		env $(ORFS) HBF_UNIT=$* HBF_REDUCED_DEFINES="$(PNR_DEFINES)" run \
		RUN_SCRIPT=$(abspath syn/synth_timing.tcl) RUN_LOG_NAME_STEM=1_3_synth_timing
	python3 scripts/synth_report.py $(SYN_WORK)/reports/asap7/$(PNR_NICKNAME)/base

# The top with the units black-boxed after elaboration, flat, timed by OpenSTA
# alone because OpenROAD cannot link a cell without LEF. Each unit is modelled
# by the port budgets of its own run.
SHELL_NICKNAME = hbf_top_shell$(if $(filter reduced,$(SIZE)),_reduced)
SHELL_ORFS = $(ORFS) DESIGN_NICKNAME=$(SHELL_NICKNAME) \
	HBF_REDUCED_DEFINES="$(if $(filter reduced,$(SIZE)),$(REDUCED_SLANG_DEFS))" \
	HBF_UNITS="$(SYNTH_UNITS)" SYNTH_HIERARCHICAL=0 SYNTH_CANONICALIZE_TCL=$(abspath syn/blackbox_units.tcl)
SHELL_DIR = asap7/$(SHELL_NICKNAME)/base

synth-top:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(SHELL_ORFS) $(SYN_WORK)/results/$(SHELL_DIR)/1_2_yosys.v
	mkdir -p $(SYN_WORK)/reports/$(SHELL_DIR)
	RESULTS_DIR=$(SYN_WORK)/results/$(SHELL_DIR) REPORTS_DIR=$(SYN_WORK)/reports/$(SHELL_DIR) \
		HBF_SYN_DIR=$(abspath syn) DESIGN_NAME=hbf_top SDC_FILE=$(abspath syn/constraint.sdc) \
		LIB_FILES="$$($(SHELL_ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
		/usr/bin/time -f '$(TIME_FORMAT)' \
		sta -no_splash -exit $(abspath syn/shell_timing.tcl) > $(SYN_WORK)/logs/$(SHELL_DIR)/1_3_shell_timing.log 2>&1
	python3 scripts/synth_report.py $(SYN_WORK)/reports/$(SHELL_DIR)

# layout with the stock flow, unit by unit from the same config and SDC as
# synth-unit-NAME, outside CI. A unit past about 40,000 cells at full size is
# laid out at its own reduced size (PNR_REDUCED_NAME), with fewer channel
# groups, engines or lanes and every pipeline stage kept. SIZE=reduced
# selects it.
PNR_UNITS := hbf_timebase hbf_engine_seq hbf_xbar hbf_sum hbf_apod hbf_store hbf_ingress \
  hbf_out hbf_interp hbf_iq hbf_dly hbf_ctl hbf_geom
PNR_REDUCED_hbf_ingress := -DHBF_GROUPS=1 -DHBF_ENGINES=1
PNR_REDUCED_hbf_store := -DHBF_GROUPS=1 -DHBF_ENGINES=1 -DHBF_BANK_WORDS=64
PNR_REDUCED_hbf_xbar := -DHBF_GROUPS=2 -DHBF_ENGINES=2
PNR_REDUCED_hbf_dly := -DHBF_GROUPS=1 -DHBF_ENGINES=1
PNR_REDUCED_hbf_sum := -DHBF_ENGINES=2
PNR_REDUCED_hbf_iq := -DHBF_ENGINES=1
PNR_REDUCED_hbf_interp := -GLANE_COUNT=1
PNR_REDUCED_hbf_ctl := $(REDUCED_SLANG_DEFS)
PNR_SIZE = $(if $(PNR_REDUCED_$(1)),reduced,full)
PNR_CORES ?= 4
PNR_DEFINES = $(if $(filter reduced,$(SIZE)),$(or $(PNR_REDUCED_$*),$(REDUCED_SLANG_DEFS)))
PNR_NICKNAME = $*$(if $(filter reduced,$(SIZE)),_reduced)
PNR_ORFS = $(ORFS) NUM_CORES=$(PNR_CORES) HBF_UNIT=$* HBF_REDUCED_DEFINES="$(PNR_DEFINES)"

.PHONY: pnr

pnr:
	@status=0; \
	$(foreach unit,$(PNR_UNITS),$(MAKE) --no-print-directory pnr-unit-$(unit) \
		SIZE=$(call PNR_SIZE,$(unit)) || status=1;) \
	exit $$status

pnr-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(PNR_ORFS) synth
	$(PNR_ORFS) floorplan place cts route finish
	$(PNR_ORFS) run RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) RUN_LOG_NAME_STEM=6_pnr_timing
	python3 scripts/pnr_report.py $(SYN_WORK) $(PNR_NICKNAME)

# final netlist of a laid-out unit under Icarus from X, with the platform's
# cell models; gate-NAME runs dv/gate/hbf_gate_NAME.sv on hbf_NAME at the
# unit's layout size, or at the size given with SIZE
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GATE_MACROS = $(wildcard dv/lib/asap7/*.sv)
GATE_SIZE = $(if $(filter command line,$(origin SIZE)),$(SIZE),$(call PNR_SIZE,hbf_$*))
GATE_NETLIST = $(SYN_WORK)/results/asap7/hbf_$*$(if $(filter reduced,$(GATE_SIZE)),_reduced)/base/6_final.v

gate-%:
	@test -n "$(GATE_CELLS)" || { echo "gate: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist, run make pnr-unit-hbf_$* SIZE=$(GATE_SIZE) first"; exit 1; }
	@mkdir -p $(BUILD)/gate/$*
	iverilog -g2012 -s hbf_gate_$* -o $(BUILD)/gate/$*/gate.vvp dv/gate/hbf_gate_$*.sv dv/gate/hbf_gate_reset_check.sv \
		$(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS) > $(BUILD)/gate/$*/build.log 2>&1 || \
		{ tail -20 $(BUILD)/gate/$*/build.log; exit 1; }
	vvp -n $(BUILD)/gate/$*/gate.vvp > $(BUILD)/gate/$*/run.log 2>&1; status=$$?; \
		tail -3 $(BUILD)/gate/$*/run.log; grep -q "^TEST PASSED" $(BUILD)/gate/$*/run.log && [ $$status -eq 0 ]

# The reduced hbf_top for gate-top, bottom-up and outside CI: the shell of
# synth-top SIZE=reduced, and every unit in a run of its own inside the whole
# elaborated top, so that its modules have the names and ports of the shell's
# black boxes. The runs go SYNTH_PARALLEL at a time, the longest first, and
# their netlists are linked into one.
.PHONY: synth-top-reduced gate-top

TOP_PARTS := hbf_interp hbf_dly hbf_geom hbf_ctl hbf_iq hbf_ingress hbf_out hbf_xbar hbf_apod \
  hbf_store hbf_sum hbf_engine_seq hbf_timebase
TOP_PART_DIR = asap7/hbf_top_reduced_$(1)/base
TOP_PART_ORFS = $(ORFS) DESIGN_NICKNAME=hbf_top_reduced_$* HBF_REDUCED_DEFINES="$(REDUCED_SLANG_DEFS)" \
	HBF_UNITS="$(SYNTH_UNITS)" HBF_KEEP_UNIT=$* SYNTH_CANONICALIZE_TCL=$(abspath syn/unit_in_top.tcl)
GATE_TOP_NETLIST = $(SYN_WORK)/results/asap7/hbf_top_reduced/hbf_top.v

synth-top-part-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(TOP_PART_ORFS) $(SYN_WORK)/results/$(call TOP_PART_DIR,$*)/1_2_yosys.v

synth-top-reduced:
	$(MAKE) --no-print-directory -k -j$(SYNTH_PARALLEL) $(addprefix synth-top-part-,$(TOP_PARTS)) \
		synth-top SIZE=reduced
	@mkdir -p $(dir $(GATE_TOP_NETLIST))
	python3 scripts/link_netlist.py hbf_top $(GATE_TOP_NETLIST) \
		$(addprefix $(SYN_WORK)/results/asap7/hbf_top_shell_reduced/base/,1_2_yosys.v 1_1_blackboxes.v) \
		$(foreach unit,$(TOP_PARTS),$(SYN_WORK)/results/$(call TOP_PART_DIR,$(unit))/1_2_yosys.v)

# its netlist in the top-level testbench under Verilator, GATE_TEST=smoke by
# default; the testbench leaves out the probes and monitors of internal signals
GATE_TOP_DIR = $(BUILD)/gate/top
GATE_TOP_LIBS = $(wildcard $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz))
GATE_TEST ?= smoke

# Verilator cannot read the primitives of the platform's cell models, so the
# cells are written as plain Verilog from their liberty functions instead.
# Cells without a function (the clock gates) are left out and stop the build
# if the netlist uses them.
$(GATE_TOP_DIR)/cells.v: Makefile
	@test $(words $(GATE_TOP_LIBS)) -eq 5 || { echo "gate-top: ASAP7 liberty files missing under FLOW_HOME"; exit 1; }
	@mkdir -p $(@D)
	TMPDIR=/tmp yosys -q -p "$(foreach lib,$(GATE_TOP_LIBS),read_liberty -ignore_miss_func $(lib);) \
		write_verilog -noattr $@" > $(@D)/cells.log 2>&1 || { rm -f $@; tail -20 $(@D)/cells.log; exit 1; }

$(GATE_TOP_NETLIST):
	@echo "gate-top: no netlist, run make synth-top-reduced first"; exit 1

# The netlist has no parameters. It was synthesized with the default
# SYNC_STAGES of 2, which the testbench also uses, so its override is waived.
$(GATE_TOP_DIR)/Vhbf_tb_top.mk: $(GATE_TOP_DIR)/cells.v $(GATE_TOP_NETLIST) dv/gate/top/tb.f \
  $(wildcard dv/tb/* dv/lib/asap7/*.sv rtl/pkg/*)
	$(VERILATOR) --cc --exe --main $(VFLAGS) -Wno-PINNOTFOUND -Irtl/pkg -Idv/tb $(REDUCED_DEFS) \
		+define+HBF_TB_GATE -f dv/gate/top/tb.f $(GATE_TOP_DIR)/cells.v $(GATE_TOP_NETLIST) \
		--top-module hbf_tb_top $(abspath $(@D))/model/libhbf_model.a -LDFLAGS -lm \
		-Mdir $(@D) -o hbf_tb_top > $(@D)/build.log 2>&1 || \
		{ rm -f $@; tail -40 $(@D)/build.log; exit 1; }

$(GATE_TOP_DIR)/hbf_tb_top: $(GATE_TOP_DIR)/Vhbf_tb_top.mk $(MODEL_SOURCES)
	$(MAKE) -C dv/model BUILD=$(abspath $(@D))/model >> $(@D)/build.log 2>&1 || \
		{ tail -40 $(@D)/build.log; exit 1; }
	rm -f $@
	$(MAKE) -C $(@D) -f Vhbf_tb_top.mk -f $(abspath scripts/verilated_process.mk) -j $(JOBS) \
		CXX_OPT=$(CXX_OPT) >> $(@D)/build.log 2>&1 || \
		{ rm -f $@; tail -40 $(@D)/build.log; exit 1; }

gate-top: $(GATE_TOP_DIR)/hbf_tb_top
	cd $(GATE_TOP_DIR) && ./hbf_tb_top +test=$(GATE_TEST) +seed=$(SEED) $(RANDOM_INIT) \
		> $(GATE_TEST)-$(SEED).log 2>&1; status=$$?; tail -8 $(GATE_TEST)-$(SEED).log; \
		grep -q "^TEST PASSED" $(GATE_TEST)-$(SEED).log && [ $$status -eq 0 ]

# The reduced top laid out flat from the netlist of synth-top-reduced, with
# constraint.sdc and one clock tree, so that the ports of the block are timed
# with propagated clocks at both corners.
TOP_LAYOUT_NICKNAME = hbf_top_reduced_layout
TOP_LAYOUT_ORFS = $(ORFS) NUM_CORES=$(PNR_CORES) DESIGN_NICKNAME=$(TOP_LAYOUT_NICKNAME) \
	HBF_REDUCED_DEFINES="$(REDUCED_SLANG_DEFS)" SYNTH_NETLIST_FILES=$(GATE_TOP_NETLIST)

.PHONY: pnr-top-reduced

pnr-top-reduced: synth-top-reduced
	$(TOP_LAYOUT_ORFS) synth
	$(TOP_LAYOUT_ORFS) floorplan place cts route finish
	$(TOP_LAYOUT_ORFS) run RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) RUN_LOG_NAME_STEM=6_pnr_timing
	python3 scripts/pnr_report.py $(SYN_WORK) $(TOP_LAYOUT_NICKNAME)

# Murphi models of the output protocol with rumur, outside CI
.PHONY: model

model:
	$(MAKE) -C dv/model/murphi BUILD=$(abspath $(BUILD))/murphi

# SymbiYosys proofs of dv/formal at small sizes, then the same properties as
# concurrent assertions under Verilator
.PHONY: formal

formal:
	bash dv/formal/run.sh $(BUILD)/formal

clean:
	rm -rf $(BUILD)
