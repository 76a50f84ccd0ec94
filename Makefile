# Bandsaw-TLB build

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD_DIR ?= build
BUILD := $(abspath $(BUILD_DIR))
export BSW_BUILD_DIR := $(BUILD)
export BSW_JOBS ?= 2

PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

INCLUDE := rtl/include
BUILDS := full formal
FILELIST_full := rtl/bsw_full.f
FILELIST_formal := rtl/bsw_formal.f
FILELIST_sva := rtl/bsw_sva.f
TOP_full := bsw_top
TOP_formal := bsw_top_formal

# Lint waivers
# UNUSEDPARAM: every module includes the whole shared definitions file, so
# most of its localparams are unused in any one module.
VERILATOR_LINT := --lint-only -Wall -Wno-UNUSEDPARAM
# Use before declaration: Verilog-2005 allows localparams only inside a module,
# so the definitions file is included in the body, after the ANSI port list
# whose widths it supplies. Every other simulator and synthesis tool accepts it.
SLANG_FLAGS := --allow-use-before-declare

# Wall-clock limit of one mutant's build and test, in seconds
MUTANT_TIMEOUT ?= 1200

.PHONY: all lint lint-sva test coverage elab model mutants synth pnr clean \
	$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint test elab

# Lint every shipped build with Verilator and slang, then the bound checkers
lint: $(addprefix lint-,$(BUILDS)) lint-sva

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator -Wall on $(FILELIST_$*)"
	$(VERILATOR) $(VERILATOR_LINT) -I$(INCLUDE) -f $(FILELIST_$*) --top-module $(TOP_$*)
	@echo "lint: slang on $(FILELIST_$*)"
	$(SLANG) $(SLANG_FLAGS) -Werror -I $(INCLUDE) -f $(FILELIST_$*) --top $(TOP_$*)
	@echo "lint: $* build clean"

# The checkers are linted in the formal build, which binds every one of them
# and takes a tenth of the full build's time. Two waivers hold for the checkers
# only, and the RTL alone is linted above without them. UNUSEDSIGNAL: each
# checker takes whole ports of its unit and checks a few of their bits.
# SYNCASYNCNET: checkers sample rst_n in clocked blocks to track reset, while
# the RTL uses it only as an asynchronous reset.
lint-sva:
	@echo "lint: verilator -Wall on $(FILELIST_formal) with $(FILELIST_sva)"
	$(VERILATOR) $(VERILATOR_LINT) -Wno-UNUSEDSIGNAL -Wno-SYNCASYNCNET --assert --timing -I$(INCLUDE) \
		-f $(FILELIST_formal) -f $(FILELIST_sva) --top-module $(TOP_formal)
	@echo "lint: slang on $(FILELIST_full) with $(FILELIST_sva)"
	$(SLANG) $(SLANG_FLAGS) -Werror -I $(INCLUDE) -f $(FILELIST_full) -f $(FILELIST_sva) --top $(TOP_full)
	@echo "lint: checkers clean"

# Run the unit and top-level tests on BSW_JOBS pytest workers. Each model is
# built once with coverage on, and every run leaves its coverage in its own
# folder for make coverage. --maxschedchunk 2 hands each worker one test
# besides the one it runs, so a simulation never queues behind another.
test:
	@mkdir -p $(BUILD)
	rm -rf $(BUILD)/coverage
	$(PYTHON) -m pytest -n $(BSW_JOBS) --dist load --maxschedchunk 2 dv

# Run the random tests over many seeds (outside CI). Each file runs once per
# seed, BSW_JOBS at a time, and the outcome of every run is appended to
# $(BUILD)/sweep/results.tsv. Runs already in that table are skipped, so a
# stopped sweep can be started again. SWEEP_FILES names top-level files
# without test_top_ (run on the reduced build), unit files by their path under
# dv/ without .py (unit/l1/test_l1), or unit for every unit file. SWEEP_STATES
# names the initial states, own for the state of each run's seed or a list of
# seeds, and defaults to BSW_VERILATOR_SEED or own.
SWEEP_SEEDS ?= 2-21
SWEEP_FILES ?= traffic fences spaces modes ad corners
SWEEP_STATES ?= $(or $(BSW_VERILATOR_SEED),own)
.PHONY: sweep
sweep:
	$(PYTHON) dv/sweep.py --seeds "$(SWEEP_SEEDS)" --states "$(SWEEP_STATES)" --files "$(SWEEP_FILES)" \
		--jobs $(BSW_JOBS)

# Merge the coverage of the last make test and check it against the goal
coverage:
	$(PYTHON) dv/coverage/report.py --build $(BUILD) --exclusions dv/coverage/exclusions.txt

# Elaborate every shipped build in Yosys. check -assert fails on a
# combinational loop, an undriven used net or conflicting drivers, -nolatches
# on any latch and -noinit on any initial value. The bound checkers in rtl/sva
# are left out, because they are not part of the design and Yosys does not
# read concurrent SVA.
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	grep -v '^[[:space:]]*rtl/sva/' $(FILELIST_$*) > $(BUILD)/elab/$*.f
	@echo "elab: yosys on $(FILELIST_$*) without rtl/sva"
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang $(SLANG_FLAGS) -I $(INCLUDE) -f $(BUILD)/elab/$*.f --top $(TOP_$*); hierarchy -check -top $(TOP_$*); proc; flatten; check -assert -nolatches -noinit"
	@echo "elab: $* build clean (log in $(BUILD)/elab/$*.log)"

# Model-check the protocol in Murphi (outside CI)
-include model/model.mk

ifeq ($(wildcard model/model.mk),)
model:
	@echo "model: model/model.mk is missing" >&2
	@exit 1
endif

# Run every row of the mutant table and record the outcomes. The rows of one
# test folder share a tree and a build folder, and BSW_JOBS such groups and
# eqy proofs run at a time. MUTANT_IDS runs only the listed rows.
MUTANT_IDS ?=
mutants:
	$(PYTHON) dv/mutants/runner.py --table dv/mutants/table.tsv --results dv/mutants/results.tsv \
		--work $(BUILD)/mutants --jobs $(BSW_JOBS) --timeout $(MUTANT_TIMEOUT) --ids "$(MUTANT_IDS)"

# Prove the formal properties with SymbiYosys. A failed, undecided or timed-out proof fails.
FORMAL_TIMEOUT ?= 240

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	formal/run_formal.sh $(BUILD)/formal $(FORMAL_TIMEOUT)

# Synthesis and layout in the OpenROAD flow (outside CI)
SYN_TOP ?= bsw_top
SYN_PARAMS ?=
SYN_WORK := $(BUILD)/syn/$(SYN_TOP)
SYN_MAKE = $(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk BSW_ROOT=$(CURDIR) \
	SYN_TOP=$(SYN_TOP) SYN_PARAMS="$(SYN_PARAMS)"

synth pnr: syn-check

.PHONY: syn-check
syn-check:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYN_WORK)

synth:
	$(SYN_MAKE) synth

pnr:
	$(SYN_MAKE)

# Print the layout figures of each unit in PNR_DIRS, failing on a missing or unreadable report
PNR_UNITS ?= bsw_regs bsw_mem bsw_shoot bsw_pwc bsw_mshr bsw_walk bsw_l1 bsw_net bsw_l2
PNR_DIRS ?= $(addprefix $(BUILD)/syn/,$(PNR_UNITS))

.PHONY: pnr-report
pnr-report:
	$(PYTHON) scripts/pnr_report.py $(PNR_DIRS)

# Time the synthesized netlist with OpenSTA. STA_CORNER is SS for setup or FF for hold.
STA_CORNER ?= SS
STA_UNITS ?=
STA_MACROS ?= fakeram7_64x256
STA_NETLIST = $(SYN_WORK)/results/asap7/bandsaw_$(SYN_TOP)/base/1_2_yosys.v

.PHONY: sta
sta: syn-check
	@test -f $(STA_NETLIST) || { echo "sta: no netlist, run make synth first: $(STA_NETLIST)" >&2; exit 1; }
	PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 STA_CORNER=$(STA_CORNER) \
		STA_NETLIST=$(STA_NETLIST) STA_TOP=$(SYN_TOP) STA_SDC=syn/constraint.sdc STA_UNITS=$(STA_UNITS) \
		SYN_MACROS="$(STA_MACROS)" sta -exit syn/sta.tcl

# Full-size top from unit netlists (outside CI). syn/hier.tcl lists one unit
# run for each distinct parameter set of an instance, each unit is synthesized
# by make synth in its own folder, and the script then joins bsw_top, with the
# units as instances, to the unit netlists. HIER_SHARED="L1_INDEX HART_INDEX"
# builds a netlist for timing only, in which every L1 of one size is the L1 of
# hart 0, so two L1 runs stand for sixteen.
HIER_SHARED ?=
HIER_WORK := $(BUILD)/hier
HIER_NETLIST := $(HIER_WORK)/bsw_top.v
HIER_ENV = BSW_ROOT=$(CURDIR) HIER_WORK=$(HIER_WORK) HIER_SHARED="$(HIER_SHARED)"

.PHONY: synth-top sta-top
synth-top: syn-check
	@mkdir -p $(HIER_WORK)
	$(HIER_ENV) HIER_STEP=plan $(YOSYS) -q -c syn/hier.tcl
	while read -r name module params; do \
		echo "synth-top: $$name is $$module $$params"; \
		$(MAKE) --no-print-directory synth BUILD_DIR=$(HIER_WORK)/$$name SYN_TOP=$$module \
			SYN_PARAMS="$$params" < /dev/null || exit 1; \
	done < $(HIER_WORK)/units.txt
	$(HIER_ENV) HIER_STEP=stitch $(YOSYS) -q -c syn/hier.tcl

# Time the full-size top at STA_CORNER: each unit netlist alone against the
# port budgets, then the joined netlist flat, with the worst path through each
# boundary between units. The flat run takes about 9.4 GB.
STA_CHECK = $(if $(filter FF,$(STA_CORNER)),min,max)
PLATFORM_ENV = PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 STA_CORNER=$(STA_CORNER) STA_SDC=syn/constraint.sdc \
	SYN_MACROS="$(STA_MACROS)"

sta-top: syn-check
	@test -f $(HIER_NETLIST) || { echo "sta-top: no netlist, run make synth-top first" >&2; exit 1; }
	while read -r name module params; do \
		echo "sta-top: $$name ($$module $$params), corner $(STA_CORNER)"; \
		$(PLATFORM_ENV) STA_TOP=$$module \
			STA_NETLIST=$(HIER_WORK)/$$name/syn/$$module/results/asap7/bandsaw_$$module/base/1_2_yosys.v \
			sta -exit syn/sta.tcl < /dev/null > $(HIER_WORK)/$$name/sta_$(STA_CORNER).log || exit 1; \
		grep -m 1 "^sta: $(STA_CHECK) " $(HIER_WORK)/$$name/sta_$(STA_CORNER).log || exit 1; \
	done < $(HIER_WORK)/units.txt
	$(PLATFORM_ENV) STA_NETLIST=$(HIER_NETLIST) STA_TOP=bsw_top STA_UNITS=1 sta -exit syn/sta.tcl

# Gate-level checks of the reduced top of the tests (outside CI): reset from X
# and one top-level case against the reference model, both in Icarus
GATE_WORK := $(BUILD)/reduced
GATE_PARAMS = $(shell $(PYTHON) dv/gate/run_gate.py --size-params)
GATE_NETLIST := $(GATE_WORK)/syn/bsw_top/results/asap7/bandsaw_bsw_top/base/1_2_yosys.v

.PHONY: gate
gate: syn-check
	command -v iverilog > /dev/null || { apt-get update && apt-get install -y iverilog; }
	$(MAKE) --no-print-directory synth BUILD_DIR=$(GATE_WORK) SYN_TOP=bsw_top SYN_PARAMS="$(GATE_PARAMS)"
	$(PYTHON) dv/gate/run_gate.py --netlist $(GATE_NETLIST) --work $(GATE_WORK)/sim \
		--cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell

clean:
	rm -rf $(BUILD)
