# Lint, tests and the elaboration check of csl_baseband.
# The commands of the simulator and synthesis are in tools/flow.mk.

JOBS ?= 2
BUILD ?= build
TOP ?= csl_baseband
RTL_LIST ?= rtl/csl_baseband.f
SIM_LIST ?= rtl/csl_baseband_sim.f
UNITS ?=
TESTS ?=
RAM_SEED ?=
RUN_TIMEOUT ?= 900
LINT_WAIVERS = lint/waivers.vlt
# The synthesizable build is linted with the RAM macro models standing in for the macros
MACRO_MODELS = dv/macros/csl_macro_pkg.sv dv/macros/csl_sram_model.sv dv/macros/csl_regfile_model.sv \
	$(sort $(wildcard dv/macros/fakeram*.sv dv/macros/fakeregfile*.sv))

include tools/flow.mk

.PHONY: ci mutants header test-long lint lint-rtl lint-sim slang-rtl slang-sim lint-module test clean coverage formal

# Lint both shipped builds: the synthesizable one and the one with models and checkers
lint: lint-rtl lint-sim slang-rtl slang-sim header

# The register header must match the register tables of the interface document
header:
	python3 scripts/gen_regs.py --check

lint-rtl:
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module $(TOP) -f $(RTL_LIST) $(MACRO_MODELS) \
	  -Mdir $(BUILD)/lint/rtl

lint-sim:
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module $(TOP) -f $(SIM_LIST) -Mdir $(BUILD)/lint/sim

slang-rtl:
	slang --quiet -Werror --top $(TOP) -f $(RTL_LIST) $(MACRO_MODELS)

slang-sim:
	slang --quiet -Werror --top $(TOP) -f $(SIM_LIST)

# One module from a file list, for example:
#   make lint-module MODULE=csl_fifo LIST=dv/unit/common/files.f
# Verilator reports the warnings of every file in the list, not only those
# under MODULE, so a unit's own list gives the cleanest answer.
LIST ?= $(SIM_LIST)
lint-module:
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module $(MODULE) -f $(LIST) \
	  -Mdir $(BUILD)/lint/$(MODULE)
	slang --quiet -Werror --top $(MODULE) -f $(LIST)

# Unit tests under dv/unit and the top-level tests; UNITS=name runs only those units
test:
	python3 scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) --units "$(UNITS)" --tests "$(TESTS)" --ram-seed "$(RAM_SEED)" \
	  --run-timeout $(RUN_TIMEOUT) --sim "$(SIM_BUILD)" --sim-cpp "$(SIM_CPP)" --sim-sv "$(SIM_SV)"

# The tests of make ci, with line, branch and cover-point counters
# Small output files at low optimization, because the full design's C++ took over 20 minutes
# to compile at -O2 in large files
COV_BUILD = verilator -j $(JOBS) --assert -Wno-fatal --x-assign unique --x-initial unique \
	--coverage-line --coverage-user -CFLAGS -std=c++17 --output-split 3000 --output-split-cfuncs 3000 \
	-MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1
COV_DIR = $(BUILD)/coverage
coverage:
	rm -rf $(COV_DIR)/counts $(COV_DIR)/test_summary.txt
	status=0; \
	python3 scripts/run_tests.py --build $(COV_DIR) --jobs $(JOBS) --coverage $(COV_DIR)/counts \
	  --ram-seed "$(RAM_SEED)" --run-timeout $(RUN_TIMEOUT) --build-timeout 2400 --sim "$(COV_BUILD)" \
	  --sim-cpp "--cc --exe --build" --sim-sv "--binary --timing" || status=1; \
	python3 scripts/coverage.py --dir $(COV_DIR)/counts --exclusions dv/coverage/exclusions.txt \
	  --known dv/coverage/known_misses.txt --plan doc/verification.rst --report $(COV_DIR)/REPORT.txt \
	  || status=1; \
	exit $$status

# Proofs of dv/formal/proofs.txt, one line each; anything but PASS fails
formal:
	python3 scripts/formal.py --build $(BUILD) --jobs $(JOBS)

# Deliberate one-line faults of the units listed in dv/mutants/ci_units.txt,
# each applied to a copy of the tree and run against its test
MUTANT_UNITS ?= $(shell cat dv/mutants/ci_units.txt)
mutants:
	SIM_BUILD="$(SIM_BUILD)" SIM_CPP="$(SIM_CPP)" SIM_SV="$(SIM_SV)" \
	  python3 scripts/mutants.py run --jobs $(JOBS) --units $(MUTANT_UNITS)

# Long runs outside CI, up to ten hours each: 20 ms intervals and soaks, listed in dv/tests/tests_long.txt, and the
# unit runs of dv/tests/units_long.txt
# The top level is built in its own folder by Verilator with LONG_THREADS threads,
# because the simulator of make test runs one thread whatever it is given
LONG_THREADS ?= 4
LONG_SIM = verilator -j $(JOBS) --assert -Wno-fatal --x-assign unique --x-initial unique \
	-CFLAGS -std=c++17 -CFLAGS -O2 --output-split 20000
test-long:
	python3 scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) --no-units --list dv/tests/tests_long.txt \
	  --unit-list dv/tests/units_long.txt --top-folder tb_long --threads $(LONG_THREADS) \
	  --top-sim "$(LONG_SIM)" --build-timeout 3600 \
	  --tests "$(TESTS)" --run-timeout 36000 --sim "$(SIM_BUILD)" --sim-cpp "$(SIM_CPP)" --sim-sv "$(SIM_SV)"

# Every step runs, in this order, and the target fails if any of them failed
# The tests run in make coverage alone, to hold CI to its time on two cores
ci:
	@status=0; \
	for target in lint elab coverage formal mutants; do \
	  echo "=== make $$target"; start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k $$target || { echo "=== make $$target failed"; status=1; }; \
	  echo "=== make $$target took $$(( $$(date +%s) - start )) s"; \
	done; \
	echo "=== test results"; \
	cat $(COV_DIR)/test_summary.txt 2>/dev/null || echo "no test summary"; \
	exit $$status

clean:
	rm -rf $(BUILD)

# Synthesis of each unit and of the full design, with its report in $(BUILD)/synth/REPORT.md
.PHONY: synth
synth:
	$(MAKE) --no-print-directory -f tools/synth.mk synth BUILD=$(BUILD) RTL_LIST=$(RTL_LIST)

# Layout of each unit to GDS with the routed netlist proved against the RTL, outside CI
.PHONY: pnr gate
pnr:
	$(MAKE) --no-print-directory -f tools/layout.mk pnr BUILD=$(BUILD)

# Synthesized netlist in the simulator from unknown values, outside CI
gate:
	$(MAKE) --no-print-directory -f tools/gate.mk gate BUILD=$(BUILD) JOBS=$(JOBS)
