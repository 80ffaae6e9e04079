# Layout of each unit with laypnr and eqcheck, run by make pnr

BUILD ?= build
PNR_DIR = $(abspath $(BUILD))/pnr
# Units past about 40,000 cells are also laid out by their submodules. The loop
# unit and the full design are laid out whole at their own size and the
# acquisition unit at a reduced one. Track is laid out by its parts only, among
# them the slot delay that is its own logic.
PNR_WHOLE_UNITS = csl_front csl_sync csl_host csl_loop csl_acq csl_baseband
PNR_LOOP_PARTS = csl_loop_step csl_loop_lock csl_loop_calc csl_loop_disc
PNR_TRACK_PARTS = csl_sched csl_lifecycle csl_cmd_check csl_ctx_store csl_commit_file csl_update_file \
	csl_slot_prep csl_status_store csl_nco_stage csl_codegen_stage csl_code_mem csl_dump_queue \
	csl_meas_buffer csl_corr_integ csl_slot_delay
PNR_TOP_PARTS = csl_reset_sync
# The host's parts apart from the ring writer, whose record FIFO holds 128x64
# register files, and the record builder, which has no clock
PNR_HOST_PARTS = csl_axil_slave csl_host_regs csl_host_irq csl_ring_ctrl csl_axi_writer
PNR_ACQ_PARTS = csl_acq_regs csl_acq_queue csl_acq_ctrl csl_acq_fill csl_acq_capture \
	csl_acq_code_read csl_acq_feed csl_acq_power csl_acq_detect csl_acq_post csl_acq_corr
# The acquisition correlators are laid out at a reduced size, which synthesis and
# the equivalence check both take from here
PNR_PARAMETERS_csl_acq_corr ?= HYPS=64
PNR_PARAMETERS_csl_acq ?= HYPS=64
# The slot delay at the depth it has in csl_track
PNR_PARAMETERS_csl_slot_delay ?= DEPTH=6
PNR_UNITS ?= $(PNR_WHOLE_UNITS) $(PNR_LOOP_PARTS) $(PNR_TRACK_PARTS) $(PNR_ACQ_PARTS) \
	$(PNR_TOP_PARTS) $(PNR_HOST_PARTS)
PNR_THREADS ?= 4
EQUIV_BUDGET ?= 1800
# The full design's check takes longer than a unit's. Its reset synchronizer
# drives every asynchronous clear, and eqcheck does not pair that flop under
# its control rule, so the rule is left out there
EQUIV_BUDGET_csl_baseband ?= 5400
EQUIV_OPTIONS_csl_baseband ?= --control-rule-off
LAYPNR ?= $(shell command -v laypnr)

ifeq ($(FLOW_HOME),)
$(error FLOW_HOME is not set, and the layout flow is found through it)
endif

# ORFS sees only its own variables: the platform's are exported by tools/synth.mk
# and would be added twice.
FLOW_MAKE = env -u MAKEFLAGS -u MAKELEVEL CSL_LAYOUT=1 CSL_RESET_TREE_BUILT=1 \
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_THREADS)

.PHONY: pnr
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  echo "=== layout of $$unit"; \
	  $(MAKE) --no-print-directory -f tools/layout.mk $(PNR_DIR)/$$unit/check.txt UNIT=$$unit \
	    || status=1; \
	done; \
	python3 tools/layout_check.py --summary $(PNR_DIR) --units "$(PNR_UNITS)"; \
	exit $$status

# Synthesis with the inner stages kept
$(PNR_DIR)/$(UNIT)/synth.done:
	$(MAKE) --no-print-directory -f tools/synth.mk synth BUILD=$(PNR_DIR)/$(UNIT) \
	  SYNTH_DIR=$(PNR_DIR)/$(UNIT)/synth SYNTH_TOPS=$(UNIT) SYNTH_REACH=0 SYNTH_STAGES=1 \
	  SYNTH_THREADS=$(PNR_THREADS) SYNTH_PARAMETERS="$(PNR_PARAMETERS_$(UNIT))"
	touch $@

# Floorplan to GDS, then the report of both corners
$(PNR_DIR)/$(UNIT)/flow.done: $(PNR_DIR)/$(UNIT)/synth.done
	mkdir -p $(PNR_DIR)/$(UNIT)/flow
	cd $(PNR_DIR)/$(UNIT)/flow && /usr/bin/time -f "flow seconds %e peak kbytes %M" -o ../flow_time.txt \
	  $(FLOW_MAKE) DESIGN_NAME=$(UNIT) SYNTH_NETLIST_FILES=$(PNR_DIR)/$(UNIT)/synth/$(UNIT)/netlist.v \
	  > ../flow.log 2>&1
	cd $(PNR_DIR)/$(UNIT)/flow && $(FLOW_MAKE) DESIGN_NAME=$(UNIT) \
	  SYNTH_NETLIST_FILES=$(PNR_DIR)/$(UNIT)/synth/$(UNIT)/netlist.v \
	  RUN_SCRIPT=$(CURDIR)/syn/layout_report.tcl run > ../report.log 2>&1
	touch $@

$(PNR_DIR)/$(UNIT)/equiv.txt: $(PNR_DIR)/$(UNIT)/flow.done
	python3 tools/equiv_run.py --unit $(UNIT) --dir $(PNR_DIR)/$(UNIT) --list rtl/csl_baseband.f \
	  --flow $(FLOW_HOME) --budget $(or $(EQUIV_BUDGET_$(UNIT)),$(EQUIV_BUDGET)) --threads $(PNR_THREADS) \
	  $(EQUIV_OPTIONS_$(UNIT)) \
	  --parameters "$(PNR_PARAMETERS_$(UNIT))"

$(PNR_DIR)/$(UNIT)/check.txt: $(PNR_DIR)/$(UNIT)/equiv.txt
	python3 tools/layout_check.py --unit $(UNIT) --dir $(PNR_DIR)/$(UNIT)
