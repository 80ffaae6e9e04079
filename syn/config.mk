# csl_baseband on ASAP7, in the variables of the OpenROAD flow scripts
CSL_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Layout runs unit by unit and sets DESIGN_NAME to the unit
export DESIGN_NAME ?= csl_baseband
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
	fakeram7_2048x39 fakeregfile_64x64
export ADDITIONAL_LIBS = $(foreach macro,$(CSL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(CSL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)

# Layout at both corners
# The macros have a typical Liberty file only, so both corners read the same one.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform has no GDS of the register files either, so the merge leaves
# their cells empty like those of the RAMs.
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 10

# Register files of the host
# The record FIFO of csl_host is 24 fakeregfile_64x64 (three rows of eight),
# whose pin columns need room for their wiring.
ifeq ($(DESIGN_NAME),csl_host)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
export MACRO_PLACE_HALO = 15 15
endif

# The code memory's two fakeram7_2048x39 are 166.6 um tall, so its core is
# sized to hold them rather than its cells
ifeq ($(DESIGN_NAME),csl_code_mem)
export CORE_UTILIZATION = 15
endif

# The acquisition control and post-processing have 2,345 and 2,626 ports,
# which need a die perimeter of about 225 and 252 um
ifeq ($(DESIGN_NAME),csl_acq_ctrl)
export CORE_UTILIZATION = 15
endif
ifeq ($(DESIGN_NAME),csl_acq_post)
export CORE_UTILIZATION = 30
endif

# The slot preparation and the lifecycle have 6,489 and 4,062 ports, which
# need a die perimeter of about 623 and 390 um
ifeq ($(DESIGN_NAME),csl_slot_prep)
export CORE_UTILIZATION = 12
endif
ifeq ($(DESIGN_NAME),csl_lifecycle)
export CORE_UTILIZATION = 35
endif

# The status store is six fakeregfile_64x64 and little logic, so its core is
# sized to hold the macros and their 10 um halos rather than its cells
ifeq ($(DESIGN_NAME),csl_status_store)
export CORE_UTILIZATION = 12
endif

# The slot delay and the NCO stage carry two slots of 2,961 bits as ports,
# which need a die perimeter of about 569 um
ifeq ($(DESIGN_NAME),csl_slot_delay)
export CORE_UTILIZATION = 27
endif
ifeq ($(DESIGN_NAME),csl_nco_stage)
export CORE_UTILIZATION = 35
endif

# The reset synchronizer is two flops, and a core sized by their area leaves no
# room for the M6 power straps, so its die is given instead
ifeq ($(DESIGN_NAME),csl_reset_sync)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 20 20
export CORE_AREA = 1 1 19 19
endif

# The host registers have 3,377 ports, which need a die perimeter of about
# 324 um
ifeq ($(DESIGN_NAME),csl_host_regs)
export CORE_UTILIZATION = 18
endif
