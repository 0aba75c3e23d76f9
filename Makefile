SHELL := /bin/bash
BUILD ?= build
UNIT_TBS := $(sort $(wildcard dv/unit/*))
TOP_TB := dv/top dv/top_completer
LINT_TOPS := acg_link_endpoint acg_link_completer
export TMPDIR := /tmp

.PHONY: all ci lint test coverage elab formal model synth synth-units power pnr gls gls-reset mutants format clean

all: ci

# the tests run once, built with coverage, and coverage fails wherever test would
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

# SymbiYosys proofs at small sizes, JOBS at a time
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
SYNTH_UNITS ?= acg_rob acg_ibc acg_txp acg_ore acg_dll acg_csr acg_rxu acg_lpm

synth:
	ACG_SYNTH_JOBS=$(SYNTH_JOBS) ACG_AREA_UNITS="$(SYNTH_AREA_UNITS)" syn/synth_linked.sh

# each unit as its own top, timed with the port budgets of the SDC and again after repair
synth-units:
	@set -e; for unit in $(or $(UNITS),$(SYNTH_UNITS)); do \
	  case " $(SYNTH_AREA_UNITS) " in *" $$unit "*) area=1 ;; *) area=0 ;; esac; \
	  ABC_AREA=$$area syn/synth.sh $$unit rtl/endpoint.f; \
	done

# OpenSTA power of the linked endpoint from node A's activity in the power test
power:
	syn/power.sh

# layout of each unit in turn; past 40,000 cells a unit is laid out as its sub-modules, with
# the parameters of their instances or their reduced sizes after the colon, and at the core
# utilization of syn/pnr_utilization.txt
PNR_UNITS ?= acg_lpm acg_rxu \
  acg_dll_rx acg_dll_tx_frame acg_dll_tx_crc acg_dll_tx_out acg_dll_replay acg_dll_init \
  acg_ore_front:IS_WRITE=0 acg_ore_front:IS_WRITE=1 acg_ore_wbuf acg_ore_limit \
  acg_csr_count:COUNT=18 acg_csr_count:COUNT=64 acg_csr_log \
  acg_txp_store:NUM_VC=1,DEPTH=2 acg_txp_credit \
  acg_ibc_route acg_ibc_accept acg_ibc_hold acg_ibc_wbuf:BANKS=1 \
  acg_ibc_sched:SOURCES=32,ISSUED=64 acg_ibc_feeder:W_DEPTH=3 acg_ibc_atomic:POOL=4 acg_ibc_aw \
  acg_ibc_rsp_select acg_ibc_rsp_wlist acg_ibc_rsp_data \
  acg_rob_intake acg_rob_tags:TAGS=256 acg_rob_rdrain acg_rob_bdrain:RELEASE_DEPTH=4 \
  acg_rob_list:ID_W=7 acg_rob_bank acg_rob_ready_queue acg_rob_free_list:ENTRIES=512,WIDTH=12 \
  acg_rob_free_list:ENTRIES=256,WIDTH=8
pnr:
	@fail=0; for unit in $(or $(UNITS),$(PNR_UNITS)); do \
	  syn/pnr.sh $$unit || fail=1; \
	done; exit $$fail

# gate-level runs take the netlist files from GLS_NETLIST, by default the netlist of make synth
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_TOP ?= acg_link_endpoint
GLS_NETLIST ?= $(BUILD)/syn/acg_link_endpoint_glue/results/asap7/acg_link_endpoint/base/1_2_yosys.v \
  $(foreach unit,acg_rob acg_ibc acg_txp acg_ore acg_dll acg_csr acg_rxu acg_lpm, \
  $(BUILD)/syn/$(unit)/results/asap7/$(unit)/base/1_2_yosys.v)
GLS_RTL ?= dv/gls/packages.f
GLS_RESET_TB = tb_gls_reset_$(patsubst acg_%,%,$(patsubst acg_link_%,%,$(GLS_TOP)))

# top/smoke on the netlist in Verilator; GLS_RTL names RTL files kept beside a partial netlist.
# Each unit netlist is built as a library of its own first, because Verilator did not finish
# elaborating the testbench with the whole netlist read at once.
GLS_VFLAGS ?= -MAKEFLAGS OPT_FAST=-O0
gls:
	@[ -n "$(strip $(GLS_NETLIST))" ] || { echo "FAIL gls: GLS_NETLIST is empty"; exit 1; }
	@for file in $(GLS_NETLIST); do [ -f $$file ] || { echo "FAIL gls: no netlist $$file"; exit 1; }; done
	@mkdir -p $(BUILD)/gls/top
	VFLAGS="$(GLS_VFLAGS)" scripts/gls_units.sh $(BUILD)/gls/netlist $(GLS_TOP) $(GLS_NETLIST)
	@{ echo "-f $(GLS_RTL)"; \
	  echo "-y $(abspath $(BUILD))/gls/netlist/modules"; \
	  echo "-f $(abspath $(BUILD))/gls/netlist/units.f"; \
	  for file in dv/gls/acg_gls_macros.v $(GLS_CELLS); do echo $$file; done; \
	  grep -v -e '^-f rtl/' -e 'acg_tb_power_probe' dv/top/sources.f | sed '/tb_top.sv/i $(BUILD)/gls/top/power_pkg.sv'; \
	} > $(BUILD)/gls/top/sources.f
	@grep '^smoke ' dv/top/tests.txt > $(BUILD)/gls/top/tests.txt
	@sed -n '/^package acg_tb_power_pkg/,/^endpackage/p' dv/top/acg_tb_power_probe.sv > $(BUILD)/gls/top/power_pkg.sv
	BUILD_DIR=$(BUILD)/gls VFLAGS="-Wno-PINNOTFOUND -Wno-ENUMVALUE $(GLS_VFLAGS)" TEST_TIMEOUT=3600 \
	  scripts/run_tests.sh $(BUILD)/gls/top

# from X in Icarus, every control output must be known once reset ends
gls-reset:
	@[ -n "$(strip $(GLS_NETLIST))" ] || { echo "FAIL gls-reset: GLS_NETLIST is empty"; exit 1; }
	@for file in $(GLS_NETLIST); do [ -f $$file ] || { echo "FAIL gls-reset: no netlist $$file"; exit 1; }; done
	@mkdir -p $(BUILD)/gls_reset
	iverilog -g2012 -o $(BUILD)/gls_reset/$(GLS_TOP) -s $(GLS_RESET_TB) \
	  -I dv/gls dv/gls/$(GLS_RESET_TB).sv dv/gls/acg_gls_macros.v \
	  $(GLS_NETLIST) $(GLS_CELLS) \
	  > $(BUILD)/gls_reset/build.log 2>&1 || { tail -20 $(BUILD)/gls_reset/build.log; \
	  echo "FAIL gls-reset: build"; exit 1; }
	@vvp -n $(BUILD)/gls_reset/$(GLS_TOP) | tee $(BUILD)/gls_reset/$(GLS_TOP).log
	@grep -q "TEST PASSED" $(BUILD)/gls_reset/$(GLS_TOP).log && echo "PASS gls-reset $(GLS_TOP)" || \
	  { echo "FAIL gls-reset $(GLS_TOP)"; exit 1; }

mutants:
	scripts/mutants.sh run

format:
	verible-verilog-format --flagfile=.verible_format_flags --inplace $$(git ls-files 'rtl/*.sv')

clean:
	rm -rf $(BUILD)
