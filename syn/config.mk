# csl_baseband on ASAP7, in the variables of the OpenROAD flow scripts
CSL_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export DESIGN_NAME = csl_baseband
export PLATFORM = asap7

# Slow corner
export CORNER = WC

CSL_SOURCES := $(shell sed -e 's|//.*||' $(CSL_HOME)/rtl/csl_baseband.f)
export VERILOG_FILES = $(addprefix $(CSL_HOME)/,$(CSL_SOURCES))
export SDC_FILE = $(CSL_HOME)/syn/csl_baseband.sdc

# RAM macros
# The wrappers in rtl/common pick among these by size. The platform has one
# typical-corner Liberty file for each, so the macros keep typical timing
# at every corner.
CSL_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 \
	fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LIBS = $(foreach macro,$(CSL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(CSL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
