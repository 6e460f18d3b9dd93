# Layout of the sensor_node DMA engine (descriptor queue, address generator, bursts, AXI
# read and write, completion): nj_dma with the sensor_node configuration record. With all
# its units it synthesizes to about 103,600 cells, so four of them are partitions of their
# own, laid out first (syn/pnr/nj_dma_front, nj_dma_cdc_bridge, nj_dma_tcdm,
# nj_dma_realign), and are placed here as macros from their abstracts (LEF and a timing
# model per corner from those layouts); this layout keeps about 34,000 cells.
NJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
NJ_TOP := nj_dma
NJ_PARAMS := -G Cfg=nj_cfg_pkg::NjCfgSensorNode
NJ_SDC := $(NJ_ROOT)/syn/pnr/nj_dma/nj_dma.sdc
include $(NJ_ROOT)/syn/part/config.mk

# The abstracts from the block layouts in NJ_BLOCK_HOME (by default the folder of this
# layout's own, as make pnr lays them out in the same build folder): their LEFs, their GDS
# for the merged GDS of the last step, their timing models in the corner libraries, and
# their WC models for the synthesis hook that puts their cells in place of the elaborated
# blocks (syn/pnr/block_macros.tcl) and for make pnr-screen.
export NJ_BLOCKS = nj_dma_front nj_dma_cdc_bridge nj_dma_tcdm nj_dma_realign
NJ_BLOCK_HOME ?= $(WORK_HOME)/..
NJ_BLOCK_VIEWS = $(abspath $(NJ_BLOCK_HOME)/$(1)/results/asap7/$(1)/base)/$(1)
export ADDITIONAL_LEFS += $(foreach b,$(NJ_BLOCKS),$(call NJ_BLOCK_VIEWS,$(b)).lef)
export ADDITIONAL_GDS += $(foreach b,$(NJ_BLOCKS),$(dir $(call NJ_BLOCK_VIEWS,$(b)))6_final.gds)
export WC_LIB_FILES += $(foreach b,$(NJ_BLOCKS),$(call NJ_BLOCK_VIEWS,$(b))_WC.lib)
export BC_LIB_FILES += $(foreach b,$(NJ_BLOCKS),$(call NJ_BLOCK_VIEWS,$(b))_BC.lib)
export NJ_BLOCK_LIBS = $(foreach b,$(NJ_BLOCKS),$(call NJ_BLOCK_VIEWS,$(b))_WC.lib)
export SYNTH_CANONICALIZE_TCL = $(NJ_ROOT)/syn/pnr/block_macros.tcl
# Each block's clock pin is driven from a port of its own (clk_front_i, clk_cdc_i,
# clk_tcdm_i, clk_realign_i; the CDC bridge's SoC clock pin from soc_clk_i), a net with one
# sink that the clock tree synthesis leaves without buffers: the pins are at the clock root,
# like every partition's clock pin, and the blocks' registers lag it by the blocks' own
# insertion delay, which their SDCs' budgets already contain (they are from their pins).
# clk_i clocks this layout's own registers but the four event registers, whose outputs are
# the parent's own ports (due 500 ps into the cycle): they are on clk_evt_i, a net of four
# sinks, as clk_i's tree reaches its 6,000 registers spread between the blocks 202 to
# 396 ps after the root at WC. The same tree makes the reset's removal check at those
# registers ask for about 325 ps of delay on rst_ni, which on a net shared with the
# block reset pins (clocked at the root, their recovery check due by 1,485 ps) the hold
# repair would put in front of the blocks too: the blocks take blk_rst_ni, a net of their
# four reset pins. The hook io_pins.tcl (after the macro placement) puts each block clock
# port on the die edge nearest its block's clock pin; clk_i, clk_evt_i and the resets are
# left to the pin placer. The screen (make pnr-screen, syn/part/sta.tcl) places the block
# pins at the root.
export NJ_BLOCK_CLOCK = root
export POST_MACRO_PLACE_TCL = $(NJ_ROOT)/syn/pnr/nj_dma/io_pins.tcl

# Floorplan from the area: about 34,000 cells (4,800 um2) and the four block macros
# (28,700 um2). The blocks have pins on all four sides (each block's pin placer spread
# them), so every side of a block needs a routing channel, also the sides facing the die
# edge: with the platform's 2 um halo the macro placer put the blocks 2 um from the edge,
# and the 504 pins of the register and peripheral ports between the die edge and the
# front end's outer sides were routed over the block on M6 and M7 (14,748 global-routing
# overflows). The halo of 18 um keeps 18 um channels to the die edge and 36 um between
# blocks, free of standard cells; 34 % utilization leaves the glue room outside them.
export CORE_UTILIZATION = 34
export MACRO_PLACE_HALO = 18 18
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.6

# Most input ports drive a block pin through nothing but the port buffer the flow inserts,
# in front of the block's own input buffer; on the crossbar's grant and response inputs of
# the TCDM lanes that buffer (33 to 56 ps) was the difference between the budget and the
# arrival (-14.5 ps WC, -14.6 ps BC after global routing). Only the outputs are buffered;
# the flow's repair still buffers an input net that needs it. The timing repair aims at a
# 20 ps margin before the parasitics of detailed routing, for the paths it times through
# the blocks' models: the ready chain from the destination-ready select through the
# realignment into the read slice (u_ard_slice), the realignment row FIFO and the lanes (and
# through their err_o into the kill table), and the parent's signals into the blocks, which
# leave registers on clk_i's tree.
export BUFFER_PORTS_ARGS = -outputs
export SETUP_SLACK_MARGIN = 20

# The platform's power grid for a layout with block macros: M5/M6 ring and stripes, and the
# blocks' M5 pins joined from M6.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
