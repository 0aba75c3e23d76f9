SHELL := /bin/bash
BUILD ?= build
UNIT_TBS := $(sort $(wildcard dv/unit/*))
TOP_TB := dv/top
LINT_TOPS := acg_link_endpoint
export TMPDIR := /tmp

.PHONY: all ci lint test elab model synth synth-units synth-hier mutants format clean

all: ci

ci: lint elab test mutants

lint:
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/endpoint.f --top-module acg_link_endpoint
	verilator --lint-only -Wall -DACG_MACROS rtl/lint_waivers.vlt syn/macros_bb.v -f rtl/endpoint.f --top-module acg_link_endpoint
	slang --quiet -Werror -f rtl/endpoint.f --top acg_link_endpoint

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl

test:
	@fail=0; for tb in $(UNIT_TBS) $(TOP_TB); do \
	  scripts/run_tests.sh $$tb || fail=1; \
	done; exit $$fail

model:
	scripts/run_models.sh

synth:
	syn/synth.sh acg_link_endpoint rtl/endpoint.f

# each unit as its own top, three at a time; UNITS picks a subset
synth-units:
	syn/synth_units.sh $(UNITS)

# the whole endpoint with the units kept apart, for cells per unit
synth-hier:
	ACG_HIER=1 syn/synth.sh acg_link_endpoint rtl/endpoint.f acg_link_endpoint_hier

mutants:
	scripts/mutants.sh run

format:
	verible-verilog-format --flagfile=.verible_format_flags --inplace $$(git ls-files 'rtl/*.sv')

clean:
	rm -rf $(BUILD)
