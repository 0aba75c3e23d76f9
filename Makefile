SHELL := /bin/bash
BUILD ?= build
UNIT_TBS := $(sort $(wildcard dv/unit/*))
TOP_TB := dv/top dv/top_completer
LINT_TOPS := acg_link_endpoint acg_link_completer
export TMPDIR := /tmp

.PHONY: all ci lint test coverage elab formal model synth synth-units synth-hier power mutants format clean

all: ci

# the tests run once, with coverage on, and fail ci as make test would
ci: lint elab coverage formal mutants

# each shipped build: the full endpoint and the completer-only variant
lint:
	@set -e; for top in $(LINT_TOPS); do \
	  flist=rtl/$${top#acg_link_}.f; \
	  echo "lint $$top"; \
	  verilator --lint-only -Wall rtl/lint_waivers.vlt -f $$flist --top-module $$top; \
	  verilator --lint-only -Wall -DACG_MACROS rtl/lint_waivers.vlt syn/macros_bb.v -f $$flist --top-module $$top; \
	  slang --quiet -Werror -f $$flist --top $$top; \
	done

elab:
	@set -e; mkdir -p $(BUILD)/elab; for top in $(LINT_TOPS); do \
	  echo "elab $$top"; \
	  ELAB_TOP=$$top ELAB_FILES=rtl/$${top#acg_link_}.f yosys -q -l $(BUILD)/elab/$$top.log -c scripts/elab.tcl; \
	done

test:
	@fail=0; for tb in $(UNIT_TBS) $(TOP_TB); do \
	  scripts/run_tests.sh $$tb || fail=1; \
	done; exit $$fail

# SymbiYosys proofs at small sizes, two at a time
formal:
	scripts/formal.sh

# every test built with line coverage of rtl/, then the figures and cover points
coverage:
	BUILD_DIR=$(abspath $(BUILD)) scripts/coverage.sh

model:
	scripts/run_models.sh

# the whole endpoint is mapped for area and timed without the repair step, because the speed
# mapping alone takes more than three hours on the reorder unit
synth:
	ABC_AREA=1 ACG_REPAIR=0 syn/synth.sh acg_link_endpoint rtl/endpoint.f

# each unit as its own top, three at a time; UNITS picks a subset
synth-units:
	syn/synth_units.sh $(UNITS)

# the whole endpoint with the units kept apart, for cells per unit, mapped like make synth
synth-hier:
	ACG_HIER=1 ABC_AREA=1 ACG_REPAIR=0 syn/synth.sh acg_link_endpoint rtl/endpoint.f \
	  acg_link_endpoint_hier

# OpenSTA power of the synthesized endpoint from node A's activity in the power test
power:
	syn/power.sh

mutants:
	scripts/mutants.sh run

format:
	verible-verilog-format --flagfile=.verible_format_flags --inplace $$(git ls-files 'rtl/*.sv')

clean:
	rm -rf $(BUILD)
