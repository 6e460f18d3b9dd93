# Nightjar-CC: build, lint, test and elaboration entry points.
#
#   make sim CFG=edge_main TEST=dot_fp64 SEED=7   one top-level test
#   make lint test elab                           what CI runs
#   make cover-report                             cover points of the last test run
#   make regs                                     regenerate the register block and header

CFG   ?= edge_main
TEST  ?= dot_fp64
SEED  ?= 1
BUILD ?= build
JOBS  ?= $(shell nproc 2>/dev/null || echo 4)

# Shipped configurations as name:CfgSel pairs.
CONFIGS   := edge_main:0 sensor_node:1

RTL_F     := rtl/nj_cluster.f
TOP       := nj_cluster
VLT_FILES := $(sort $(wildcard lint/*.vlt))
SV_FILES   = $(shell find rtl dv -name '*.sv' -not -path '*/gen/*' | sort)
FMT_FLAGS := --flagfile=lint/verible_format.flags

export OBJCACHE ?= $(shell command -v ccache 2>/dev/null)

.PHONY: all sim test cover-report lint lint-verilator lint-slang lint-format elab formal regs synth clean help

all: lint test elab

help:
	@sed -n '3,6p' Makefile

sim:
	python3 dv/run.py sim --cfg $(CFG) --test $(TEST) --seed $(SEED) --build $(BUILD) --jobs $(JOBS)

test:
	python3 dv/run.py test --build $(BUILD) --jobs $(JOBS)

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

# SymbiYosys proofs (dv/formal/*.sby, listed in the verification chapter), FORMAL_JOBS at a
# time; each prints PASS or FAILED with its wall time, logs in $(BUILD)/formal/<proof>.log.
# TMPDIR is short because yosys-abc can hang under a long one.
# The longest proofs start first, so the others fill the remaining slots.
FORMAL_LONG := $(addprefix dv/formal/,cdc_fifo_d8.sby tcdm_xbar_sn.sby cdc_fifo_d4.sby \
                 core_scoreboard.sby tcdm_arbiter_em.sby)
FORMAL_SBY  := $(FORMAL_LONG) $(filter-out $(FORMAL_LONG),$(sort $(wildcard dv/formal/*.sby)))
FORMAL_JOBS ?= 4

formal:
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.failed
	@printf '%s\n' $(FORMAL_SBY) | TMPDIR=/tmp xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  'n=$$(basename {} .sby); t0=$$(date +%s); \
	   if sby -f {} -d $(BUILD)/formal/$$n > $(BUILD)/formal/$$n.log 2>&1; then r=PASS; \
	   else r=FAILED; touch $(BUILD)/formal/$$n.failed; fi; \
	   echo "formal: $$n $$r ($$(( $$(date +%s) - t0 )) s)"'
	@! ls $(BUILD)/formal/*.failed > /dev/null 2>&1 || \
	  { echo "formal: FAILED: $$(cd $(BUILD)/formal && ls *.failed | sed 's/.failed//')"; exit 1; }

regs:
	rtl/ctrl/regen.sh
	rtl/dma/regen.sh

clean:
	rm -rf $(BUILD)
