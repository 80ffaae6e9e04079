# Gate-level runs of the synthesized netlist in Poppy, run by make gate

BUILD ?= build
JOBS ?= 2
GATE_TOP ?= csl_baseband
GATE_TESTS ?= reg_reset_values reg_access
GATE_DIR = $(abspath $(BUILD))/gate
GATE_NETLIST ?= $(abspath $(BUILD))/synth/$(GATE_TOP)/netlist.v
GATE_TIMEOUT ?= 3600

ifeq ($(FLOW_HOME),)
$(error FLOW_HOME is not set, and the cell models are found through it)
endif

CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(sort $(wildcard $(CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v))
MACRO_MODELS = dv/macros/csl_macro_pkg.sv dv/macros/csl_sram_model.sv dv/macros/csl_regfile_model.sv \
	$(sort $(wildcard dv/macros/fakeram*.sv dv/macros/fakeregfile*.sv))
TB_SOURCES = $(sort $(wildcard dv/tb/*.cpp dv/model/*.cpp dv/siggen/*.cpp dv/tests/*.cpp))
TB_INCLUDES = $(foreach folder,include dv/tb dv/model dv/siggen dv/tests,-CFLAGS -I$(CURDIR)/$(folder))

.PHONY: gate gate-tests gate-xcheck gate-ports
gate: gate-tests gate-xcheck gate-ports

# Top-level tests through the C++ harness, two-state
gate-tests:
	@test -f $(GATE_NETLIST) || { echo "no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	mkdir -p $(GATE_DIR)/tb
	/usr/bin/time -f "build seconds %e" -o $(GATE_DIR)/tb/build_time.txt \
	  timeout $(GATE_TIMEOUT) poppy verilate -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -CFLAGS -std=c++17 -CFLAGS -O1 --cc --exe --build --top-module $(GATE_TOP) \
	  -Mdir $(GATE_DIR)/tb -o csl_tb $(TB_INCLUDES) \
	  $(GATE_NETLIST) $(CELL_MODELS) $(MACRO_MODELS) $(TB_SOURCES) > $(GATE_DIR)/tb/build.log 2>&1
	@status=0; for test in $(GATE_TESTS); do \
	  /usr/bin/time -f "$$test seconds %e" -a -o $(GATE_DIR)/tb/run_time.txt \
	    timeout $(GATE_TIMEOUT) $(GATE_DIR)/tb/csl_tb --test $$test > $(GATE_DIR)/tb/$$test.log 2>&1; \
	  rc=$$?; echo "$$test exit $$rc"; [ $$rc -eq 0 ] || status=1; \
	done; exit $$status

# Four-state run from unknown values: control outputs known after reset
gate-xcheck:
	@test -f $(GATE_NETLIST) || { echo "no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	mkdir -p $(GATE_DIR)/xcheck
	cd $(GATE_DIR)/xcheck && /usr/bin/time -f "xcheck seconds %e" -o time.txt \
	  timeout $(GATE_TIMEOUT) poppy sim -nospecify --top csl_gate_xcheck \
	  $(CURDIR)/rtl/csl_pkg.sv $(GATE_NETLIST) $(CELL_MODELS) $(addprefix $(CURDIR)/,$(MACRO_MODELS)) \
	  $(CURDIR)/dv/gate/csl_gate_xcheck.sv > run.log 2>&1
	grep "^xcheck" $(GATE_DIR)/xcheck/run.log

# Ports that must come from a flop, through at most one buffer or inverter
GATE_FLOP_PORTS ?= irq
GATE_FLOP_CELLS = ^(ASYNC_)?S?DFF
GATE_SINGLE_CELLS = ^(BUF|HB[0-9]|INV|CKINV)
gate-ports:
	@test -f $(GATE_NETLIST) || { echo "no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	mkdir -p $(GATE_DIR)
	@python3 scripts/port_from_flop.py $(GATE_NETLIST) --top $(GATE_TOP) $(addprefix --port ,$(GATE_FLOP_PORTS)) \
	  --cells $(CELL_MODELS) $(MACRO_MODELS) --flop '$(GATE_FLOP_CELLS)' --single '$(GATE_SINGLE_CELLS)' \
	  > $(GATE_DIR)/ports.txt; status=$$?; cat $(GATE_DIR)/ports.txt; exit $$status
