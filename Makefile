SHELL := /bin/bash
BUILD ?= build
UNIT_TBS := $(sort $(wildcard dv/unit/*))
TOP_TB := dv/top dv/top_completer
LINT_TOPS := acg_link_endpoint acg_link_completer
export TMPDIR := /tmp

.PHONY: all ci lint test coverage elab formal model synth synth-units power mutants format clean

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

# every unit as its own netlist and the glue above them with the units as black boxes, then
# both tops linked and timed at the slow corner; SYNTH_JOBS units are synthesized at a time
SYNTH_JOBS ?= 2
SYNTH_AREA_UNITS ?= acg_rob acg_ibc
UNITS ?= acg_rob acg_ibc acg_txp acg_ore acg_dll acg_csr acg_rxu acg_lpm

synth:
	ACG_SYNTH_JOBS=$(SYNTH_JOBS) ACG_AREA_UNITS="$(SYNTH_AREA_UNITS)" syn/synth_linked.sh

# each unit as its own top, timed with the port budgets of the SDC and again after repair
synth-units:
	@set -e; for unit in $(UNITS); do \
	  case " $(SYNTH_AREA_UNITS) " in *" $$unit "*) area=1 ;; *) area=0 ;; esac; \
	  ABC_AREA=$$area syn/synth.sh $$unit rtl/endpoint.f; \
	done

# OpenSTA power of the linked endpoint from node A's activity in the power test
power:
	syn/power.sh

mutants:
	scripts/mutants.sh run

format:
	verible-verilog-format --flagfile=.verible_format_flags --inplace $$(git ls-files 'rtl/*.sv')

clean:
	rm -rf $(BUILD)
