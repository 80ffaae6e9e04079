# Synthesis with gatesyn, run as a make of its own by `make synth` so that the
# flow variables of syn/config.mk and the platform stay out of the other targets.

BUILD ?= build
RTL_LIST ?= rtl/csl_baseband.f
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_TOPS ?= csl_front csl_track csl_sync csl_loop csl_acq csl_host csl_baseband
SYNTH_THREADS ?= 4
SYNTH_TIMEOUT ?= 1800
# 1 adds a build of each top for speed, which gives its least period
SYNTH_REACH ?= 1
# 1 keeps the inner stages of each top, which the equivalence check needs
SYNTH_STAGES ?= 0
# NAME=VALUE parameters of every top, such as a reduced size for layout
SYNTH_PARAMETERS ?=

ifeq ($(FLOW_HOME),)
$(error FLOW_HOME is not set, and the ASAP7 platform is found through it)
endif

include syn/config.mk
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/$(PLATFORM)
include $(PLATFORM_DIR)/config.mk

.PHONY: synth
synth:
	python3 tools/synth_run.py --out $(SYNTH_DIR) --list $(RTL_LIST) --sdc $(SDC_FILE) \
	  --tops "$(SYNTH_TOPS)" --threads $(SYNTH_THREADS) --timeout $(SYNTH_TIMEOUT) \
	  --corner $(CORNER) --dont-use "$(DONT_USE_CELLS)" \
	  --lefs "$(TECH_LEF) $(SC_LEF) $(ADDITIONAL_LEFS)" --libs "$(LIB_FILES)" \
	  --parameters "$(SYNTH_PARAMETERS)" \
	  $(if $(filter 1,$(SYNTH_REACH)),--reach) $(if $(filter 1,$(SYNTH_STAGES)),--stages)
