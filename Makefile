TOP    := mxu_top
FILES  := rtl/mxu.f
BUILD  ?= build

# SHIPPED BUILDS
# Each entry is an array size, applied as ROWS = COLS.
SIZES      := 16 4 2
ELAB_SIZES ?= 4 2

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

.PHONY: all ci ci_checks lint test coverage coverage_top coverage_runs elab model mutants synth \
  formal gl pnr arr_full clean att_lint att_test att_elab att_synth att_mutants att_gl

all: ci

# Under make -j the targets run side by side, and the jobs inside coverage, formal and
# mutants share the same job slots. The proofs start once the top-level bench is built,
# because their long tasks would hold most of the slots through its C++ compile. The
# coverage runs then take that build. .WAIT needs GNU make 4.4.
ci: lint elab mutants ci_checks att_lint att_elab att_test att_mutants
ci_checks: coverage_top .WAIT coverage_runs formal

# LINT
lint:
	@for size in $(SIZES); do \
	  echo "lint: verilator ROWS=COLS=$$size"; \
	  $(VERILATOR) --lint-only -Wall -Mdir $(BUILD)/lint --top-module $(TOP) -GROWS=$$size -GCOLS=$$size -f $(FILES) || exit 1; \
	  echo "lint: slang ROWS=COLS=$$size"; \
	  $(SLANG) -q -Werror --top $(TOP) -G ROWS=$$size -G COLS=$$size -f $(FILES) || exit 1; \
	done
	@echo "lint: clean"

# TESTS
test:
	+bash dv/scripts/run_tests.sh $(BUILD)/test

# COVERAGE
# The runs of make test with line and user coverage. Fails below 90% of the lines or branches of rtl/.
coverage:
	+COVERAGE=1 bash dv/scripts/run_tests.sh $(BUILD)/coverage

coverage_top:
	+COVERAGE=1 STEPS=top bash dv/scripts/run_tests.sh $(BUILD)/coverage

coverage_runs:
	+COVERAGE=1 STEPS=run bash dv/scripts/run_tests.sh $(BUILD)/coverage

# ELABORATION CHECKS
# Any Yosys warning fails, and so does an x constant left in the cleaned netlist.
elab:
	@mkdir -p $(BUILD)/elab
	@for size in $(ELAB_SIZES); do \
	  stem=$(BUILD)/elab/elab_$$size; \
	  echo "elab: yosys ROWS=COLS=$$size"; \
	  $(YOSYS) -q -l $$stem.log \
	    -p "read_slang --top $(TOP) -G ROWS=$$size -G COLS=$$size -f $(FILES)" \
	    -p "script syn/elab.ys" \
	    -p "write_rtlil $$stem.il" \
	    || { tail -n 20 $$stem.log; exit 1; }; \
	  ! grep 'Warning:' $$stem.log || exit 1; \
	  ! grep -nE "^  connect .*[0-9]+'[01xz]*[xz]" $$stem.il || { echo "elab: undriven bits in $$stem.il"; exit 1; }; \
	done
	@echo "elab: clean"

# PROTOCOL MODELS
model:
	bash model/run.sh $(BUILD)/model

# MUTANTS
# A subset runs with MUTANTS="m01 m02". MUTANT_SIZE sets the array of the unit builds.
mutants:
	+bash dv/mutants/run.sh $(BUILD)/mutants $(MUTANTS)

# FORMAL
# PROOFS selects tasks, for example PROOFS="seq:queue_prove arr:cell00".
formal:
	+bash dv/formal/run.sh $(BUILD)/formal $(PROOFS)

# SYNTHESIS AND TIMING
# Both blocks at full size, ASAP7 slow corner, before placement. The engine runs even when
# the MXU's run fails, and the target fails when either does.
SYNTH_JOBS ?= 4
synth:
	@mkdir -p $(BUILD)/synth && rm -f $(BUILD)/synth/failed
	bash syn/synth/run.sh $(BUILD)/synth/run $(SYNTH_JOBS) || echo mxu >> $(BUILD)/synth/failed
	$(MAKE) --no-print-directory att_synth || echo att >> $(BUILD)/synth/failed
	@if [ -e $(BUILD)/synth/failed ]; then echo "synth: failed: $$(cat $(BUILD)/synth/failed)"; exit 1; fi

# The attention engine alone, with the score cell and the PV lane timed alone.
att_synth:
	BLOCK=att bash syn/synth/run.sh $(BUILD)/synth/att $(SYNTH_JOBS)

# GATE-LEVEL CHECK
# The 4x4 netlist from unknown state in Icarus. GL_STEPS=sim reuses the last netlist,
# and GL_STEPS=rtl runs the same testbench on the RTL in Verilator.
GL_SIZE  ?= 4
GL_STEPS ?= synth sim
gl:
	bash syn/gl/run.sh $(BUILD)/gl/size_$(GL_SIZE) $(GL_SIZE) "$(GL_STEPS)"

# The engine at full size with one two-page command, on the same steps.
att_gl:
	BLOCK=att bash syn/gl/run.sh $(BUILD)/gl/att "" "$(GL_STEPS)"

# LAYOUT
# Both blocks unit by unit, the MXU at a 4x4 array and the engine at full size, PNR_JOBS
# units at once with MXU_CORES cores each and within the memory that syn/pnr/run.sh allows:
# the longest first, each leaf ahead of the unit that places it, and the engine's two
# largest parents last. Every unit is laid out again, and the target fails unless every unit
# passes and has a passing record of the tree. make gl and make att_gl run after the layouts
# whatever their result, and their failures fail the target too.
PNR_UNITS ?= mxu_ldst:4 mxu_pe:4 mxu_res_lane:4 mxu_arr:4 mxu_res:4 mxu_unpk:4 mxu_seq:4 \
  mxu_trf:4 mxu_csr:4 mxu_att_pv_lane mxu_att_out_lane mxu_att_qk_cell mxu_att_smx mxu_att_mem \
  mxu_att_walk mxu_att_kvb mxu_att_cmd mxu_att_csr mxu_att_out mxu_att_pv mxu_att_qk
PNR_JOBS ?= 3
pnr:
	@mkdir -p $(BUILD)/pnr && rm -f $(BUILD)/pnr/failed
	PNR_JOBS=$(PNR_JOBS) bash syn/pnr/run.sh $(BUILD)/pnr $(PNR_UNITS) || echo layout >> $(BUILD)/pnr/failed
	$(MAKE) --no-print-directory gl || echo gl >> $(BUILD)/pnr/failed
	$(MAKE) --no-print-directory att_gl || echo att_gl >> $(BUILD)/pnr/failed
	@if [ -e $(BUILD)/pnr/failed ]; then echo "pnr: failed: $$(cat $(BUILD)/pnr/failed)"; exit 1; fi

# FULL-SIZE ARRAY
# mxu_arr at 16x16 through global routing, for its wire figures. It takes the mxu_pe
# abstract of the last make pnr, or lays out mxu_pe first when there is none.
ARR_FULL_UNITS ?= $(if $(filter passed,$(shell cat $(BUILD)/pnr/mxu_pe/status 2>/dev/null)),,mxu_pe:4) mxu_arr:16
arr_full:
	PNR_JOBS=1 PNR_STOP=grt bash syn/pnr/run.sh $(BUILD)/pnr $(ARR_FULL_UNITS)

# ATTENTION ENGINE
# The engine builds from its own file list, without the MXU's top.
ATT_TOP   := mxu_att_top
ATT_FILES := rtl/mxu_att.f

att_lint:
	@echo "att lint: verilator"
	@$(VERILATOR) --lint-only -Wall -Mdir $(BUILD)/att_lint --top-module $(ATT_TOP) -f $(ATT_FILES)
	@echo "att lint: slang"
	@$(SLANG) -q -Werror --top $(ATT_TOP) -f $(ATT_FILES)
	@echo "att lint: clean"

att_test:
	+BLOCK=att bash dv/scripts/run_tests.sh $(BUILD)/att_test

# The engine's rows of dv/mutants/att_mutants.tsv against their benches and tests.
att_mutants:
	+BLOCK=att bash dv/mutants/run.sh $(BUILD)/att_mutants $(MUTANTS)

att_elab:
	@mkdir -p $(BUILD)/att_elab
	@stem=$(BUILD)/att_elab/elab; \
	echo "att elab: yosys"; \
	$(YOSYS) -q -l $$stem.log \
	  -p "read_slang --top $(ATT_TOP) -f $(ATT_FILES)" \
	  -p "script syn/elab.ys" \
	  -p "write_rtlil $$stem.il" \
	  || { tail -n 20 $$stem.log; exit 1; }; \
	! grep 'Warning:' $$stem.log || exit 1; \
	! grep -nE "^  connect .*[0-9]+'[01xz]*[xz]" $$stem.il || { echo "att elab: undriven bits in $$stem.il"; exit 1; }
	@echo "att elab: clean"

clean:
	rm -rf $(BUILD)
