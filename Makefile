# gaur-xpf build and test targets

include tools/tools.mk
include tools/pnr.mk

BUILDS       := large small
LINT_BUILDS  := $(BUILDS) large_pnr
BUILD_DIR    := build
JOBS         ?= $(shell nproc)
TEST_ONLY    ?=
MUTANTS_ONLY ?=
UNIT         ?=

# Start the longest test first, so that it does not finish last
TEST_FIRST   ?= top_doclimit
export SIM_TEMPLATE SIM_RANDOM_STATE

.PHONY: all lint lint-verilator lint-slang test elab synth pnr formal mutants mutants-draw coverage clean

all: lint test elab

# Lint every shipped build with Verilator and slang
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(LINT_BUILDS); do \
	  echo "lint: Verilator, $$build build"; \
	  verilator --lint-only -Wall --top-module gx_xpf dv/lint/waivers.vlt \
	    -f rtl/gx_$$build.f -f rtl/ram/models.f || exit 1; \
	done
	@echo "lint: Verilator clean on $(LINT_BUILDS)"

lint-slang:
	@for build in $(LINT_BUILDS); do \
	  echo "lint: slang, $$build build"; \
	  slang --quiet --top gx_xpf -f rtl/gx_$$build.f -f rtl/ram/models.f || exit 1; \
	done
	@echo "lint: slang clean on $(LINT_BUILDS)"

# Unit and top-level tests, directed and random on fixed seeds
test:
	@mkdir -p $(BUILD_DIR)
	cc -std=c99 -Wall -Wextra -Werror -O2 -o $(BUILD_DIR)/regs_check dv/unit/csr/regs_check.c
	$(BUILD_DIR)/regs_check
	python3 dv/regress.py --jobs $(JOBS) --only '$(TEST_ONLY)' --first '$(TEST_FIRST)'

# Synthesis reads the whole design and refuses latches, loops and bad nets
elab:
	@for build in $(LINT_BUILDS); do \
	  echo "elab: $$build build"; \
	  $(ELAB_CMD) $(ELAB_TOP_OPT) gx_xpf \
	    $(foreach model,$(shell cat rtl/ram/models.f),$(ELAB_OURS_OPT) $(model)) \
	    -f rtl/gx_$$build.f || exit 1; \
	done
	@echo "elab: no latch, loop, undriven or multiply driven net in $(LINT_BUILDS)"

# Full-size synthesis and timing of the large build, whole and unit by unit
SYNTH_BLOCKS := gx_xpf gx_ing gx_lex gx_sym gx_prd gx_nfa gx_stk gx_res gx_csr
synth:
	@mkdir -p $(BUILD_DIR)/synth
	@for block in $(SYNTH_BLOCKS); do \
	  echo "synth: $$block, large build"; \
	  $(SYNTH_CMD) large $$block $(BUILD_DIR)/synth > $(BUILD_DIR)/synth_$$block.log 2>&1 || \
	    { echo "synth: $$block failed, log $(BUILD_DIR)/synth_$$block.log"; exit 1; }; \
	done
	python3 syn/report_synth.py $(BUILD_DIR)/synth large

# Line and branch coverage of the RTL under Verilator, and the test plan's cover points.
# COVERAGE_FIRST names the longest runs under coverage, longest first.
COVERAGE_FIRST ?= top_doclimit|top_random_full_large|top_random_wf_large|top_dedup_wrap_large|top_pred_random_large|top_malformed_large
coverage:
	python3 dv/coverage/run_coverage.py --jobs $(JOBS) --first '$(COVERAGE_FIRST)'

# Proofs of the properties that simulation misses most easily, JOBS proofs at a time
formal:
	python3 dv/formal/run_formal.py --jobs $(JOBS)

# Layout of the small build whole, and of the large build at reduced sizes
# whole or, past 40,000 cells, unit by unit (PNR_BUILD=large_pnr)
PNR_BUILD ?= small
PNR_UNITS ?=
pnr:
	python3 syn/pnr/run_pnr.py --build $(PNR_BUILD) --cores 4 --units '$(PNR_UNITS)' \
	  $(if $(filter large_pnr,$(PNR_BUILD)),--split-above 40000)

# Planted one-line faults, each run against the test named in its row
mutants:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS) --only '$(MUTANTS_ONLY)'

# Replace retired planted faults, of the units in UNIT or of every unit
mutants-draw:
	python3 dv/mutants/draw_mutants.py $(foreach unit,$(UNIT),--unit $(unit))

clean:
	rm -rf $(BUILD_DIR)
