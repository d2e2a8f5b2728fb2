SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

PYTHON ?= /usr/bin/python3
VENV := .venv
TOP := mbst_top
FILELIST := rtl/mbst.f
TESTS ?=
TEST_JOBS ?= $(shell nproc)

# reduced build, with the on-line mode, repair logic and oscillator unit left out
REDUCED := ONLINE_EN=0 REPAIR_EN=0 OSC_EN=0
# narrower build, with 10-bit memory addresses
NARROW := MEM_ADDR_WIDTH=10

VERILATOR_LINT := verilator --lint-only -Wall --quiet --top-module $(TOP) rtl/lint/verilator.vlt -f $(FILELIST)
SLANG_LINT := slang -q -Werror --top $(TOP) -f rtl/lint/slang.f -f $(FILELIST)
YOSYS_READ := read_slang --top $(TOP) -f $(FILELIST)

# The console shows only the last error, so the log tail is printed on failure.
yosys_elab = TMPDIR=/tmp yosys -q -l build/elab_$(1).log -p '$(YOSYS_READ) $(2); script syn/elab.ys' \
	|| { tail -n 30 build/elab_$(1).log; exit 1; }

need = $(if $(shell command -v $(1)),,$(error $(1) is not on PATH))

.PHONY: all setup lint elab test test-slow coverage clean

all: lint elab test

setup:
	$(call need,$(PYTHON))
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --disable-pip-version-check -r dv/requirements.txt

lint:
	$(call need,verilator)
	$(call need,slang)
	$(VERILATOR_LINT)
	$(VERILATOR_LINT) $(addprefix -G,$(REDUCED))
	$(VERILATOR_LINT) $(addprefix -G,$(NARROW))
	$(SLANG_LINT)
	$(SLANG_LINT) $(addprefix -G ,$(REDUCED))
	$(SLANG_LINT) $(addprefix -G ,$(NARROW))
	gcc -std=c99 -Wall -Wextra -Werror -pedantic -fsyntax-only -x c sw/mbst_regs.h

elab:
	$(call need,yosys)
	mkdir -p build
	$(call yosys_elab,default,)
	$(call yosys_elab,reduced,$(addprefix -G ,$(REDUCED)))

test:
	$(call need,verilator)
	@test -x $(VENV)/bin/pytest || { echo "error: $(VENV) is not set up, run make setup" >&2; exit 1; }
	$(VENV)/bin/pytest -n $(TEST_JOBS) --maxschedchunk=1 --durations=40 dv $(if $(TESTS),-k '$(TESTS)')

# line, branch and cover-point coverage of the last make test, merged
coverage:
	$(call need,verilator_coverage)
	@test -x $(VENV)/bin/python || { echo "error: $(VENV) is not set up, run make setup" >&2; exit 1; }
	$(VENV)/bin/python scripts/merge_coverage.py

# one-line RTL faults from dv/mutants/mutants.csv, of the units in MUTANT_UNITS (all if empty),
# MUTANT_JOBS rows at a time (half the cores if empty)
MUTANT_UNITS ?=
MUTANT_JOBS ?=

.PHONY: mutants

mutants:
	$(call need,verilator)
	$(call need,rsync)
	@test -x $(VENV)/bin/python || { echo "error: $(VENV) is not set up, run make setup" >&2; exit 1; }
	MBST_COVERAGE=0 $(VENV)/bin/python scripts/mutants.py run $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) \
		$(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

# SymbiYosys proofs and the Verilator runs of the same properties
.PHONY: formal
formal:
	$(call need,sby)
	$(call need,verilator)
	formal/run.sh

# eqy proofs of the mutant rows marked equivalent, each on a copy with its row applied
.PHONY: eqy
eqy:
	$(call need,eqy)
	$(call need,sby)
	formal/eqy/run.sh

# the long top-level tests (the fallback March C- of 16 groups and the second-review cases)
test-slow:
	@test -x $(VENV)/bin/pytest || { echo "error: $(VENV) is not set up, run make setup" >&2; exit 1; }
	$(VENV)/bin/pytest -n $(TEST_JOBS) --slow dv/tests -m slow

clean:
	rm -rf build
	find dv -name __pycache__ -prune -exec rm -rf {} +

# synthesis, layout and scan fault coverage
# These need OpenROAD-flow-scripts in FLOW_HOME (ASAP7 platform) and run
# outside the per-landing CI.
ASAP7 = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB = $(ASAP7)/lib/NLDM
UNITS := regs boot sched fault part clk prpg resp dump march bira osc jtag
MACROS := fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram_256x64 fakeram_256x128 \
	fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
corner_libs = $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_$(1)_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_$(1)_nldm_220122.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_OA_RVT_$(1)_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_$(1)_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_$(1)_nldm_220123.lib
MACRO_LIBS = $(foreach macro,$(MACROS),$(ASAP7_LIB)/$(macro).lib)
SYN_BUILD := build/syn
SYN_JOBS ?= $(shell nproc)
RTL := $(shell find rtl -name '*.sv' -o -name '*.f')
# make pnr lays out every unit, largest first. Layouts run side by side only
# where memory allows, one per 17 GiB (the router of the largest units peaks
# at about 16.5 GB) and at most one per two cores, each with an equal share of
# the cores.
PNR_UNITS ?= march bira resp prpg sched dump boot part regs osc clk fault jtag
PNR_BUILD := $(SYN_BUILD)/pnr
PNR_JOBS ?= $(shell awk -v cores=$$(nproc) '/^MemTotal/ {jobs = int($$2 / 17825792); \
	if (jobs > int(cores / 2)) jobs = int(cores / 2); print (jobs < 1 ? 1 : jobs)}' /proc/meminfo)
PNR_CORES ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 0 ? $$(nproc) / $(PNR_JOBS) : 1 )))

need_flow = $(if $(wildcard $(ASAP7)/config.mk),,$(error FLOW_HOME does not point to OpenROAD-flow-scripts with the asap7 platform))

SYN_ENV = SYN_OUT=$(SYN_BUILD) SYN_LIBS="$(call corner_libs,SS)" SYN_MACRO_LIBS="$(MACRO_LIBS)" \
	SYN_DONT_USE='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*' SYN_DRIVER_CELL=BUFx2_ASAP7_75t_R SYN_LOAD=3.898 \
	SYN_PERIOD=2500 SYN_TIEHI='TIEHIx1_ASAP7_75t_R H' SYN_TIELO='TIELOx1_ASAP7_75t_R L'

.PHONY: synth pnr fault-coverage seeds gate

# The units are mapped in parallel, one Yosys run each, then joined into one
# netlist of mbst_top for timing.
synth:
	$(call need,yosys)
	$(call need,sta)
	$(call need_flow)
	mkdir -p $(SYN_BUILD)
	start=$$(date +%s); \
	$(MAKE) --no-print-directory -j $(SYN_JOBS) $(foreach unit,$(UNITS) top,$(SYN_BUILD)/$(unit).v); \
	echo "synthesis took $$(( $$(date +%s) - start )) s"
	cat $(foreach unit,$(UNITS) top,$(SYN_BUILD)/$(unit).v) > $(SYN_BUILD)/mbst_top.v
	@echo "unit         cells    flops     area_um2"
	@cat $(foreach unit,$(UNITS),$(SYN_BUILD)/$(unit).summary) | tee $(SYN_BUILD)/summary.txt
	@awk '{cells += $$2; flops += $$3; area += $$4} END {printf "%-8s %9d %8d %12.1f\n", "total", cells, flops, area}' \
		$(SYN_BUILD)/summary.txt
	STA_OUT=$(SYN_BUILD) STA_NETLIST=$(SYN_BUILD)/mbst_top.v STA_LIBS="$(call corner_libs,SS) $(MACRO_LIBS)" \
		sta -no_init -exit syn/sta.tcl 2>&1 | grep -v 'Warning 1212' | tee $(SYN_BUILD)/sta.log

# One unit mapped as in make synth and timed on its own, with its ports
# constrained like top-level ports, for example make synth-bira.
SYN_PATHS ?= 3

.PRECIOUS: $(SYN_BUILD)/%.v

synth-%: $(SYN_BUILD)/%.v
	$(call need,sta)
	STA_OUT=$(SYN_BUILD) STA_UNIT=$* STA_NETLIST=$< STA_PATHS=$(SYN_PATHS) \
		STA_LIBS="$(call corner_libs,SS) $(MACRO_LIBS)" \
		sta -no_init -exit syn/sta_unit.tcl 2>&1 | grep -v 'Warning 1212' | tee $(SYN_BUILD)/$*_sta.log

$(SYN_BUILD)/%.v: $(RTL) syn/synth.tcl
	$(call need,yosys)
	$(call need_flow)
	mkdir -p $(SYN_BUILD)
	$(SYN_ENV) SYN_UNIT=$* TMPDIR=/tmp nice yosys -q -l $(SYN_BUILD)/$*.log -c syn/synth.tcl \
		|| { tail -n 30 $(SYN_BUILD)/$*.log; exit 1; }

# layout check of unit $(1) with the check script $(2)
pnr_check = PNR_RESULTS=$(PNR_BUILD)/$(1)/results/asap7/mbst_$(1)/base PNR_REPORTS=$(PNR_BUILD)/$(1)/reports/asap7/mbst_$(1)/base \
	PNR_WC_LIBS="$(call corner_libs,SS) $(MACRO_LIBS)" PNR_BC_LIBS="$(call corner_libs,FF) $(MACRO_LIBS)" \
	openroad -exit -no_init $(2) 2>&1 | grep -v 'STA-1212' | tee $(PNR_BUILD)/$(1)/check.log

# Each unit is laid out on its own from a snapshot of rtl/ and syn/, so edits
# made while a layout runs do not reach it.
# Every unit is laid out even when another fails, and the table at the end
# gives each unit's result; the target fails if any unit failed or has no
# result.
pnr:
	$(call need,yosys)
	$(call need,openroad)
	$(call need_flow)
	@for unit in $(filter-out $(UNITS),$(PNR_UNITS)); do echo "error: $$unit is not a unit" >&2; exit 1; done
	@echo "laying out $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time with $(PNR_CORES) cores each"
	mkdir -p $(PNR_BUILD)
	status=0; start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	echo "layout took $$(( $$(date +%s) - start )) s"; \
	for unit in $(PNR_UNITS); do \
		log=$(PNR_BUILD)/$$unit/check.log; \
		if [ ! -f $$log ]; then echo "mbst_$$unit: failed, no check (see $(PNR_BUILD)/$$unit/flow.log)"; continue; fi; \
		if grep -q '^result: pass$$' $$log; then result=pass; \
		else result=$$(grep -h -m 1 '^error:' $$log || echo "failed, the check did not complete (see $$log)"); fi; \
		echo "mbst_$$unit: $$result"; \
		{ grep -h -e ' corner: worst setup slack' -e '^nets:' $$log || true; } | sed 's/^/    /'; \
	done | tee $(PNR_BUILD)/summary.txt; \
	if grep '^mbst_' $(PNR_BUILD)/summary.txt | grep -qv ': pass$$'; then status=1; fi; \
	exit $$status

pnr-%:
	$(call need,yosys)
	$(call need,openroad)
	$(call need_flow)
	rm -rf $(PNR_BUILD)/$*
	mkdir -p $(PNR_BUILD)/$*/src
	cp -r rtl syn $(PNR_BUILD)/$*/src
	TMPDIR=/tmp nice $(MAKE) -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath $(PNR_BUILD)/$*/src/syn/config.mk) \
		MBST_SRC=$(abspath $(PNR_BUILD)/$*/src) UNIT=$* WORK_HOME=$(abspath $(PNR_BUILD)/$*) \
		NUM_CORES=$(PNR_CORES) > $(PNR_BUILD)/$*/flow.log 2>&1 \
		|| { tail -n 30 $(PNR_BUILD)/$*/flow.log; exit 1; }
	$(call pnr_check,$*,$(PNR_BUILD)/$*/src/syn/pnr_check.tcl)

# checks a finished layout again with the present pnr_check.tcl
pnr-check-%:
	$(call need,openroad)
	$(call need_flow)
	@test -f $(PNR_BUILD)/$*/results/asap7/mbst_$*/base/6_final.odb || { echo "error: $(PNR_BUILD)/$* holds no finished layout" >&2; exit 1; }
	$(call pnr_check,$*,syn/pnr_check.tcl)

# gate-level simulation of the netlist from make synth, in Icarus with the
# platform's cell models
gate:
	$(call need,iverilog)
	$(call need_flow)
	@test -x $(VENV)/bin/python || { echo "error: $(VENV) is not set up, run make setup" >&2; exit 1; }
	@test -f $(SYN_BUILD)/mbst_top.v || { echo "error: $(SYN_BUILD)/mbst_top.v is missing, run make synth" >&2; exit 1; }
	nice $(VENV)/bin/python dv/gate/run.py --netlist $(SYN_BUILD)/mbst_top.v

FAULT_UNITS ?=
FAULT_JOBS ?= $(shell nproc)
SEED_UNITS ?=
SEED_MINUTES ?= 30

fault-coverage:
	$(call need,yosys)
	@test -x $(VENV)/bin/python || { echo "error: $(VENV) is not set up, run make setup" >&2; exit 1; }
	$(VENV)/bin/python scripts/fault_coverage.py --jobs $(FAULT_JOBS) $(FAULT_UNITS)

# rewrites the stored seed files of fault-coverage
seeds:
	$(call need,yosys)
	@test -x $(VENV)/bin/python || { echo "error: $(VENV) is not set up, run make setup" >&2; exit 1; }
	$(VENV)/bin/python scripts/gen_seeds.py --jobs $(FAULT_JOBS) --minutes $(SEED_MINUTES) $(SEED_UNITS)
