# Nightjar-CC: build, lint, test and elaboration entry points.
#
#   make sim CFG=edge_main TEST=dot_fp64 SEED=7   one top-level test
#   make lint test elab coverage formal mutants   what CI runs (.ci/run)
#   make cover-report                             cover points of the last test run
#   make regs                                     regenerate the register block and header

CFG   ?= edge_main
TEST  ?= dot_fp64
SEED  ?= 1
BUILD ?= build
JOBS  ?= $(shell nproc 2>/dev/null || echo 4)
# C++ compile jobs of each mutant's bench rebuild (the mutants' lanes run side by side).
MUTANT_JOBS ?= 2

# Shipped configurations as name:CfgSel pairs.
CONFIGS   := edge_main:0 sensor_node:1

RTL_F     := rtl/nj_cluster.f
TOP       := nj_cluster
VLT_FILES := $(sort $(wildcard lint/*.vlt))
SV_FILES   = $(shell find rtl dv -name '*.sv' -not -path '*/gen/*' | sort)
FMT_FLAGS := --flagfile=lint/verible_format.flags

export OBJCACHE ?= $(shell command -v ccache 2>/dev/null)

.PHONY: all sim test coverage mutants cover-report lint lint-verilator lint-slang lint-format elab formal regs synth clean help

all: lint test elab

help:
	@sed -n '3,6p' Makefile

sim:
	python3 dv/run.py sim --cfg $(CFG) --test $(TEST) --seed $(SEED) --build $(BUILD) --jobs $(JOBS)

test:
	python3 dv/run.py test --build $(BUILD) --jobs $(JOBS)

# Line and branch coverage of rtl/ merged over the last regression (make test builds every
# bench and both cluster configurations instrumented), overall and per unit folder against
# 90%, and the test plan's cover points: $(BUILD)/coverage/summary.txt, rtl.info (lcov),
# $(BUILD)/cover/report.txt. Scope and exclusions: dv/coverage/coverage.vlt.
coverage:
	python3 dv/run.py coverage --build $(BUILD)

# The mutation table dv/mutants/mutants.tsv on one copy of the sources, each mutant
# against its unit's tests (benches rebuilt incrementally): $(BUILD)/mutants/report.txt.
mutants:
	python3 dv/run.py mutants --build $(BUILD) --jobs $(MUTANT_JOBS)

# Merges the cover points of the last regression (top level and unit benches) and reports
# which of the test plan's cover points are hit (build/cover/report.txt).
cover-report:
	python3 dv/run.py cover-report --build $(BUILD)

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for c in $(CONFIGS); do \
	  echo "lint: verilator -Wall $${c%:*}"; \
	  verilator --lint-only -Wall $(VLT_FILES) -F $(RTL_F) --top-module $(TOP) \
	    -GCfgSel=$${c#*:} || exit 1; \
	done

# The PeakRDL-generated register block is not ours to edit: its warnings are suppressed.
lint-slang:
	@for c in $(CONFIGS); do \
	  echo "lint: slang $${c%:*}"; \
	  slang -q -F $(RTL_F) --top $(TOP) -G CfgSel=$${c#*:} \
	    --suppress-warnings rtl/ctrl/gen --suppress-warnings rtl/dma/gen || exit 1; \
	done

lint-format:
	@echo "lint: verible format check"
	@fail=0; for f in $(SV_FILES); do \
	  verible-verilog-format $(FMT_FLAGS) --verify $$f >/dev/null 2>&1 || \
	    { echo "format: $$f"; fail=1; }; \
	done; exit $$fail

# Yosys reads the whole design per configuration (read_slang flattens it). The only
# latches allowed are the behavioural clock-gate latches of nj_tech_clk_gate, whose
# outputs are the nets named en_latched.
elab:
	@mkdir -p $(BUILD)/elab
	@for c in $(CONFIGS); do \
	  echo "elab: yosys read_slang $${c%:*}"; \
	  yosys -q -l $(BUILD)/elab/$${c%:*}.log -p "read_slang -D SYNTHESIS -F $(RTL_F) \
	    --top $(TOP) -G CfgSel=$${c#*:} --suppress-warnings rtl/ctrl/gen \
	    --suppress-warnings rtl/dma/gen; hierarchy -check -top $(TOP); proc; opt_clean; \
	    check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch %u t:\$$dlatchsr %u \
	      w:*en_latched %ci1 %d" \
	    || exit 1; \
	done

# Synthesis (OpenROAD flow, slang front end) and OpenSTA at the ASAP7 slow corner, one
# partition at a time: edge_main by its distinct units (each once, with the port budgets of
# syn/part/partition.sdc, or syn/part/<unit>.sdc where a unit's neighbours give it other
# budgets), sensor_node whole (syn/nj_cluster.sdc). Reports per partition in
# $(BUILD)/syn/<cfg>/<partition>/timing.rpt and a summary in $(BUILD)/syn/<cfg>/summary.txt.
SYN_PARTS_edge_main   := nj_core_complex nj_l1_icache nj_tcdm_xbar nj_tcdm_bank \
                         nj_axi_interconnect nj_axi_to_tcdm nj_ctrl nj_dma nj_power nj_debug
SYN_PARTS_sensor_node := nj_cluster
SYN_PARAMS_edge_main   :=
SYN_PARAMS_sensor_node := -G CfgSel=1
SYN_SDC_edge_main      := syn/part/partition.sdc
SYN_SDC_sensor_node    := syn/nj_cluster.sdc

synth:
	@mkdir -p $(BUILD)/syn/$(CFG)
	@: > $(BUILD)/syn/$(CFG)/summary.txt
	@for p in $(SYN_PARTS_$(CFG)); do \
	  w=$(abspath $(BUILD))/syn/$(CFG)/$$p; echo "synth: $(CFG) $$p"; \
	  sdc=syn/part/$$p.sdc; [ -f $$sdc ] || sdc=$(SYN_SDC_$(CFG)); \
	  $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile DESIGN_CONFIG=syn/part/config.mk \
	    NJ_TOP=$$p NJ_PARAMS="$(SYN_PARAMS_$(CFG))" NJ_SDC=$(abspath $$sdc) \
	    WORK_HOME=$$w synth > $$w.log 2>&1 || { echo "synth: $$p FAILED (see $$w.log)"; exit 1; }; \
	  NJ_TOP=$$p NJ_NETLIST=$$w/results/asap7/$$p/base/1_2_yosys.v \
	    NJ_SDC=$$sdc sta -no_init -exit syn/part/sta.tcl > $$w/timing.rpt 2>&1; \
	  printf "%-22s worst setup slack %s ps, %s cells, area %s um2\n" $$p \
	    "$$(awk 'NF>=5 && /\((MET|VIOLATED)\)$$/ {print $$(NF-1)}' $$w/timing.rpt | sort -g | head -1)" \
	    "$$(grep -E ' cells$$' $$w/reports/asap7/$$p/base/synth_stat.txt | tail -1 | awk '{print $$1}')" \
	    "$$(grep -m1 'Chip area for top module' $$w/reports/asap7/$$p/base/synth_stat.txt | awk '{print $$NF}')" \
	    | tee -a $(BUILD)/syn/$(CFG)/summary.txt; \
	done

# SymbiYosys proofs of the small control cells (FIFO, arbiter).
formal:
	@for f in dv/formal/*.sby; do \
	  n=$$(basename $$f .sby); echo "formal: $$n"; \
	  sby -f $$f -d $(BUILD)/formal/$$n > /dev/null || { echo "formal: $$n FAILED"; exit 1; }; \
	done

regs:
	rtl/ctrl/regen.sh
	rtl/dma/regen.sh

clean:
	rm -rf $(BUILD)
