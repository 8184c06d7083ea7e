# Stralsund-CNI build, lint, test and sign-off targets.

PYTHON ?= python3
BUILDS ?= cache spm mem
TOP_cache := scn_cache_top
TOP_spm := scn_spm_top
TOP_mem := scn_mem_top
# The memory tile has its own macro models and checkers
SIM_cache := sim
SIM_spm := sim
SIM_mem := mem_sim
MODELS_mem := rtl/ram/model/fakeregfile_128x64.sv
BUILD_DIR := build
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

.PHONY: all lint lint-verilator lint-slang test test-models test-run test-slow elab coverage formal model mutants mutants-ci synth pnr gates format clean

all: lint test elab

# LINT
SOURCES = -F rtl/$(1).f -F rtl/$(SIM_$(1)).f -F rtl/$(1)_check.f

lint: lint-verilator lint-slang

lint-verilator:
	$(foreach build,$(BUILDS),verilator --lint-only -Wall rtl/lint/waivers.vlt $(call SOURCES,$(build)) --top-module $(TOP_$(build)) &&) true

lint-slang:
	$(foreach build,$(BUILDS),slang -q --error-limit=50 $(call SOURCES,$(build)) --top $(TOP_$(build)) &&) true

# SIMULATION
# Every run of make test records coverage for make coverage, which costs about a tenth more time. The first
# pass (test-models) builds each distinct model once, the four-tile builds first, with the C++ jobs of all
# builds drawn from one job server. The second pass (test-run) runs the tests, handed out one at a time with
# the longest first. A failed build is left to the second pass, which builds it again and fails its tests.
TEST_ARGS = -q -n $(JOBS) --dist load --maxschedchunk 1 -m "not slow" -p no:cacheprovider

test:
	$(MAKE) test-models
	$(MAKE) test-run

test-models:
	rm -rf $(BUILD_DIR)/coverage
	-SCN_COVERAGE=1 SCN_BUILD_ONLY=1 $(PYTHON) -m pytest $(TEST_ARGS) dv/unit dv/top dv/system dv/home

test-run:
	SCN_COVERAGE=1 $(PYTHON) -m pytest $(TEST_ARGS) --durations=15 dv

# Spread by test rather than by file, so the seeds of one file run on several workers.
test-slow:
	$(PYTHON) -m pytest -q -n $(JOBS) --dist load -m slow -rfExX --durations=0 dv

# ELABORATION CHECKS
# Fails on a latch, a combinational loop, an undriven or a multiply driven net.
ELAB = read_slang -F rtl/$(1).f -F rtl/models.f $(MODELS_$(1)) --top $(TOP_$(1)); hierarchy -check -top $(TOP_$(1)); \
	proc; flatten; opt_clean; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; check -assert

elab:
	@mkdir -p $(BUILD_DIR)/elab
	$(foreach build,$(BUILDS),yosys -q -l $(BUILD_DIR)/elab/$(build).log -p '$(call ELAB,$(build))' &&) true

# COVERAGE
# Reports the data of the last make test; fails when it is missing.
coverage:
	$(PYTHON) scripts/coverage.py --data $(BUILD_DIR)/coverage

# FORMAL
formal:
	$(PYTHON) scripts/formal.py --out $(BUILD_DIR)/formal

# PROTOCOL MODELS (outside CI)
include model/model.mk

# PLANTED FAULTS
mutants-ci:
	$(PYTHON) scripts/mutants.py run --ci

mutants:
	$(PYTHON) scripts/mutants.py run

# SIGN-OFF (outside CI)
synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

gates:
	$(MAKE) -f syn/gates.mk gates

format:
	verible-verilog-format --inplace $$(git ls-files '*.sv')

clean:
	rm -rf $(BUILD_DIR)
