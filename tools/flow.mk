# Commands of the simulator (Poppy) and synthesis (gatesyn), included by the
# Makefile at the root. JOBS, BUILD, TOP and RTL_LIST come from there.

# Simulation: Verilator's options through the simulator's own front end
SIM_BUILD = poppy verilate -j $(JOBS) --assert -Wno-fatal --x-assign unique --x-initial unique \
	-CFLAGS -std=c++17 -CFLAGS -O2
SIM_CPP = --cc --exe --build
SIM_SV = --binary --timing

# Elaboration check: chip rules, no latches, macros as empty black boxes
ELAB_DIR = $(BUILD)/elab
ELAB_MACROS = $(sort $(wildcard dv/macros/fakeram*.sv dv/macros/fakeregfile*.sv))

.PHONY: elab
elab:
	@rm -rf $(ELAB_DIR)
	@mkdir -p $(ELAB_DIR)/lists
	@for model in $(ELAB_MACROS); do \
	  sed -n '/^module/,/^);/p' $$model; echo endmodule; \
	done > $(ELAB_DIR)/macros_blackbox.sv
	gatesyn lint --top $(TOP) --rules chip --no-latches \
	  --ours $(ELAB_DIR)/macros_blackbox.sv --empty-blackboxes \
	  --lists $(ELAB_DIR)/lists/ -f $(RTL_LIST) > $(ELAB_DIR)/lint.log 2>&1; \
	  echo $$? > $(ELAB_DIR)/lint.rc
	python3 tools/elab_check.py --log $(ELAB_DIR)/lint.log --rc $(ELAB_DIR)/lint.rc \
	  --lists $(ELAB_DIR)/lists --waivers tools/elab_waivers.txt
