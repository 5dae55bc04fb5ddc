# imb_top layout on SG13G2
export DESIGN_NAME = imb_top
export DESIGN_NICKNAME = imb_top
export PLATFORM = ihp-sg13g2

# sources from the copied tree
export IMB_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)
export VERILOG_FILES = $(addprefix $(IMB_ROOT)/,$(shell grep -v -e '^+' -e '^\#' $(IMB_ROOT)/rtl/imb_top.f))
export VERILOG_INCLUDE_DIRS = $(IMB_ROOT)/rtl/pkg
export SDC_FILE = $(IMB_ROOT)/syn/imb_top.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -booth

# map for least area
export ABC_AREA = 1

# Raise the memory limit to admit the schedule tables (up to 512 x 64) and the
# CORDIC angle table. They are constant ROMs with no write port, which Yosys
# maps into gates, but the flow counts them as memories.
export SYNTH_MEMORY_MAX_BITS = 32768

# corners
export CORNERS = slow fast

# The recorder SRAM macro is not instantiated yet, so no macro Liberty, LEF,
# GDS or macro power grid is given here.

# floorplan
export CORE_UTILIZATION = 45
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.60

# Remove the synthesis buffers instead of repairing timing in the floorplan.
# There the synchronized reset is one unbuffered net of about 7,000 loads, so
# every endpoint fails by up to 190 ns and repair does not converge. The reset
# is buffered during placement and timing is repaired after it.
export REMOVE_ABC_BUFFERS = 1

# timing repair
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100
