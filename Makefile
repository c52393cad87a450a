SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

BUILD ?= build
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

# DESIGN
TOP := fb_home_slice
BUILDS := large small  # file lists rtl/fb_<build>.f
MACRO_LIST := rtl/fb_macros_sim.f
MACRO_MODELS = $(shell test -f $(MACRO_LIST) && grep -v -e '^\s*$$' -e '^\s*//' $(MACRO_LIST))
MACRO_NAMES = $(basename $(notdir $(MACRO_MODELS)))
MACRO_FILES = $(if $(wildcard $(MACRO_LIST)),-f $(MACRO_LIST))

# TESTS
UNITS := sharer_enc migratory secded atomic_alu sf_pipe tracker mem_if snoop link
TEST_TIMEOUT ?= 300
# ONLY narrows a run to the tests whose names match a regular expression
ONLY ?=
# Two slices linked back to back run as a bench of their own
TWO_SLICE_BENCH := two:tb_two_slice:dv/tb2/tb_two.f:dv/tests/two_tests.txt:dv/tb2/*.c
RUN_TESTS = python3 scripts/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --units '$(UNITS)' \
  --bench '$(TWO_SLICE_BENCH)' $(if $(ONLY),--only '$(ONLY)')

# Verilator builds every testbench too, for coverage
VERILATOR_BUILD := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -O1 -j $(JOBS) --top-module {top} -Mdir {dir} -o sim {sources}
VERILATOR_RUN := {dir}/sim +verilator+seed+{seed} +verilator+rand+reset+2 +verilator+error+limit+100 {plusargs}

# A test line with +initial=zeros or +initial=ones starts every register and memory at that value
VERILATOR_INITIAL := --initial zeros=+verilator+rand+reset+0 --initial ones=+verilator+rand+reset+1

include dv/coverage/coverage.mk
include formal/formal.mk

.PHONY: help versions lint elab test test-verilator model coverage formal mutants synth pnr clean

help:
	@echo "targets: lint elab test test-verilator model model-bites mutants versions coverage formal synth synth-unit pnr pnr-unit gate-test"

versions:
	@$(TOOL_VERSIONS)

# LINT
# Units outside the slice's hierarchy are linted as tops of their own. All runs go in parallel, and
# every log is shown, so that one report holds all that fails.
LINT_TOPS := $(TOP) fb_link
lint:
	@mkdir -p $(BUILD)/lint
	@rm -f $(BUILD)/lint/*.rc
	@for build in $(BUILDS); do \
	  for top in $(LINT_TOPS); do \
	    ( rc=0; verilator --lint-only -Wall lint/verilator.vlt -f rtl/fb_$$build.f $(MACRO_FILES) --top-module $$top \
	        > $(BUILD)/lint/verilator_$${build}_$$top.log 2>&1 || rc=$$?; \
	      echo $$rc > $(BUILD)/lint/verilator_$${build}_$$top.rc ) & \
	    ( rc=0; slang -Werror --error-limit=0 -f rtl/fb_$$build.f $(MACRO_FILES) --top $$top \
	        > $(BUILD)/lint/slang_$${build}_$$top.log 2>&1 || rc=$$?; \
	      echo $$rc > $(BUILD)/lint/slang_$${build}_$$top.rc ) & \
	  done; \
	done; \
	wait; \
	status=0; \
	for build in $(BUILDS); do \
	  for top in $(LINT_TOPS); do \
	    for tool in verilator slang; do \
	      echo "lint: $$tool, $$build build, top $$top"; \
	      cat $(BUILD)/lint/$${tool}_$${build}_$$top.log; \
	      [ "$$(cat $(BUILD)/lint/$${tool}_$${build}_$$top.rc 2>/dev/null)" = 0 ] || status=1; \
	    done; \
	  done; \
	done; \
	if [ $$status = 0 ]; then echo "lint: clean in both builds"; else echo "lint: FAILED"; fi; \
	exit $$status

# ELABORATION IN SYNTHESIS
elab:
	@mkdir -p $(BUILD)/elab
	@status=0; \
	for build in $(BUILDS); do \
	  echo "elab: $$build build"; \
	  $(call SYNTH_LINT,$(TOP),rtl/fb_$$build.f,$(MACRO_MODELS),$(MACRO_NAMES)) \
	    > $(BUILD)/elab/$$build.log 2>&1 || status=1; \
	  cat $(BUILD)/elab/$$build.log; \
	done; \
	if [ $$status = 0 ]; then echo "elab: no latch, loop, undriven or multiply driven net in both builds"; \
	else echo "elab: FAILED"; fi; \
	exit $$status

# SIMULATION
test:
	$(RUN_TESTS) --out $(BUILD)/test --build '$(SIM_BUILD)' --run '$(SIM_RUN)' $(SIM_INITIAL)

# The two-slice bench holds two slices and takes as long to build as the coverage benches
test-verilator:
	$(RUN_TESTS) --out $(BUILD)/test_verilator --build '$(VERILATOR_BUILD)' --run '$(VERILATOR_RUN)' \
	  --build-timeout $(COVERAGE_BUILD_TIMEOUT) $(VERILATOR_INITIAL)

# PROTOCOL MODELS
ifneq ($(wildcard model/model.mk),)
include model/model.mk
else
model model-bites:
	@echo "$@: model/model.mk is missing, so the protocol models cannot run" >&2
	@exit 1
endif

# MUTANTS
# MUTANTS_RECORD=1 writes each row's verdict into the table, and MUTANTS_ONLY=regex runs only the rows
# whose id or unit matches
MUTANTS_RECORD ?=
MUTANTS_ONLY ?=
mutants:
	python3 scripts/mutants.py run --out $(BUILD)/mutants --jobs $(JOBS) \
	  --build '$(SIM_BUILD)' --run '$(SIM_RUN)' $(if $(MUTANTS_RECORD),--record) \
	  $(if $(MUTANTS_ONLY),--only '$(MUTANTS_ONLY)')

# LAYOUT
# The slice is too large for one layout run, so each unit gets its own. A unit that fails does not
# stop the others, and the summary at the end judges them all.
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || echo "pnr: $$unit failed"; \
	done
	@status=0; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	$(MAKE) --no-print-directory gate-test || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/test_verilator $(BUILD)/mutants
