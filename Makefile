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
# Rows of the mutation table run at a time by make mutants.
MUTANT_JOBS ?= 4

# Shipped configurations as name:CfgSel pairs.
CONFIGS   := edge_main:0 sensor_node:1

RTL_F     := rtl/nj_cluster.f
TOP       := nj_cluster
VLT_FILES := $(sort $(wildcard lint/*.vlt))
SV_FILES   = $(shell find rtl dv -name '*.sv' -not -path '*/gen/*' | sort)
FMT_FLAGS := --flagfile=lint/verible_format.flags

export OBJCACHE ?= $(shell command -v ccache 2>/dev/null)

.PHONY: all sim test coverage mutants cover-report lint lint-verilator lint-slang lint-format elab \
        formal regs synth sta-cluster pnr pnr-table pnr-screen pnr-smoke clean help

all: lint test elab

help:
	@sed -n '3,6p' Makefile

sim:
	python3 dv/run.py sim --cfg $(CFG) --test $(TEST) --seed $(SEED) --build $(BUILD) --jobs $(JOBS)

test:
	$(MAKE) --no-print-directory -C sw/test BUILD=$(abspath $(BUILD))/sw_test
	python3 dv/run.py test --build $(BUILD) --jobs $(JOBS)

# Line and branch coverage of rtl/ merged over the last regression (make test builds every
# bench and both cluster configurations instrumented), overall and per unit folder against
# 90%, and the test plan's cover points: $(BUILD)/coverage/summary.txt, rtl.info (lcov),
# $(BUILD)/cover/report.txt. Scope and exclusions: dv/coverage/coverage.vlt.
coverage:
	python3 dv/run.py coverage --build $(BUILD)

# The mutation table dv/mutants/mutants.tsv on one copy of the sources, each mutant
# against its row's unit tests (Verilator per mutant, C++ through ccache):
# $(BUILD)/mutants/report.txt.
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

# Synthesis (OpenROAD flow, slang front end) and OpenSTA before placement, one partition at
# a time: edge_main by its distinct units (each once, with the port budgets of
# syn/part/partition.sdc, or syn/part/<unit>.sdc where a unit's neighbours give it other
# budgets), sensor_node whole (syn/nj_cluster.sdc). Setup at the slow corner (WC), hold at
# the fast corner (BC). Reports per partition in $(BUILD)/syn/<cfg>/<partition>/timing.rpt
# (WC) and timing_bc.rpt (BC), a summary in $(BUILD)/syn/<cfg>/summary.txt. Each run starts
# from an empty work folder (the flow's make does not depend on the RTL). SYN_PART=<unit>
# runs one partition.
SYN_PARTS_edge_main   := nj_core_complex nj_l1_icache nj_tcdm_xbar nj_tcdm_bank \
                         nj_axi_interconnect nj_axi_to_tcdm nj_ctrl nj_dma nj_power nj_debug
SYN_PARTS_sensor_node := nj_cluster
SYN_PARAMS_edge_main   :=
SYN_PARAMS_sensor_node := -G CfgSel=1
SYN_SDC_edge_main      := syn/part/partition.sdc
SYN_SDC_sensor_node    := syn/nj_cluster.sdc
SYN_PART ?= $(SYN_PARTS_$(CFG))
SYN_WORST = awk 'NF>=5 && /\((MET|VIOLATED)\)$$/ {print $$(NF-1)}' $$1 | sort -g | head -1

synth:
	@mkdir -p $(BUILD)/syn/$(CFG)
	@for p in $(SYN_PART); do \
	  w=$(abspath $(BUILD))/syn/$(CFG)/$$p; rm -rf $$w; echo "synth: $(CFG) $$p"; \
	  sdc=syn/part/$$p.sdc; [ -f $$sdc ] || sdc=$(SYN_SDC_$(CFG)); \
	  $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile DESIGN_CONFIG=syn/part/config.mk \
	    NJ_TOP=$$p NJ_PARAMS="$(SYN_PARAMS_$(CFG))" NJ_SDC=$(abspath $$sdc) \
	    WORK_HOME=$$w synth > $$w.log 2>&1 || { echo "synth: $$p FAILED (see $$w.log)"; exit 1; }; \
	  for c in WC BC; do \
	    NJ_TOP=$$p NJ_NETLIST=$$w/results/asap7/$$p/base/1_2_yosys.v NJ_SDC=$$sdc NJ_CORNER=$$c \
	      sta -no_init -exit syn/part/sta.tcl > $$w/timing$$([ $$c = BC ] && echo _bc).rpt 2>&1; \
	  done; \
	  st=$$w/reports/asap7/$$p/base/synth_stat.txt; \
	  printf "%-22s WC setup %s ps, BC hold %s ps, %s cells, area %s um2\n" $$p \
	    "$$(set -- $$w/timing.rpt; $(SYN_WORST))" "$$(set -- $$w/timing_bc.rpt; $(SYN_WORST))" \
	    "$$(grep -E ' cells$$' $$st | tail -1 | awk '{print $$1}')" \
	    "$$({ grep -m1 'Chip area for top module' $$st || grep 'Chip area for module' $$st | \
	         tail -1; } | awk '{print $$NF}')" \
	    > $$w/summary.txt; cat $$w/summary.txt; \
	done; cat $(foreach p,$(SYN_PARTS_$(CFG)),$(BUILD)/syn/$(CFG)/$(p)/summary.txt) \
	  > $(BUILD)/syn/$(CFG)/summary.txt 2>/dev/null || true

# Assembled timing (syn/sta_cluster.tcl): the top level of nj_cluster synthesized with the
# partitions of make synth as black boxes, linked with their netlists from
# $(BUILD)/syn/<cfg>/<partition>/ (make synth first; each partition once, with its default
# parameters, so the eight core complexes share hart 0's netlist) and timed by OpenSTA with
# syn/nj_cluster.sdc, setup at the slow corner and hold at the fast and the slow one.
# Reports in $(BUILD)/syn/<cfg>/cluster_<corner>.rpt (WC setup, BC
# hold) and cluster_WC_hold.rpt, run time and peak memory in the .time files of the same
# names. Paths are classified by the partitions of STA_GROUPS_<cfg> (sensor_node: its
# layout partitions), each boundary between two of them with its worst slack.
# OpenSTA's netlist reader takes no parameter overrides, so those of the black-box instances
# (Cfg, HartIdx) are removed from the top-level netlist first, and the flow stops at the
# yosys netlist (its synth target reads it into OpenROAD). The top level keeps all its
# modules (no minimum size: the size estimate has no figure for a black box).
STA_PARTS_edge_main := $(SYN_PARTS_edge_main)
STA_GROUPS_edge_main := $(STA_PARTS_edge_main)
STA_GROUPS_sensor_node := nj_core nj_l0 nj_stream nj_fpss nj_l1_icache nj_tcdm_xbar \
                          nj_tcdm_bank nj_axi_to_tcdm nj_axi_interconnect nj_ctrl nj_dma \
                          nj_debug nj_power
STA_CHECKS := WC:max:WC BC:min:BC WC:min:WC_hold

sta-cluster:
	@d=$(abspath $(BUILD))/syn/$(CFG); w=$$d/top; mkdir -p $$w; echo "sta-cluster: $(CFG) top level"; \
	$(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile DESIGN_CONFIG=syn/part/config.mk \
	  NJ_TOP=nj_cluster NJ_PARAMS="$(SYN_PARAMS_$(CFG))" NJ_SDC=$(abspath syn/nj_cluster.sdc) \
	  SYNTH_BLACKBOXES="$(STA_PARTS_$(CFG))" SYNTH_MINIMUM_KEEP_SIZE= WORK_HOME=$$w \
	  $$w/results/asap7/nj_cluster/base/1_2_yosys.v > $$w.log 2>&1 || \
	  { echo "sta-cluster: top level FAILED (see $$w.log)"; exit 1; }; \
	nl=$$w/nj_cluster_sta.v; \
	perl -0pe 's/ #\(\n.*?\n\s*\)(?= )//gs' $$w/results/asap7/nj_cluster/base/1_2_yosys.v > $$nl; \
	for p in $(STA_PARTS_$(CFG)); do \
	  f=$$d/$$p/results/asap7/$$p/base/1_2_yosys.v; \
	  [ -f $$f ] || { echo "sta-cluster: no netlist of $$p (make synth CFG=$(CFG))"; exit 1; }; \
	  nl="$$nl $$f"; \
	done; \
	for k in $(STA_CHECKS); do \
	  c=$${k%%:*}; m=$${k#*:}; m=$${m%%:*}; r=$${k##*:}; \
	  echo "sta-cluster: $(CFG) $$c $$m"; \
	  NJ_NETLISTS="$$nl" NJ_PARTITIONS="$(STA_GROUPS_$(CFG))" NJ_SDC=syn/nj_cluster.sdc \
	    NJ_CORNER=$$c NJ_DELAY=$$m /usr/bin/time -v \
	    -o $$d/cluster_$$r.time sta -no_init -exit syn/sta_cluster.tcl > $$d/cluster_$$r.rpt 2>&1; \
	  grep -E '^(WORST|CORNER|PARTITIONS|RESET|Endpoints|BOUNDARY)' $$d/cluster_$$r.rpt; \
	  grep -E 'Maximum resident|Elapsed' $$d/cluster_$$r.time; \
	done

# Layout of sensor_node (outside CI): the stock OpenROAD flow takes each partition
# (syn/pnr/<partition>/config.mk and its SDC) from RTL to a routed and extracted design at
# both corners, one partition at a time; PART=<partition> runs one. Results in
# $(BUILD)/pnr/<partition>/; pnr-table reads them (syn/pnr/report.tcl) into
# $(BUILD)/pnr/table.txt and fails unless every row has no negative slack, no DRC
# violation and no unrouted net. A partition of PNR_ABSTRACT is a macro of another one
# (nj_fpu in nj_fpss, four DMA units in nj_dma): its layout also writes its abstract (LEF,
# a timing model per corner), and it runs first.
PNR_ABSTRACT := nj_fpu nj_dma_front nj_dma_cdc_bridge nj_dma_tcdm nj_dma_realign
PNR_PARTS := $(PNR_ABSTRACT) $(filter-out $(PNR_ABSTRACT), \
               $(patsubst syn/pnr/%/config.mk,%,$(sort $(wildcard syn/pnr/*/config.mk))))
PART      ?= $(PNR_PARTS)
PNR_CORES ?= 4
PNR_FLOW   = $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile \
             DESIGN_CONFIG=$(abspath syn/pnr)/$$p/config.mk WORK_HOME=$(abspath $(BUILD))/pnr/$$p

pnr:
	@fail=0; for p in $(PART); do \
	  w=$(abspath $(BUILD))/pnr/$$p; rm -rf $$w; mkdir -p $$w; echo "pnr: $$p"; \
	  git describe --always --dirty > $$w/commit.txt; \
	  TMPDIR=/tmp /usr/bin/time -v -o $$w/time.txt $(PNR_FLOW) NUM_CORES=$(PNR_CORES) \
	    > $$w/flow.log 2>&1 || { echo "pnr: $$p FAILED (see $$w/flow.log)"; fail=1; }; \
	  case " $(PNR_ABSTRACT) " in *" $$p "*) $(PNR_FLOW) generate_abstract \
	    > $$w/abstract.log 2>&1 || { echo "pnr: $$p abstract FAILED"; fail=1; };; esac; \
	done; $(MAKE) --no-print-directory pnr-table PART="$(PART)" || fail=1; exit $$fail

pnr-table:
	@mkdir -p $(BUILD)/pnr
	@t=$(BUILD)/pnr/table.txt; fail=0; \
	echo "partition commit cells macros area_um2 util_% WC_setup WC_hold BC_setup BC_hold" \
	  "drc unrouted time peak_GB" > $$t; \
	for p in $(PART); do \
	  row=$$($(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr/report.tcl) 2>/dev/null | \
	    sed -n 's/^ROW //p'); \
	  [ -n "$$row" ] || row="$$p not-finished"; echo "$$row" >> $$t; \
	  echo "$$row" | awk '$$2 == "not-finished" || $$7 < 0 || $$8 < 0 || $$9 < 0 || \
	    $$10 < 0 || $$11 != 0 || $$12 != 0 {exit 1}' || fail=1; \
	done; column -t $$t; exit $$fail

# Insertion-delay screen (before a layout; outside CI): the flow's synthesis of partition
# <p>'s layout configuration, then syn/part/sta.tcl at the slow corner with PNR_INS ps of
# clock latency on every register's clock pin and ideal ports, which fails every output that
# leaves through logic after its flop as clock-tree insertion fails it in the layout. Report
# in $(BUILD)/pnr-screen/<p>/screen.rpt. A parent (nj_fpss, nj_dma) is synthesized and timed
# with its blocks' abstracts from their layouts in $(BUILD)/pnr/ (make pnr PART=<block>),
# each block's clock pin placed as the parent's clock tree places it (NJ_BLOCK_CLOCK of its
# config.mk; syn/part/sta.tcl).
PNR_INS ?= 250
PNR_SCREEN_FLOW = $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile \
                  DESIGN_CONFIG=$(abspath syn/pnr)/$$p/config.mk WORK_HOME=$$w \
                  NJ_BLOCK_HOME=$(abspath $(BUILD))/pnr

pnr-screen:
	@fail=0; for p in $(PART); do \
	  w=$(abspath $(BUILD))/pnr-screen/$$p; rm -rf $$w; mkdir -p $$w; \
	  $(PNR_SCREEN_FLOW) synth > $$w/synth.log 2>&1 \
	    || { echo "pnr-screen: $$p synthesis FAILED (see $$w/synth.log)"; fail=1; continue; }; \
	  v=$$($(PNR_SCREEN_FLOW) print-NJ_BLOCK_LIBS print-NJ_BLOCK_CLOCK 2>/dev/null); \
	  NJ_BLOCK_LIBS="$$(echo "$$v" | sed -n 's/^NJ_BLOCK_LIBS: //p')" \
	  NJ_BLOCK_CLOCK="$$(echo "$$v" | sed -n 's/^NJ_BLOCK_CLOCK: //p')" \
	  NJ_TOP=$$p NJ_NETLIST=$$w/results/asap7/$$p/base/1_2_yosys.v NJ_SDC=syn/pnr/$$p/$$p.sdc \
	    NJ_INS=$(PNR_INS) sta -no_init -exit syn/part/sta.tcl > $$w/screen.rpt 2>&1; \
	  grep -q '^CLOCK clk' $$w/screen.rpt && ! grep -q '^Error' $$w/screen.rpt || { \
	    echo "pnr-screen: $$p timing FAILED (see $$w/screen.rpt)"; fail=1; continue; }; \
	  n=$$(grep -c VIOLATED $$w/screen.rpt); [ "$$n" = 0 ] || fail=1; \
	  echo "pnr-screen: $$p $$n violating endpoints with $(PNR_INS) ps ($$w/screen.rpt)"; \
	done; exit $$fail

# Netlist smoke test (after make pnr PART=<p>): the routed netlist of partition <p>
# replaces its RTL in the unit bench PNR_SMOKE_<p> names, with the platform's standard-cell
# models and the flip-flop and macro models of rtl/tech/asap7_models, and the bench's tests
# run on it.
# The netlist comes first on Verilator's command line, so its module is the one elaborated
# (-Wno-MODDUP keeps the first definition); the bench's checkers bound into that unit are
# left out (PNR_SMOKE_SKIP_<p>: file-list lines, as they read its RTL internals). A bench
# with a gen.py gets its inputs written into the work folder first, as in make test.
# PNR_SMOKE_NETLIST=<file> runs the bench on that netlist of <p> instead of the routed one
# (e.g. the synthesized 1_2_yosys.v of a partition not yet laid out).
# A partition that places others as block macros (PNR_SMOKE_BLOCKS_<p>, of PNR_ABSTRACT) has
# them as cells in its netlist: each block's routed netlist ($(BUILD)/pnr/<block>/), or the
# file PNR_SMOKE_NETLIST_<block> names, is added beside <p>'s; a module defined in more than
# one of these netlists fails the run.
PNR_SMOKE_nj_tcdm_xbar        := tcdm_sensor_node
PNR_SMOKE_SKIP_nj_tcdm_xbar   := assert/tcdm/assert.f
PNR_SMOKE_nj_tcdm_bank        := tcdm_ports_sensor_node
PNR_SMOKE_SKIP_nj_tcdm_bank   := assert/tcdm/assert.f
PNR_SMOKE_nj_axi_to_tcdm      := axi_path_sensor_node
PNR_SMOKE_SKIP_nj_axi_to_tcdm := assert/axi/assert.f
PNR_SMOKE_nj_l0               := fetch_sensor_node
PNR_SMOKE_SKIP_nj_l0          := assert/fetch/assert.f
PNR_SMOKE_nj_l1_icache        := l1_ports_sensor_node
PNR_SMOKE_SKIP_nj_l1_icache   := assert/fetch/assert.f
PNR_SMOKE_nj_dma_tcdm         := dma_sensor_node
PNR_SMOKE_SKIP_nj_dma_tcdm    := assert/dma/assert.f
PNR_SMOKE_nj_axi_interconnect      := axi_path_sensor_node
PNR_SMOKE_SKIP_nj_axi_interconnect := assert/axi/assert.f
PNR_SMOKE_nj_stream           := stream_ports_sensor_node
PNR_SMOKE_SKIP_nj_stream      := assert/stream/assert.f
PNR_SMOKE_nj_power            := power_ports
PNR_SMOKE_SKIP_nj_power       := assert/power/assert.f
PNR_SMOKE_nj_fpu              := fpu_sensor_node
PNR_SMOKE_SKIP_nj_fpu         := assert/fpu/assert.f
PNR_SMOKE_nj_ctrl             := ctrl_sensor_node
PNR_SMOKE_SKIP_nj_ctrl        := assert/ctrl/assert.f
PNR_SMOKE_nj_dma_front        := dma_sensor_node
PNR_SMOKE_SKIP_nj_dma_front   := assert/dma/assert.f
PNR_SMOKE_nj_dma_cdc_bridge   := dma_sensor_node
PNR_SMOKE_SKIP_nj_dma_cdc_bridge := assert/common/assert.f
PNR_SMOKE_nj_core             := core_ports_sensor_node
PNR_SMOKE_SKIP_nj_core        := core_checkers.f
PNR_SMOKE_nj_debug            := debug_ports
PNR_SMOKE_SKIP_nj_debug       := assert/debug/assert.f
PNR_SMOKE_nj_dma_realign      := dma_sensor_node
PNR_SMOKE_SKIP_nj_dma_realign := assert/dma/assert.f
PNR_SMOKE_nj_fpss             := fpss_sensor_node
PNR_SMOKE_SKIP_nj_fpss        := assert/fpss/assert.f assert/fpu/assert.f
PNR_SMOKE_BLOCKS_nj_fpss      := nj_fpu
PNR_SMOKE_nj_dma              := dma_sensor_node
PNR_SMOKE_SKIP_nj_dma         := assert/dma/assert.f assert/common/assert.f
PNR_SMOKE_BLOCKS_nj_dma       := nj_dma_front nj_dma_cdc_bridge nj_dma_tcdm nj_dma_realign
# The platform's combinational cell models; its sequential ones take their inputs through
# the timing checks' delayed copies, which Verilator leaves undriven, so the flip-flops come
# from rtl/tech/asap7_models (a netlist with any other sequential cell fails to build).
ASAP7_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v, \
                $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

PNR_SMOKE_ROUTED = $(abspath $(BUILD))/pnr/$(1)/results/asap7/*/base/6_final.v
PNR_SMOKE_BLOCK = m=$$(ls $(if $(PNR_SMOKE_NETLIST_$(1)),$(abspath $(PNR_SMOKE_NETLIST_$(1))), \
  $(call PNR_SMOKE_ROUTED,$(1))) 2>/dev/null); [ -n "$$m" ] || { echo "pnr-smoke: no netlist \
  of block $(1) (make pnr PART=$(1))"; exit 1; }; n="$$n $$m";

pnr-smoke:
	@[ -n "$(PNR_SMOKE_$(PART))" ] || { echo "pnr-smoke: no bench for PART=$(PART)"; exit 1; }; \
	b=dv/unit/$(PNR_SMOKE_$(PART)); w=$(abspath $(BUILD))/pnr-smoke/$(PART); mkdir -p $$w; \
	n=$$(ls $(if $(PNR_SMOKE_NETLIST),$(abspath $(PNR_SMOKE_NETLIST)), \
	  $(call PNR_SMOKE_ROUTED,$(PART))) 2>/dev/null); \
	[ -n "$$n" ] || { echo "pnr-smoke: no netlist of $(PART) (make pnr PART=$(PART))"; \
	  exit 1; }; \
	$(foreach k,$(PNR_SMOKE_BLOCKS_$(PART)),$(call PNR_SMOKE_BLOCK,$(k))) \
	d=$$(sed -n 's/^module \\\?\([^ (]*\).*/\1/p' $$n | sort | uniq -d | tr '\n' ' '); \
	[ -z "$$d" ] || { echo "pnr-smoke: modules in more than one netlist: $$d"; exit 1; }; \
	[ ! -f $$b/gen.py ] || (cd $$b && python3 gen.py $$w > $$w/gen.log 2>&1) || { \
	  echo "pnr-smoke: gen.py FAILED ($$w/gen.log)"; exit 1; }; \
	sed $(foreach s,$(PNR_SMOKE_SKIP_$(PART)),-e '\|$(s)|d') \
	  -e 's|^\(-[Fv] \)\?\([^-+/][^ ]*\)$$|\1$(CURDIR)/'$$b'/\2|' \
	  -e 's|^+incdir+\([^/].*\)$$|+incdir+$(CURDIR)/'$$b'/\1|' $$b/bench.f > $$w/bench.f; \
	echo "pnr-smoke: $(PART) netlist $$n in $$b"; \
	verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -Wno-lint -Wno-style -Wno-MODDUP -Wno-PINNOTFOUND $$n $(ASAP7_CELLS) \
	  rtl/tech/asap7_models/*.sv -f $$w/bench.f -Mdir $$w/obj -o Vsmoke -j $(JOBS) \
	  --build-jobs $(JOBS) > $$w/build.log 2>&1 || { echo "pnr-smoke: build FAILED ($$w/build.log)"; \
	  exit 1; }; \
	grep -Eq 'ASAP7_75t_R|__0[0-9]+_|__DOT___[0-9]+_' $$w/obj/*.h || { \
	  echo "pnr-smoke: netlist not elaborated"; \
	  exit 1; }; \
	fail=0; while read -r name args; do \
	  case "$$name" in ''|\#*) continue;; esac; \
	  (cd $$w && ./obj/Vsmoke +verilator+rand+reset+2 $$args +bench_dir=$(CURDIR)/$$b \
	    > $$name.log 2>&1); \
	  if grep -q '^TEST PASSED' $$w/$$name.log && \
	    ! grep -Eqi 'TEST FAILED|%Error|%Fatal|assertion failed' $$w/$$name.log; then \
	    echo "PASS  pnr-smoke/$(PART)/$$name"; \
	  else echo "FAIL  pnr-smoke/$(PART)/$$name ($$w/$$name.log)"; fail=1; fi; \
	done < $$b/tests.txt; exit $$fail

# SymbiYosys proofs (dv/formal/*.sby, listed in the verification chapter), FORMAL_JOBS at a
# time; each prints PASS or FAILED with its wall time, logs in $(BUILD)/formal/<proof>.log.
# TMPDIR is short because yosys-abc can hang under a long one.
# The longest proofs start first, so the others fill the remaining slots.
FORMAL_LONG := $(addprefix dv/formal/,axi_face_drain.sby \
                 axi_cdc_bridge_r.sby \
                 axi_cdc_bridge_w.sby \
                 axi_cdc_bridge_aw.sby axi_cdc_bridge_ar.sby axi_cdc_bridge_b.sby \
                 cdc_fifo_d8_meta.sby cdc_fifo_d8.sby tcdm_xbar_sn.sby cdc_fifo_d4.sby \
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
