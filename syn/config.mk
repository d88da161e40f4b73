# Layout of one slice at 64 KiB and 4 ways

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM = asap7

# The whole slice under the slice constraints
export DESIGN_NAME = bhr_l2_slice
export SDC_FILE = $(SYN_DIR)/constraints.sdc
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Sources at the layout size, with the RAM macros
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(filter %.sv,$(shell cat $(REPO_DIR)/rtl/bhr_l2.f)))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl
export VERILOG_DEFINES = -D BHR_CFG_SMALL -D BHR_MACROS

# Macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib

# Corners, floorplan and reset timing
include $(SYN_DIR)/asap7.mk

# Keep M5 routing off the pin edges of the RAM macros
export POST_PDN_TCL = $(SYN_DIR)/macro_pins.tcl
