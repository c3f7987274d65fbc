# Kingsville-EIS build and checks. Tool commands live in tools/tools.mk.

SHELL    := /bin/bash
BUILD    ?= build
# One job per core this process may run on, fewer where a cgroup quota allows less.
JOBS     ?= $(shell $(PYTHON) scripts/cores.py)
TOP      := kv_eis
RTL_F    := rtl/kv_eis.f
PYTHON   ?= python3
TESTS    ?= $(sort $(wildcard dv/unit/*/tests.list)) dv/model/tests.list dv/top/tests.list

include tools/tools.mk


.PHONY: frames all check lint lint-verilator lint-slang test regress header-test elab coverage formal mutants synth pnr clean

all: check

check: lint elab test regress mutants formal coverage

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall lint/waivers.vlt -f $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall lint/waivers.vlt -DKV_MACROS -f $(RTL_F) -f syn/macro_models.f --top-module $(TOP)

lint-slang:
	slang -q --top $(TOP) -f $(RTL_F)
	slang -q --top $(TOP) -DKV_MACROS -f $(RTL_F) -f syn/macro_models.f

# TESTS
FRAME_CASES := $(wildcard dv/tests/cases/src_*.txt)
FRAMES      := $(patsubst dv/tests/cases/%.txt,build/frames/%/meta.txt,$(FRAME_CASES))

frames: $(FRAMES)

build/frames/%/meta.txt: dv/tests/cases/%.txt dv/scripts/gen_frames.py
	$(PYTHON) dv/scripts/gen_frames.py $< $(dir $@)

SCIPY_PYTHON ?= /usr/bin/python3

test: header-test frames
	mkdir -p build/trace
	$(PYTHON) tools/run_tests.py --build $(BUILD)/test --jobs $(JOBS) \
	  --known dv/known_failures.list $(TESTS)
	$(SCIPY_PYTHON) dv/unit/orient/check_orientation.py build/trace/orient_accuracy.txt
	$(SCIPY_PYTHON) dv/scripts/check_resample.py build/pixel_dump.txt
	$(SCIPY_PYTHON) dv/scripts/check_orient.py build/orient_dump.txt
	$(SCIPY_PYTHON) dv/scripts/check_lens.py build/lens_dump.txt
	$(SCIPY_PYTHON) dv/scripts/check_extrap.py build/extrap_dump.txt
	$(SCIPY_PYTHON) dv/scripts/check_extrap.py build/trace/extrap_top_ll_pan.txt build/trace/extrap_top_ll_shake.txt

# LONGER REGRESSION
# More seeds of the random set-ups and the cover-point cases, outside the CI time.
regress: frames
	mkdir -p build/trace
	$(PYTHON) tools/run_tests.py --build $(BUILD)/regress --jobs $(JOBS) \
	  --known dv/known_failures.list dv/top/regress.list

# PRODUCT LOAD
# Product-size frames and runs of millions of cycles, too long for CI.
PRODUCT_FRAMES := build/frames/product_p010_4608/meta.txt

.PHONY: product

product: frames $(PRODUCT_FRAMES)
	$(PYTHON) tools/run_tests.py --build $(BUILD)/product --jobs 2 --timeout 14400 dv/top/product.list

header-test:
	mkdir -p $(BUILD)/sw
	gcc -std=c11 -Wall -Wextra -Werror -Isw sw/test/test_regs_header.c -o $(BUILD)/sw/test_regs_header
	$(BUILD)/sw/test_regs_header

# ELABORATION
elab:
	$(ELAB_CMD) -f $(RTL_F)

# COVERAGE, FORMAL, MUTANTS
# COVERAGE_SELECT is a regular expression of test names for a partial run, whose figures then
# cover only those tests.
COVERAGE_TESTS  ?= $(TESTS) dv/top/regress.list
COVERAGE_SELECT ?=

coverage: frames
	mkdir -p build/trace
	$(PYTHON) scripts/coverage.py --build $(BUILD)/coverage --jobs $(JOBS) \
	  --known dv/known_failures.list $(if $(COVERAGE_SELECT),--select '$(COVERAGE_SELECT)') \
	  $(COVERAGE_TESTS)

formal:
	$(PYTHON) scripts/formal.py --build $(BUILD)/formal --jobs $(JOBS) --timeout 360 formal/*/*.sby

# A row may name a top-level test, which reads the generated frames.
mutants: frames
	$(PYTHON) tools/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS) --table dv/mutants.tsv

# IMPLEMENTATION
# Layout and equivalence run unit by unit, smallest first, because the engine is too large
# for one layout. DESIGN=<unit> runs one of them.
UNITS = kv_reset_sync kv_imu_ingress kv_axi_rd kv_sched kv_writer kv_regs kv_smoother \
        kv_planner kv_orient kv_coord kv_mesh kv_cache kv_resampler
IMPL  = $(MAKE) -f tools/impl.mk BUILD=$(abspath $(BUILD))

.PHONY: equiv gate

synth:
	$(IMPL) synth

pnr equiv:
ifdef DESIGN
	$(IMPL) $@
else
	status=0; for unit in $(UNITS); do $(IMPL) $@ DESIGN=$$unit || status=1; done; \
	  $(PYTHON) scripts/pnr_report.py --equivalence $(abspath $(BUILD))/eq \
	    $(addprefix $(abspath $(BUILD))/pnr/,$(UNITS)) > $(BUILD)/pnr/summary.tsv || status=1; \
	  cat $(BUILD)/pnr/summary.tsv; exit $$status
endif

gate: frames
	$(IMPL) gate

clean:
	rm -rf $(BUILD)
