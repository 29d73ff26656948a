# OpenROAD flow configuration for both tops, selected by LMT_TOP

LMT_TOP ?= lmt_dl
LMT_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
# a unit of the core can be synthesized alone with LMT_FLIST=rtl/lmt_core.f LMT_PARAMS=
LMT_FLIST ?= rtl/$(LMT_TOP).f
LMT_PARAMS ?= IHP_MACRO 1

export DESIGN_NAME = $(LMT_TOP)
export DESIGN_NICKNAME = $(LMT_TOP)
export PLATFORM = ihp-sg13g2

# sources, one level of nested file lists
export VERILOG_FILES := $(addprefix $(LMT_ROOT)/,$(shell cd $(LMT_ROOT) && \
  awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } NF { print }' $(LMT_FLIST)))
export SDC_FILE = $(LMT_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export VERILOG_TOP_PARAMS = $(LMT_PARAMS)

# Yosys's own abc pass would re-map the carry chains that the flow later maps
# with its Kogge-Stone adders, so only the flow's final abc runs. On
# lmt_pm_unit alone this gave 0.28 ns more slack at the same area.
export SYNTH_ARGS = -noabc

# The flow's ABC speed script spent over 40 minutes on lmt_llr_mem alone
# (the channel memory read mux) in a full-size run, so we use the area
# script. On lmt_pm_unit alone it took 3.6 minutes of Yosys instead of 5.9,
# with 15 % less area and +1.57 ns of slack instead of +1.04 after
# sta_synth.tcl's buffering. It leaves wide select nets unbuffered (-23 ns
# before that buffering), so the raw slack means little.
export ABC_AREA = 1

# synth_canonicalize.tcl marks every module to be kept, so that area and
# flip-flops can be reported per unit, and the flow synthesizes flat. Its
# hierarchical mode keeps the same modules but runs Yosys's coarse passes
# twice, once to size the modules and once after choosing which to keep.
# In full-size runs with the channel memory left out, the first round took
# about 6 of lmt_dl's Yosys minutes and 18 of lmt_ul's on a loaded machine.
# On lmt_pm_unit both modes give the same netlist, byte for byte.
export SYNTH_HIERARCHICAL = 0

# The channel memory, partial sums, message rows and partial-sum pointers are
# packed flip-flop arrays by design, because they are read many words a cycle,
# and Yosys does not infer them as memories. The FIFO entries and the RAM
# wrappers' behavioral arrays are mapped to flip-flops by
# synth_canonicalize.tcl before synthesis. The constant tables of lmt_rom are
# still counted as memories, and they become logic, so the flow's limit is
# raised to let them through. The largest is the reliability ROM at
# N_MAX = 1024 (256 x 80 = 20,480 bits in lmt_ul, 9,216 in lmt_dl), and the
# CRC interleaver ROM has 8,320.
export SYNTH_MEMORY_MAX_BITS = 32768
export SYNTH_CANONICALIZE_TCL = $(LMT_ROOT)/syn/synth_canonicalize.tcl

# SRAM macros that lmt_ram_1p and lmt_ram_2p can instantiate
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = \
  RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_1P_512x8_c3_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x8_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_512x8_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x16_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
# The slang front end blackboxes the Liberty cells only when this is set.
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
