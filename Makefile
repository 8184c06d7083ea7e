# Stralsund-CNI build, lint, test and sign-off targets.

PYTHON ?= python3
BUILDS ?= cache
TOP_cache := scn_cache_top
TOP_spm := scn_spm_top
BUILD_DIR := build
export TMPDIR ?= /tmp

.PHONY: all lint lint-verilator lint-slang test test-slow elab model mutants mutants-ci synth pnr format clean

all: lint test elab

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "verilator -Wall: $$build"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -F rtl/$$build.f --top-module $(TOP_$$build) || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "slang: $$build"; \
	  slang -q --error-limit=50 -F rtl/$$build.f --top $(TOP_$$build) || exit 1; \
	done

# SIMULATION
test:
	$(PYTHON) -m pytest -q -m "not slow" dv

test-slow:
	$(PYTHON) -m pytest -q -m slow dv

# ELABORATION CHECKS
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for build in $(BUILDS); do \
	  echo "yosys elaboration: $$build"; \
	  yosys -q -l $(BUILD_DIR)/elab/$$build.log -p "read_slang -F rtl/$$build.f -F rtl/models.f --top $(TOP_$$build); \
	    hierarchy -check -top $(TOP_$$build); proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert" || exit 1; \
	done

# PROTOCOL MODELS (outside CI)
-include model/model.mk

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

format:
	verible-verilog-format --inplace $$(git ls-files '*.sv')

clean:
	rm -rf $(BUILD_DIR)
