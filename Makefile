# Lindsborg-LBIST build, lint and test targets

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD    := build
VENV     := $(BUILD)/venv
PYTHON   := $(VENV)/bin/python
HOST_PY  ?= python3
GALOIS   := galois==0.4.12

# Shipped builds, each with its top module, rtl/<build>.f and syn/<build>.mk
BUILDS   := lb_field lb_mfg lb_mbist_top lb_lockstep_top

RTL_SV   := $(sort $(wildcard rtl/*.sv))

VERILATOR_LINT := verilator --lint-only -Wall
SLANG_LINT     := slang -Werror --quiet

export PIP_CACHE_DIR := $(abspath $(BUILD)/pip-cache)
export CCACHE_DIR    ?= $(abspath $(BUILD)/ccache)

.PHONY: all lint elab test formal const venv mutants mutants-draw format-check clean synth golden \
	print-builds $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# Python with galois for the constant generator and its check
venv: $(VENV)/.installed

$(VENV)/.installed:
	$(HOST_PY) -m venv $(VENV)
	$(PYTHON) -m pip install --quiet --disable-pip-version-check $(GALOIS)
	touch $@

# Lint every shipped build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%: filelist-check
	@mkdir -p $(BUILD)/lint
	@echo "lint $*: verilator"
	$(VERILATOR_LINT) --top-module $* rtl/lb_lint.vlt -f rtl/$*.f \
	  > $(BUILD)/lint/$*.verilator.log 2>&1 || { cat $(BUILD)/lint/$*.verilator.log; exit 1; }
	@echo "lint $*: slang"
	$(SLANG_LINT) --top $* -f rtl/$*.f \
	  > $(BUILD)/lint/$*.slang.log 2>&1 || { cat $(BUILD)/lint/$*.slang.log; exit 1; }
	@echo "lint $*: clean"

# Every RTL file must be in a file list, so that lint and elab see it
.PHONY: filelist-check
filelist-check:
	@missing=0; \
	for file in $(RTL_SV); do \
	  grep -qxF "$$file" rtl/*.f || { echo "$$file is in no rtl/*.f"; missing=1; }; \
	done; \
	exit $$missing

# Yosys reads each whole build and the checker reads its log. The logic BIST
# builds have exactly one latch, that of the datapath clock gate, and the
# memory BIST and the lockstep comparator have none. The memory BIST's SRAM
# macros are read as black boxes, and the inputs of its collars' synchronizers
# and ready flops are checked by a script of their own.
ELAB_LATCHES_lb_field        := 1
ELAB_LATCHES_lb_mfg          := 1
ELAB_LATCHES_lb_mbist_top    := 0
ELAB_LATCHES_lb_lockstep_top := 0
ELAB_EXTRA_lb_mbist_top      := syn/lb_mbist_macros.sv
ELAB_CHECK_lb_mbist_top      := syn/mbist_sync_inputs.ys

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log \
	  -p "read_slang -D SYNTHESIS --top $* -f rtl/$*.f $(ELAB_EXTRA_$*); hierarchy -check -top $*; \
	  script syn/elab.ys" > /dev/null
	$(HOST_PY) scripts/check_elab.py $(BUILD)/elab/$*.log $* $(ELAB_LATCHES_$*)
	@if [[ -n "$(ELAB_CHECK_$*)" ]]; then \
	  yosys -q -l $(BUILD)/elab/$*.check.log \
	    -p "read_slang -D SYNTHESIS --top $* -f rtl/$*.f $(ELAB_EXTRA_$*); hierarchy -check -top $*; \
	    script $(ELAB_CHECK_$*)" > /dev/null 2>&1 \
	    || { grep -A8 '^ERROR' $(BUILD)/elab/$*.check.log; echo "FAIL $* $(ELAB_CHECK_$*)"; exit 1; }; \
	  echo "ok   $* passes $(ELAB_CHECK_$*)"; \
	fi

# OpenROAD flow on ASAP7, one config and one SDC per build under syn/. make
# synth maps and times each build before placement, make pnr lays each one out
# whole in its own work area and checks the routed reports.
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(shell nproc)
SYNTH_DIR := $(abspath $(BUILD)/synth)
PNR_DIR   := $(abspath $(BUILD)/pnr)
flow_make = $(MAKE) --no-print-directory -C $(2) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/$(1).mk) WORK_HOME=$(2)

.PHONY: pnr $(addprefix synth-,$(BUILDS)) $(addprefix pnr-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	@mkdir -p $(SYNTH_DIR)/$*
	$(call flow_make,$*,$(SYNTH_DIR)/$*) NUM_CORES=2 synth
	$(call flow_make,$*,$(SYNTH_DIR)/$*) NUM_CORES=2 run \
	  RUN_SCRIPT=$(abspath syn/report.tcl) RUN_LOG_NAME_STEM=report

pnr: $(addprefix pnr-,$(BUILDS))

$(addprefix pnr-,$(BUILDS)): pnr-%:
	@mkdir -p $(PNR_DIR)/$*
	$(call flow_make,$*,$(PNR_DIR)/$*) NUM_CORES=$(NUM_CORES) finish
	$(call flow_make,$*,$(PNR_DIR)/$*) NUM_CORES=$(NUM_CORES) run \
	  RUN_SCRIPT=$(abspath syn/pnr_report.tcl) RUN_LOG_NAME_STEM=pnr_report

# Gate-level tests of the synthesized lb_field, lb_mfg, lb_mbist_top and lb_lockstep_top, outside
# make test (after make synth)
GLS_NETLIST          ?= $(BUILD)/synth/lb_field/results/asap7/lb_field/base/1_2_yosys.v
GLS_ARGS             ?=
GLS_MBIST_NETLIST    ?= $(BUILD)/synth/lb_mbist_top/results/asap7/lb_mbist_top/base/1_2_yosys.v
GLS_LOCKSTEP_NETLIST ?= $(BUILD)/synth/lb_lockstep_top/results/asap7/lb_lockstep_top/base/1_2_yosys.v
GLS_MFG_NETLIST      ?= $(BUILD)/synth/lb_mfg/results/asap7/lb_mfg/base/1_2_yosys.v

.PHONY: gls gls-field gls-mfg gls-mbist gls-lockstep
gls: gls-field gls-mfg gls-mbist gls-lockstep

gls-field:
	FLOW_HOME=$(FLOW_HOME) bash dv/gls/run.sh $(GLS_NETLIST) $(GLS_ARGS)

gls-mfg:
	FLOW_HOME=$(FLOW_HOME) bash dv/gls/run_mfg.sh $(GLS_MFG_NETLIST)

gls-mbist:
	FLOW_HOME=$(FLOW_HOME) bash dv/gls/run_mbist.sh $(GLS_MBIST_NETLIST)

gls-lockstep:
	FLOW_HOME=$(FLOW_HOME) bash dv/gls/run_lockstep.sh $(GLS_LOCKSTEP_NETLIST)

test: venv
	$(HOST_PY) scripts/run_tests.py $(TESTS)

# Line and branch coverage of rtl/ and the cover points, merged from the data that every
# test of the last make test left in its build folder
.PHONY: coverage
coverage:
	$(HOST_PY) scripts/rtl_coverage.py

# SymbiYosys proofs of dv/formal, PROOFS selects some by name
formal:
	bash dv/formal/run.sh $(PROOFS)

# POST golden signatures from the reference model, written only by a clean run
golden:
	dv/tb/run.sh post_default +write_golden=dv/tests/cases/post_golden.svh

const: venv
	$(PYTHON) scripts/gen_const.py

mutants:
	$(HOST_PY) scripts/mutants.py run

mutants-draw:
	$(HOST_PY) scripts/mutants.py draw

# Gate netlist of the testbench CUT, and the checks that simulate it in kyupy
NETLIST_DIR := $(BUILD)/netlist
NETLIST     := $(NETLIST_DIR)/lb_tb_cut.v
CUT_SV      := $(sort $(wildcard dv/cut/*.sv))

.PHONY: netlist netlist-check xreach

netlist: $(NETLIST_DIR)/lb_tb_cut.pkl

$(NETLIST): dv/netlist/lb_tb_cut_synth.ys dv/cut/lb_tb_cut.f $(CUT_SV) rtl/lb_pkg.sv
	@mkdir -p $(NETLIST_DIR)
	yosys -q -l $(NETLIST_DIR)/lb_tb_cut.log -p "script dv/netlist/lb_tb_cut_synth.ys; \
	  tee -q -o $(NETLIST_DIR)/lb_tb_cut.stat stat; write_verilog -noattr -noexpr $@.tmp" > /dev/null
	mv $@.tmp $@
	@awk '/\$$_DFF/ {flops += $$1; next} /\$$_/ {gates += $$1} \
	  END {print "yosys: " flops " flops, " gates " gates"}' $(NETLIST_DIR)/lb_tb_cut.stat

$(NETLIST_DIR)/lb_tb_cut.pkl: $(NETLIST) dv/netlist/cut_sim.py
	rm -f $@
	$(PYTHON) dv/netlist/cut_sim.py $(NETLIST)

# The full POST program (4,096 patterns) and the mixed run, each against the netlist
netlist-check: netlist
	PYTHON=$(PYTHON) bash dv/netlist/run.sh default
	PYTHON=$(PYTHON) bash dv/netlist/run.sh mixed

xreach: netlist
	$(PYTHON) dv/netlist/xreach.py

# CUT scan stitching, POST weight sets and schedule chosen on the CUT netlist, committed
# as the plan package of the CUT and a case file
.PHONY: weights
weights: netlist
	$(PYTHON) dv/program/select_weights.py

# Stuck-at and transition fault grading of the CUT netlist on logged patterns, outside make
# test: a fixed fault sample (faults) or the full collapsed lists over JOBS processes
FAULT_PKGS := kyupy==0.0.5 numba==0.68.1 python-sat==1.9.dev24
JOBS       ?= $(shell nproc)

.PHONY: faults faults-full

$(VENV)/.faults: $(VENV)/.installed
	$(PYTHON) -m pip install --quiet --disable-pip-version-check $(FAULT_PKGS)
	touch $@

faults: $(VENV)/.faults netlist
	PYTHON=$(PYTHON) bash dv/fault/run.sh weighted
	PYTHON=$(PYTHON) bash dv/fault/run.sh uniform
	PYTHON=$(PYTHON) bash dv/fault/run.sh hold

faults-full: $(VENV)/.faults netlist
	JOBS=$(JOBS) PYTHON=$(PYTHON) bash dv/fault/run.sh full

# CUT flop toggles per shift edge with holding off and on, outside make test
.PHONY: toggles
toggles:
	bash dv/toggle/run.sh

format-check:
	@status=0; \
	for file in $(RTL_SV); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "$$file is not formatted"; status=1; }; \
	done; \
	exit $$status

print-builds:
	@echo $(BUILDS)

clean:
	rm -rf $(BUILD)
