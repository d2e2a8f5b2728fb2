SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

PYTHON ?= /usr/bin/python3
VENV := .venv
TOP := mbst_top
FILELIST := rtl/mbst.f
TESTS ?=

# reduced build, with the on-line mode, repair logic and oscillator unit left out
REDUCED := ONLINE_EN=0 REPAIR_EN=0 OSC_EN=0

VERILATOR_LINT := verilator --lint-only -Wall --quiet --top-module $(TOP) rtl/lint/verilator.vlt -f $(FILELIST)
SLANG_LINT := slang -q -Werror --top $(TOP) -f rtl/lint/slang.f -f $(FILELIST)
YOSYS_READ := read_slang --top $(TOP) -f $(FILELIST)

# The console shows only the last error, so the log tail is printed on failure.
yosys_elab = TMPDIR=/tmp yosys -q -l build/elab_$(1).log -p '$(YOSYS_READ) $(2); script syn/elab.ys' \
	|| { tail -n 30 build/elab_$(1).log; exit 1; }

need = $(if $(shell command -v $(1)),,$(error $(1) is not on PATH))

.PHONY: all setup lint elab test clean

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
	$(SLANG_LINT)
	$(SLANG_LINT) $(addprefix -G ,$(REDUCED))
	gcc -std=c99 -Wall -Wextra -Werror -pedantic -fsyntax-only -x c sw/mbst_regs.h

elab:
	$(call need,yosys)
	mkdir -p build
	$(call yosys_elab,default,)
	$(call yosys_elab,reduced,$(addprefix -G ,$(REDUCED)))

test:
	$(call need,verilator)
	@test -x $(VENV)/bin/pytest || { echo "error: $(VENV) is not set up, run make setup" >&2; exit 1; }
	$(VENV)/bin/pytest dv $(if $(TESTS),-k '$(TESTS)')

# one-line RTL faults from dv/mutants/mutants.csv, of the units in MUTANT_UNITS (all if empty)
MUTANT_UNITS ?=

.PHONY: mutants

mutants:
	$(call need,verilator)
	$(call need,rsync)
	@test -x $(VENV)/bin/python || { echo "error: $(VENV) is not set up, run make setup" >&2; exit 1; }
	$(VENV)/bin/python scripts/mutants.py run $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

clean:
	rm -rf build
	find dv -name __pycache__ -prune -exec rm -rf {} +
