# roller-sccc build targets

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= large
TEST ?= all
SEED ?= 1
TOP ?= rsc_top
OUT ?= build
PARALLEL ?= 0
COVERAGE ?= 0

S_large := 8
S_small := 2
STEPS_large := 2
STEPS_small := 1
BUILDS := large small

# Parameters given to the top for each build (empty for a stand-in top without S)
TOP_PARAMS ?= S=$(S_$(or $*,$(BUILD))) STEPS=$(STEPS_$(or $*,$(BUILD)))

FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR := $(FLOW_HOME)/platforms/ihp-sg13g2

# Dual-port macro of the two-step banks, whose views come from the PDK as in syn/config.mk
DUAL_PORT_MACROS := RM_IHPSG13_2P_1024x16_c2_bm_bist
DUAL_PORT_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
MACRO_VIEWS = PLATFORM_DIR=$(PLATFORM_DIR) DUAL_PORT_DIR=$(DUAL_PORT_DIR) DUAL_PORT_MACROS="$(DUAL_PORT_MACROS)"
export TMPDIR := /tmp

MODEL_LISTS := -f dv/models/models.f

.PHONY: help lint lint-header lint-units lint-pnr elab-units filelists test coverage elab model synth pnr mutants mutants-ci ci clean \
	$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint                  Verilator -Wall and slang on both builds and LINT_UNITS, register header compile,"
	@echo "                           test of the layout scripts"
	@echo "make test BUILD=large|small [TEST=name] [SEED=n] [COVERAGE=1]"
	@echo "make coverage              line, branch and cover-point figures from make test COVERAGE=1"
	@echo "make elab                  Yosys latch, loop and driver checks on both builds and LINT_UNITS"
	@echo "make model                 reference model curves"
	@echo "make synth [BUILD=...]     synthesis to IHP SG13G2 cells, area by unit and timing at the slow corner"
	@echo "make synth-timing          the timing step of make synth again, on its netlist"
	@echo "make synth-engines         the engine runs and timing models of a split build (large)"
	@echo "make pnr [BUILD=...] [PNR_JOBS=n] [PNR_LIST=file]"
	@echo "                           OpenROAD flow on every layout of syn/pnr_<BUILD>.list, then the results table"
	@echo "make pnr DESIGN=... [DESIGN_PARAMS=...] [PNR_STEP=place]"
	@echo "                           one layout, whole or up to a flow step"
	@echo "make pnr-table [BUILD=...] results table of the layouts of the list"
	@echo "make formal                SymbiYosys proofs"
	@echo "make mutants               run every enabled mutant"
	@echo "make ci                    lint, test on both builds with coverage, coverage, elab, formal, mutants"

# Lint
filelists:
	@scripts/check_filelists.sh

lint: filelists lint-header $(addprefix lint-,$(BUILDS)) lint-units lint-pnr
	@echo "lint: PASS"

# Layout stamps and results table on fake work folders
lint-pnr:
	python3 scripts/pnr_scripts_test.py

# Register header compiled as C and C++ against values of the Interface specification
HEADER_FLAGS := -Wall -Wextra -Werror -pedantic -Isw -fsyntax-only

lint-header:
	@which gcc g++ > /dev/null || { echo "FAIL: gcc or g++ not found"; exit 1; }
	@echo "lint: sw/rsc_regs.h compiled by gcc -std=c11 and g++ -std=c++11"
	gcc -std=c11 $(HEADER_FLAGS) dv/sw/rsc_regs_check.c
	g++ -x c++ -std=c++11 $(HEADER_FLAGS) dv/sw/rsc_regs_check.c

$(addprefix lint-,$(BUILDS)): lint-%: filelists
	@echo "lint: verilator -Wall, build $*, top $(TOP) $(TOP_PARAMS)"
	verilator --lint-only -Wall --timing rtl/rsc_waivers.vlt -f rtl/rsc_$*.f $(MODEL_LISTS) \
		--top-module $(TOP) $(addprefix -G,$(TOP_PARAMS))
	@echo "lint: slang, build $*, top $(TOP) $(TOP_PARAMS)"
	slang -Werror --quiet -f rtl/rsc_$*.f $(MODEL_LISTS) --top $(TOP) \
		$(foreach p,$(TOP_PARAMS),-G $(p))


LINT_UNITS ?=

lint-units: filelists
	@for unit in $(LINT_UNITS); do \
		for build in $(BUILDS); do \
			echo "lint: verilator -Wall, build $$build, top $$unit"; \
			verilator --lint-only -Wall --timing rtl/rsc_waivers.vlt -f rtl/rsc_$$build.f $(MODEL_LISTS) \
				syn/units/$$unit.sv --top-module $$unit; \
			echo "lint: slang, build $$build, top $$unit"; \
			slang -Werror --quiet -f rtl/rsc_$$build.f $(MODEL_LISTS) syn/units/$$unit.sv --top $$unit; \
		done; \
	done

# Simulation
test:
	@which verilator > /dev/null || { echo "FAIL: verilator not found"; exit 1; }
	python3 scripts/run_tests.py --build $(BUILD) --test $(TEST) --seed $(SEED) --out $(OUT) \
		--parallel $(PARALLEL) $(if $(filter 1,$(COVERAGE)),--coverage)

# Coverage, from the data that make test COVERAGE=1 leaves in OUT
COVERAGE_BUILDS ?= large,small

coverage:
	@which verilator_coverage > /dev/null || { echo "FAIL: verilator_coverage not found"; exit 1; }
	python3 scripts/coverage.py --out $(OUT) --build $(COVERAGE_BUILDS)

# Elaboration checks
elab: $(addprefix elab-,$(BUILDS)) elab-units
	@echo "elab: PASS"

elab-units:
	@mkdir -p $(OUT)/elab
	@for unit in $(LINT_UNITS); do \
		{ cat rtl/rsc_large.f; echo syn/units/$$unit.sv; } > $(OUT)/elab/$$unit.f; \
		echo "elab: yosys, top $$unit, log $(OUT)/elab/$$unit.log"; \
		ELAB_TOP=$$unit ELAB_PARAMS="" ELAB_FILELIST=$(OUT)/elab/$$unit.f \
			$(MACRO_VIEWS) yosys -q -l $(OUT)/elab/$$unit.log -c syn/elab.tcl; \
	done

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(OUT)/elab
	@echo "elab: yosys, build $*, top $(TOP) $(TOP_PARAMS), log $(OUT)/elab/$*.log"
	ELAB_TOP=$(TOP) ELAB_PARAMS="$(TOP_PARAMS)" ELAB_FILELIST=rtl/rsc_$*.f \
		$(MACRO_VIEWS) yosys -q -l $(OUT)/elab/$*.log -c syn/elab.tcl

# Reference model
model:
	PYTHONPATH=model python3 -m rsc_model.curves --out $(OUT)/model $(MODEL_ARGS)

# Synthesis and timing
# The timing step runs under a cap on its address space, so that on a shared machine it fails
# rather than pushing other runs out of memory. make synth-timing repeats it on the same netlist.
# A build with SPLIT_ENGINES maps and times each engine once from its layout top, writes a timing
# model of it, and then maps and times the rest of the build with the engines as black boxes.
SYNTH_DIR = $(OUT)/synth/$(BUILD)$(if $(filter-out rsc_top,$(TOP)),/$(TOP))
STA_MEMORY_GB ?= 12
SPLIT_ENGINES_large := rsc_siso_engine rsc_map_engine
SPLIT_ENGINES_small :=
SPLIT_ENGINES ?= $(if $(filter rsc_top,$(TOP)),$(SPLIT_ENGINES_$(BUILD)))
ENGINE_DIRS = $(foreach engine,$(SPLIT_ENGINES),$(OUT)/synth/$(BUILD)/$(engine)_pnr)
.PHONY: synth-netlist synth-timing synth-engines synth-model

synth:
	$(if $(SPLIT_ENGINES),$(MAKE) --no-print-directory synth-engines)
	$(MAKE) --no-print-directory synth-netlist
	$(MAKE) --no-print-directory synth-timing

synth-engines:
	@for engine in $(SPLIT_ENGINES); do \
		echo "synth: engine $$engine of build $(BUILD), on its own"; \
		for step in synth-netlist synth-timing synth-model; do \
			$(MAKE) --no-print-directory $$step TOP=$${engine}_pnr TOP_PARAMS="STEPS=$(STEPS_$(BUILD))" \
				MODEL_MODULE=$$engine SPLIT_ENGINES= || exit 1; \
		done; \
	done

synth-netlist:
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(addprefix $(SYNTH_DIR)/,$(TOP).v area.json timing.rpt endpoints.rpt unit_paths.rpt summary.rpt)
	@{ cat rtl/rsc_$(BUILD).f; ls syn/units/$(TOP).sv 2> /dev/null || true; } > $(SYNTH_DIR)/files.f
	@echo "synth: yosys, build $(BUILD), top $(TOP) $(TOP_PARAMS), log $(SYNTH_DIR)/yosys.log"
	SYNTH_TOP=$(TOP) SYNTH_PARAMS="$(TOP_PARAMS)" SYNTH_FILELIST=$(SYNTH_DIR)/files.f \
		SYNTH_OUT=$(SYNTH_DIR) SYNTH_BLACKBOX="$(SPLIT_ENGINES)" $(MACRO_VIEWS) FLOW_HOME=$(FLOW_HOME) \
		/usr/bin/time -v -o $(SYNTH_DIR)/yosys.time yosys -l $(SYNTH_DIR)/yosys.log \
		-c syn/synth.tcl | grep --line-buffered -E "^[0-9]+\. Executing|^merge_modules|^black box"

synth-timing:
	@test -f $(SYNTH_DIR)/$(TOP).v || { echo "FAIL: no netlist at $(SYNTH_DIR)/$(TOP).v"; exit 1; }
	@for dir in $(ENGINE_DIRS); do \
		test -f $$dir/summary.rpt || { echo "FAIL: no engine run at $$dir, run make synth-engines"; exit 1; }; \
	done
	@rm -f $(addprefix $(SYNTH_DIR)/,timing.rpt endpoints.rpt unit_paths.rpt summary.rpt)
	@echo "synth: buffering and timing at the slow corner in OpenROAD, at most $(STA_MEMORY_GB) GB, report $(SYNTH_DIR)/timing.rpt"
	ulimit -v $$(( $(STA_MEMORY_GB) * 1024 * 1024 )); \
		SYNTH_TOP=$(TOP) SYNTH_OUT=$(SYNTH_DIR) $(MACRO_VIEWS) \
		SYNTH_MODELS="$(join $(addsuffix /,$(ENGINE_DIRS)),$(SPLIT_ENGINES))" \
		/usr/bin/time -v -o $(SYNTH_DIR)/sta.time openroad -no_init -exit syn/sta.tcl \
		> $(SYNTH_DIR)/timing.rpt
	python3 scripts/synth_report.py --dir $(SYNTH_DIR) --top $(TOP) --params "$(TOP_PARAMS)" \
		$(foreach dir,$(ENGINE_DIRS),--engine $(dir)) | tee $(SYNTH_DIR)/summary.rpt

# Timing model of an engine run's engine module, with a LEF that lets OpenROAD link it
synth-model:
	@test -f $(SYNTH_DIR)/$(TOP).v || { echo "FAIL: no netlist at $(SYNTH_DIR)/$(TOP).v"; exit 1; }
	@rm -f $(SYNTH_DIR)/$(MODEL_MODULE).lib $(SYNTH_DIR)/$(MODEL_MODULE).lef
	@echo "synth: timing model of $(MODEL_MODULE), at most $(STA_MEMORY_GB) GB, log $(SYNTH_DIR)/model.log"
	ulimit -v $$(( $(STA_MEMORY_GB) * 1024 * 1024 )); \
		SYNTH_TOP=$(TOP) SYNTH_OUT=$(SYNTH_DIR) MODEL_MODULE=$(MODEL_MODULE) $(MACRO_VIEWS) \
		/usr/bin/time -v -o $(SYNTH_DIR)/model.time openroad -no_init -exit syn/engine_model.tcl \
		> $(SYNTH_DIR)/model.log
	@grep -q "^model written" $(SYNTH_DIR)/model.log || { tail -5 $(SYNTH_DIR)/model.log; echo "FAIL: no timing model"; exit 1; }
	python3 scripts/model_lef.py --lib $(SYNTH_DIR)/$(MODEL_MODULE).lib --lef $(SYNTH_DIR)/$(MODEL_MODULE).lef

# Place and route with the stock flow
# Plain make pnr lays out every line of PNR_LIST, a layout top and its DESIGN_PARAMS, and DESIGN
# names one layout. Each runs in a work folder named after the top and its parameters.
# The flow redoes a step only when a file that it tracks is newer than the step's result, and it
# tracks neither syn/config.mk nor several hook scripts. Each layout therefore starts with a stamp
# of its inputs and command-line settings in the work folder, and a folder whose stamp differs is
# cleared first.
DESIGN ?=
DESIGN_PARAMS ?=
PNR_LIST ?= syn/pnr_$(BUILD).list
PNR_JOBS ?= 1
PNR_CORES = $(or $(NUM_CORES),$(shell echo $$(( $$(nproc) > $(PNR_JOBS) ? $$(nproc) / $(PNR_JOBS) : 1 ))))
# Flow target to stop at, such as place, or the whole flow when empty
PNR_STEP ?=

# Work folder, such as build/pnr/rsc_dec_mem-S8-DEPTH33 for DESIGN_PARAMS="S 8 DEPTH 33"
pnr_suffix = $(if $(1),-$(word 1,$(1))$(word 2,$(1))$(call pnr_suffix,$(wordlist 3,$(words $(1)),$(1))))
pnr_work = $(OUT)/pnr/$(1)$(call pnr_suffix,$(2))
PNR_WORK = $(call pnr_work,$(DESIGN),$(DESIGN_PARAMS))

# One line of the list, as make pnr-entry gets it from make pnr
PNR_ENTRY ?=
PNR_ENTRY_TOP = $(firstword $(PNR_ENTRY))
PNR_ENTRY_PARAMS = $(wordlist 2,$(words $(PNR_ENTRY)),$(PNR_ENTRY))
PNR_ENTRY_LOG = $(call pnr_work,$(PNR_ENTRY_TOP),$(PNR_ENTRY_PARAMS)).log
PNR_DRY_RUN := $(findstring n,$(firstword -$(MAKEFLAGS)))

# The flow is called by another name than $(MAKE), so that make -n prints its command. A dry run of
# the flow would still read syn/config.mk, which writes into the work folder.
FLOW_MAKE = $(MAKE)
.PHONY: pnr-layout pnr-list pnr-entry pnr-table

pnr: $(if $(DESIGN),pnr-layout,pnr-list)

pnr-layout:
	@test -n "$(DESIGN)" || { echo "FAIL: no DESIGN, the layout top to run"; exit 1; }
	@test $$(( $(words $(DESIGN_PARAMS)) % 2 )) = 0 || \
		{ echo "FAIL: DESIGN_PARAMS \"$(DESIGN_PARAMS)\" is not pairs of name and value"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "FAIL: no OpenROAD flow at $(FLOW_HOME)"; exit 1; }
	@echo "pnr: $(DESIGN)$(if $(DESIGN_PARAMS), ($(DESIGN_PARAMS))), work folder $(PNR_WORK)"
	python3 scripts/pnr_stamp.py prepare --work $(PNR_WORK) $(DESIGN) $(DESIGN_PARAMS)
	$(FLOW_MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		WORK_HOME=$(abspath $(PNR_WORK)) DESIGN_NAME=$(DESIGN) \
		VERILOG_TOP_PARAMS="$(DESIGN_PARAMS)" $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES)) $(PNR_STEP)

# Every layout of the list, PNR_JOBS at a time, then the results table
# A layout whose flow fails does not stop the others, and make pnr fails at the end.
pnr-list:
	@test -f $(PNR_LIST) || { echo "FAIL: no layout list $(PNR_LIST)"; exit 1; }
	@test -z "$(DESIGN_PARAMS)" || { echo "FAIL: DESIGN_PARAMS without DESIGN"; exit 1; }
	@mkdir -p $(OUT)/pnr
	@echo "pnr: every layout of $(PNR_LIST), $(PNR_JOBS) at a time, NUM_CORES=$(PNR_CORES) each, logs in $(OUT)/pnr"
	@status=0; \
	sed -e 's/#.*//' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$$//' -e '/^$$/d' $(PNR_LIST) | \
		xargs -r -d '\n' -P $(PNR_JOBS) -I '{}' \
		$(MAKE) --no-print-directory pnr-entry PNR_ENTRY='{}' NUM_CORES=$(PNR_CORES) || status=1; \
	$(if $(PNR_STEP),,$(MAKE) --no-print-directory pnr-table || status=1;) \
	echo "pnr: $(PNR_LIST) took $$(( SECONDS / 60 )) min $$(( SECONDS % 60 )) s"; \
	if [ $$status != 0 ]; then echo "FAIL: pnr, see the FAIL lines above"; exit 1; fi

pnr-entry:
ifneq ($(PNR_DRY_RUN),)
	$(MAKE) --no-print-directory pnr-layout DESIGN=$(PNR_ENTRY_TOP) DESIGN_PARAMS="$(PNR_ENTRY_PARAMS)"
else
	@start=$$SECONDS; \
	echo "pnr: start $(PNR_ENTRY), log $(PNR_ENTRY_LOG)"; \
	$(MAKE) --no-print-directory pnr-layout DESIGN=$(PNR_ENTRY_TOP) DESIGN_PARAMS="$(PNR_ENTRY_PARAMS)" \
		> $(PNR_ENTRY_LOG) 2>&1 && code=0 || code=$$?; \
	time="$$(( (SECONDS - start) / 60 )) min $$(( (SECONDS - start) % 60 )) s"; \
	if [ $$code != 0 ]; then echo "FAIL: pnr $(PNR_ENTRY), flow failed after $$time, log $(PNR_ENTRY_LOG)"; exit 1; fi; \
	echo "pnr: end $(PNR_ENTRY), flow passed after $$time"
endif

pnr-table:
	python3 scripts/pnr_table.py --list $(PNR_LIST) --out $(OUT)

# Gate-level checks of the small build's netlist from make synth BUILD=small
GATE_NETLIST ?= $(OUT)/synth/small/rsc_top.v
GATE_TESTS ?= top_desc_err top_decode_single
GATE_TEST_SECONDS ?= 3600
GATE_OUT = $(OUT)/gate
STDCELL_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
SRAM_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GATE_MACROS = $(shell sed -n 's/^ *\(RM_IHPSG13_[A-Za-z0-9_]*\) .*/\1/p' $(GATE_NETLIST) 2>/dev/null | sort -u)
.PHONY: gate gate-netlist gate-sim gate-reset

gate: gate-sim gate-reset

gate-netlist:
	@test -f $(GATE_NETLIST) || { echo "FAIL: no netlist at $(GATE_NETLIST), run make synth BUILD=small"; exit 1; }
	@mkdir -p $(GATE_OUT)
	@echo "gate: netlist $(GATE_NETLIST), log $(GATE_OUT)/yosys.log"
	GATE_TOP=rsc_top GATE_NETLIST=$(GATE_NETLIST) GATE_OUT=$(GATE_OUT) $(MACRO_VIEWS) \
		yosys -q -l $(GATE_OUT)/yosys.log -c syn/gate.tcl

# Verilator on the netlist with the cell functions inlined and the SRAM models, one top-level test
# The compile is held to GATE_SIM_MEMORY_KB of virtual memory per process and GATE_SIM_JOBS compiler jobs.
GATE_SIM_MEMORY_KB ?= 8388608
GATE_SIM_JOBS ?= 3
gate-sim: gate-netlist
	@echo "gate-sim: Verilator with S=$(S_small), tests $(GATE_TESTS), log $(GATE_OUT)/sim/compile.log"
	@mkdir -p $(GATE_OUT)/sim
	ulimit -v $(GATE_SIM_MEMORY_KB); /usr/bin/time -v -o $(GATE_OUT)/sim/compile.time \
		verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND -DRSC_GATE_LEVEL \
		--build-jobs $(GATE_SIM_JOBS) --verilate-jobs 1 -Mdir $(GATE_OUT)/sim/obj \
		--top-module rsc_tb_top -GS=$(S_small) \
		-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --output-split 5000 --output-split-cfuncs 500 \
		--x-assign unique --x-initial unique \
		rtl/rsc_pkg.sv $(GATE_OUT)/rsc_top_cells_functions.v $(GATE_OUT)/rsc_top.v \
		-f dv/models/models.f -f dv/gate/rsc_gate_tb.f > $(GATE_OUT)/sim/compile.log 2>&1 \
		|| { tail -5 $(GATE_OUT)/sim/compile.log; echo "FAIL: gate-sim compile"; exit 1; }
	@grep -E "Elapsed|Maximum resident" $(GATE_OUT)/sim/compile.time
	@failed=""; \
	for test in $(GATE_TESTS); do \
		# Take the plusargs of a small-build test from its list \
		plusargs=$$(awk -v name=$$test '$$1 == name && $$4 ~ /small/ && $$6 == "-" \
			{ $$1 = $$2 = $$3 = $$4 = $$5 = $$6 = ""; sub(/^ +/, ""); print }' dv/tests/top.list); \
		if [ -z "$$plusargs" ]; then \
			echo "FAIL: gate-sim $$test, no small-build test of that name in dv/tests/top.list"; \
			failed="$$failed $$test"; continue; \
		fi; \
		\
		# Run it in a fresh folder, so a model case writes its vectors for this seed \
		out=$(GATE_OUT)/sim/$$test; \
		rm -rf $$out; mkdir -p $$out; \
		echo "gate-sim: running $$test ($$plusargs), seed $(SEED), log $$out/run.log"; \
		if ! /usr/bin/time -v -o $$out/run.time timeout $(GATE_TEST_SECONDS) $(GATE_OUT)/sim/obj/Vrsc_tb_top \
			+seed=$(SEED) +out=$$out +verilator+rand+reset+2 +verilator+seed+$(SEED) $$plusargs \
			> $$out/run.log 2>&1; then \
			tail -5 $$out/run.log; echo "FAIL: gate-sim $$test"; failed="$$failed $$test"; continue; \
		fi; \
		grep -E "Elapsed|Maximum resident" $$out/run.time; \
		\
		# Fail on an error line or a missing PASS line \
		if grep -E "FAIL|%Error|%Fatal" $$out/run.log || ! grep "^PASS" $$out/run.log; then \
			echo "FAIL: gate-sim $$test"; failed="$$failed $$test"; continue; \
		fi; \
		echo "PASS: gate-sim $$test on $(GATE_NETLIST)"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL: gate-sim,$$failed"; exit 1; fi

# Icarus on the netlist with the PDK cell and SRAM models, every output known after reset
gate-reset: gate-netlist
	@test -d $(STDCELL_VERILOG) || { echo "FAIL: no IHP cell models at $(STDCELL_VERILOG)"; exit 1; }
	@echo "gate-reset: Icarus from X, log $(GATE_OUT)/reset/run.log"
	@mkdir -p $(GATE_OUT)/reset
	iverilog -g2012 -gno-specify -DFUNCTIONAL -o $(GATE_OUT)/reset/tb.vvp -s rsc_gate_reset_tb \
		$(STDCELL_VERILOG)/sg13g2_stdcell.v $(STDCELL_VERILOG)/sg13g2_udp.v \
		$(SRAM_VERILOG)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
		$(if $(filter RM_IHPSG13_2P_%,$(GATE_MACROS)),$(SRAM_VERILOG)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v) \
		$(addprefix $(SRAM_VERILOG)/,$(addsuffix .v,$(GATE_MACROS))) \
		$(GATE_OUT)/rsc_top_cells.v $(GATE_OUT)/rsc_top.v dv/gate/rsc_gate_reset_tb.sv \
		> $(GATE_OUT)/reset/compile.log 2>&1 || { tail -5 $(GATE_OUT)/reset/compile.log; exit 1; }
	vvp -n $(GATE_OUT)/reset/tb.vvp > $(GATE_OUT)/reset/run.log 2>&1
	@cat $(GATE_OUT)/reset/run.log
	@! grep -q "FAIL" $(GATE_OUT)/reset/run.log || { echo "FAIL: gate-reset"; exit 1; }
	@grep -q "^PASS" $(GATE_OUT)/reset/run.log || { echo "FAIL: gate-reset, no PASS line"; exit 1; }

# Formal proofs
include dv/formal/formal.mk

# Mutation testing
mutants:
	python3 dv/mutants/run_mutants.py --out $(OUT)/mutants

mutants-ci: mutants

# Continuous integration
# Every step starts at once and writes its own log. The large build's tests are the longest chain
# of the run, so they take a slot per core and the small build's take half as many. Lint, elab,
# formal and the mutants run at a lower priority and take the cores that the tests leave idle.
# Coverage reads the tests' data, so it starts when both test runs have ended.
CI_PARALLEL_LARGE ?= $(shell nproc)
CI_PARALLEL ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))
CI_NICE ?= 10
CI_STEPS := lint elab formal mutants-ci

ci:
	@mkdir -p $(OUT); \
	rm -f $(OUT)/ci-*.rc; \
	echo "=== make test on both builds with coverage, $(CI_STEPS) side by side, logs in $(OUT)/ci-*.log"; \
	run_step() { \
		step=$$1; shift; start=$$SECONDS; \
		"$$@" > $(OUT)/ci-$$step.log 2>&1 && code=0 || code=$$?; \
		echo $$code > $(OUT)/ci-$$step.rc; \
		echo "ci: $$step ended after $$((SECONDS - start)) s with exit code $$code"; \
	}; \
	run_step test-large $(MAKE) --no-print-directory test BUILD=large PARALLEL=$(CI_PARALLEL_LARGE) COVERAGE=1 & \
	large=$$!; \
	run_step test-small $(MAKE) --no-print-directory test BUILD=small PARALLEL=$(CI_PARALLEL) COVERAGE=1 & \
	small=$$!; \
	for step in $(CI_STEPS); do \
		run_step $$step nice -n $(CI_NICE) $(MAKE) --no-print-directory $$step & \
	done; \
	wait $$large || true; \
	wait $$small || true; \
	run_step coverage $(MAKE) --no-print-directory coverage; \
	wait; \
	failed=""; \
	for step in lint test-large test-small coverage elab formal mutants-ci; do \
		case $$step in \
			test-*) echo "--- test BUILD=$${step#test-}"; sed -n '/^test  *result/,$$p' $(OUT)/ci-$$step.log;; \
			*) echo "=== make $$step"; cat $(OUT)/ci-$$step.log;; \
		esac; \
		[ "$$(cat $(OUT)/ci-$$step.rc 2> /dev/null)" = 0 ] || failed="$$failed [$$step]"; \
	done; \
	echo "ci: $$SECONDS s in all"; \
	if [ -n "$$failed" ]; then echo "ci: FAIL$$failed"; exit 1; fi; \
	echo "ci: PASS"

clean:
	rm -rf $(OUT)
