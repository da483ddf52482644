TOP    := mxu_top
FILES  := rtl/mxu.f
BUILD  ?= build
NPROC  := $(shell nproc)

# SHIPPED BUILDS
# Each entry is an array size, applied as ROWS = COLS.
SIZES      := 16 4
ELAB_SIZES ?= 4 16

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

.PHONY: all ci lint test elab model mutants clean

all: ci

ci: lint test elab

# LINT
lint:
	@for size in $(SIZES); do \
	  echo "lint: verilator ROWS=COLS=$$size"; \
	  $(VERILATOR) --lint-only -Wall --top-module $(TOP) -GROWS=$$size -GCOLS=$$size -f $(FILES) || exit 1; \
	  echo "lint: slang ROWS=COLS=$$size"; \
	  $(SLANG) -q -Wextra -Werror --top $(TOP) -G ROWS=$$size -G COLS=$$size -f $(FILES) || exit 1; \
	done
	@echo "lint: clean"

# TESTS
test:
	bash dv/scripts/run_tests.sh $(BUILD)/test

# ELABORATION CHECKS
elab:
	@mkdir -p $(BUILD)/elab
	@for size in $(ELAB_SIZES); do \
	  echo "elab: yosys ROWS=COLS=$$size"; \
	  $(YOSYS) -q -l $(BUILD)/elab/elab_$$size.log \
	    -p "read_slang --top $(TOP) -G ROWS=$$size -G COLS=$$size -f $(FILES); script syn/elab.ys" \
	    || { tail -n 20 $(BUILD)/elab/elab_$$size.log; exit 1; }; \
	done
	@echo "elab: clean"

# PROTOCOL MODELS
model:
	bash model/run.sh

# MUTANTS
mutants:
	bash dv/mutants/run.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
