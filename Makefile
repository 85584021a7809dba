# gaur-xpf build and test targets

include tools/tools.mk
include tools/pnr.mk

BUILDS       := large small
BUILD_DIR    := build
JOBS         ?= $(shell nproc)
TEST_ONLY    ?=
MUTANTS_ONLY ?=
UNIT         ?=

# Start the longest test first, so that it does not finish last
TEST_FIRST   ?= top_doclimit_full
export SIM_TEMPLATE SIM_RANDOM_STATE

.PHONY: all lint lint-verilator lint-slang test elab synth pnr formal mutants mutants-draw coverage clean

all: lint test elab

# Lint every shipped build with Verilator and slang
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint: Verilator, $$build build"; \
	  verilator --lint-only -Wall --top-module gx_xpf dv/lint/waivers.vlt \
	    -f rtl/gx_$$build.f -f rtl/ram/models.f || exit 1; \
	done
	@echo "lint: Verilator clean on $(BUILDS)"

lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint: slang, $$build build"; \
	  slang --quiet --top gx_xpf -f rtl/gx_$$build.f -f rtl/ram/models.f || exit 1; \
	done
	@echo "lint: slang clean on $(BUILDS)"

# Unit and top-level tests, directed and random on fixed seeds
test:
	python3 dv/regress.py --jobs $(JOBS) --only '$(TEST_ONLY)' --first '$(TEST_FIRST)'

# Synthesis reads the whole design and refuses latches, loops and bad nets
elab:
	@for build in $(BUILDS); do \
	  echo "elab: $$build build"; \
	  $(ELAB_CMD) $(ELAB_TOP_OPT) gx_xpf \
	    $(foreach model,$(shell cat rtl/ram/models.f),$(ELAB_OURS_OPT) $(model)) \
	    -f rtl/gx_$$build.f || exit 1; \
	done
	@echo "elab: no latch, loop, undriven or multiply driven net in $(BUILDS)"

# Full-size synthesis and timing of the large build, and the lexer alone
synth:
	$(SYNTH_CMD) large gx_xpf $(BUILD_DIR)/synth
	$(SYNTH_CMD) large gx_lex $(BUILD_DIR)/synth
	python3 syn/report_synth.py

# Line and branch coverage of the RTL under Verilator, and the test plan's cover points
coverage:
	python3 dv/coverage/run_coverage.py --jobs $(JOBS) --first '$(TEST_FIRST)'

# Proofs of the properties that simulation misses most easily
formal:
	python3 dv/formal/run_formal.py

# Layout of the small build, unit by unit because it passes 40,000 cells
pnr:
	python3 syn/pnr/run_pnr.py --build small --jobs 4

# Planted one-line faults, each run against the test named in its row
mutants:
	python3 dv/mutants/run_mutants.py --jobs $(JOBS) --only '$(MUTANTS_ONLY)'

# Replace retired planted faults, of the units in UNIT or of every unit
mutants-draw:
	python3 dv/mutants/draw_mutants.py $(foreach unit,$(UNIT),--unit $(unit))

clean:
	rm -rf $(BUILD_DIR)
