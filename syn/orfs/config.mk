# Unit layout on SG13G2
export IMB_UNIT ?= imb_cordic
export DESIGN_NAME = $(IMB_UNIT)
export DESIGN_NICKNAME = $(IMB_UNIT)
export PLATFORM = ihp-sg13g2

# sources from the copied tree
export IMB_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)
export VERILOG_FILES = $(addprefix $(IMB_ROOT)/,$(shell grep -v -e '^+' -e '^\#' $(IMB_ROOT)/rtl/imb_top.f))
export VERILOG_INCLUDE_DIRS = $(IMB_ROOT)/rtl/pkg
export SDC_FILE = $(IMB_ROOT)/syn/orfs/unit.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -booth
export ABC_AREA = 1

# Raise the memory limit to admit the schedule tables and the CORDIC angle
# table. They are constant ROMs that Yosys maps into gates, but the flow
# counts them as memories.
export SYNTH_MEMORY_MAX_BITS = 32768

# corners
export CORNERS = slow fast

# floorplan
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.60

# Remove the synthesis buffers instead of repairing timing in the floorplan,
# because the reset port drives every flop through one unbuffered net there.
# The reset is buffered during placement and timing is repaired after it.
export REMOVE_ABC_BUFFERS = 1

# timing repair
export HOLD_SLACK_MARGIN = 0.1
export TNS_END_PERCENT = 100

# recorder macro
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM = RM_IHPSG13_1P_512x64_c2_bm_bist
ifeq ($(IMB_UNIT),imb_rec)
  export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM).lef
  export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM).gds
  export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM)_slow_1p08V_125C.lib
  export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM)_fast_1p32V_m55C.lib
  export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
  export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
  export PDN_TCL = $(IMB_ROOT)/syn/orfs/pdn.tcl
  export MACRO_PLACE_HALO = 20 20
  # Keep the unit's pins off the edges next to the macro
  export PLACE_PINS_ARGS = -exclude top:* -exclude left:150-400 -exclude right:150-400
  export MACRO_PLACEMENT_TCL = $(IMB_ROOT)/syn/orfs/macro.tcl
  # Spread the cells over the rows below the macro and leave the global
  # router more headroom. At a density of 0.60 the cells packed to about
  # 60 % in the middle of the rows, and the detailed router left thousands
  # of Metal2 shorts and spacing violations there, under the nets of the
  # 1,173 unit pins and the 346 macro pins.
  export PLACE_DENSITY = 0.42
  export FASTROUTE_TCL =
  export ROUTING_LAYER_ADJUSTMENT = 0.30
  export DIE_AREA = 0 0 900 400
  export CORE_AREA = 20 20 880 380
else ifneq ($(filter $(IMB_UNIT),imb_regs imb_sync imb_cc imb_outer imb_mod),)
  # The engine units and imb_regs failed in the detailed router at the
  # common values (imb_sync: 26,242 violations after the first pass at a
  # density of 0.60, and 23,294 at 0.42 with the platform's adjustment, nearly
  # all Metal2 shorts and spacing, with Metal4 and Metal5 almost empty). Give
  # them the spread and the router headroom that made the imb_rec block clean.
  # The platform's global-route script sets its own layer adjustment of
  # 0.05, which overrides ROUTING_LAYER_ADJUSTMENT, so it is left out.
  export CORE_UTILIZATION = 35
  export PLACE_DENSITY = 0.42
  export FASTROUTE_TCL =
  export ROUTING_LAYER_ADJUSTMENT = 0.30
else
  export CORE_UTILIZATION = 45
endif
