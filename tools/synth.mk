# SYNTHESIS
SYNTH_BUILD ?= large
SYNTH_FILES = rtl/fb_$(SYNTH_BUILD).f
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_THREADS ?= $(JOBS)
SYNTH_EFFORT ?= medium
# The flow refuses a memory of flops over 4,096 bits, and so does this step
SYNTH_MEMORY_MAX_BITS ?= 4096
SYNTH_SDC := syn/fb_home_slice.sdc
SYNTH_UNIT_SDC := syn/unit.sdc

SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
# Standard cells go first because the first library sets the time unit (ps), and the fakeram
# files are in ns
SYNTH_STD_LIBS = \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS = \
  $(SYNTH_LIB_DIR)/fakeram_256x128.lib \
  $(SYNTH_LIB_DIR)/fakeram7_256x32.lib \
  $(SYNTH_LIB_DIR)/fakeram7_64x256.lib
# The same cells the platform keeps out of its own flow
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_UNITS ?= fb_sf_pipe fb_tracker fb_snoop fb_mem_if fb_databuf fb_req_ingress fb_backinv \
  fb_cfg fb_atomic

# The registered-output budgets of fb_cfg, fb_req_ingress, fb_tracker and fb_backinv hold only while
# those outputs leave registers
SYNTH_CHECK_fb_cfg := syn/registered_outputs.tcl
SYNTH_CHECK_fb_req_ingress := syn/registered_outputs.tcl
SYNTH_CHECK_fb_tracker := syn/registered_outputs.tcl
SYNTH_CHECK_fb_backinv := syn/registered_outputs.tcl

# $(1) top, $(2) file list, $(3) constraints, $(4) output folder
SYNTH_RUN = gatesyn tools/synth.tcl -top $(1) -f $(2) -sdc $(3) -out $(4) \
  $(if $(SYNTH_CHECK_$(1)),-check $(SYNTH_CHECK_$(1))) \
  -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) \
  -memory_max_bits $(SYNTH_MEMORY_MAX_BITS) \
  $(foreach lib,$(SYNTH_STD_LIBS) $(SYNTH_MACRO_LIBS),-lib $(lib)) \
  $(foreach pattern,$(SYNTH_DONT_USE),-dont_use '$(pattern)')

# A run that stops early leaves a summary without "timing: met", so the verdict fails.
SYNTH_VERDICT = grep -q '^timing: met$$' $(1)/summary.txt || \
  { echo "$(2): timing missed or not measured, see $(1)" >&2; exit 1; }

# A unit with a check file must leave its summary line with no fault. A missing line fails as well,
# because a budget of syn/unit.sdc rests on it.
# $(1) folder of the run, $(2) unit
SYNTH_CHECK_VERDICT = $(if $(SYNTH_CHECK_$(2)),grep -q '^netlist check $(SYNTH_CHECK_$(2)): 0 faults' \
  $(1)/summary.txt || { echo "$(2): netlist check failed or did not run (see $(1)/check.txt)" >&2; exit 1; },true)

# A unit border cannot hold a path without a register, and a summary without the count fails too
SYNTH_UNIT_VERDICT = $(call SYNTH_VERDICT,$(1),$(2)); \
  grep -q '^paths through the unit without a register: 0$$' $(1)/summary.txt || \
  { echo "$(2): paths through the unit without a register, or none counted, see $(1)" >&2; exit 1; }; \
  ! grep -q '^netlist check .*: [1-9][0-9]* faults' $(1)/summary.txt || \
  { echo "$(2): netlist check failed, see $(1)/check.txt" >&2; exit 1; }; \
  $(call SYNTH_CHECK_VERDICT,$(1),$(2))

# Each build has its own unit folders
SYNTH_UNIT_DIR = $(SYNTH_DIR)/unit/$(SYNTH_BUILD)

.PHONY: synth-unit synth-units

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@rm -rf $(SYNTH_DIR)/$(TOP)_$(SYNTH_BUILD)
	@mkdir -p $(SYNTH_DIR)/$(TOP)_$(SYNTH_BUILD)
	@echo "synth: $(TOP), $(SYNTH_BUILD) build, log in $(SYNTH_DIR)/$(TOP)_$(SYNTH_BUILD)/synth.log"
	@$(call SYNTH_RUN,$(TOP),$(SYNTH_FILES),$(SYNTH_SDC),$(SYNTH_DIR)/$(TOP)_$(SYNTH_BUILD)) \
	  > $(SYNTH_DIR)/$(TOP)_$(SYNTH_BUILD)/synth.log 2>&1 || \
	  { tail -20 $(SYNTH_DIR)/$(TOP)_$(SYNTH_BUILD)/synth.log >&2; exit 1; }
	@cat $(SYNTH_DIR)/$(TOP)_$(SYNTH_BUILD)/summary.txt
	@$(call SYNTH_VERDICT,$(SYNTH_DIR)/$(TOP)_$(SYNTH_BUILD),$(TOP))

# Each unit run keeps going after a failure so that every unit gets a summary
synth-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@rm -rf $(SYNTH_UNIT_DIR)/$*
	@mkdir -p $(SYNTH_UNIT_DIR)/$*
	@echo "synth: $*, $(SYNTH_BUILD) build, log in $(SYNTH_UNIT_DIR)/$*/synth.log"
	@$(call SYNTH_RUN,$*,$(SYNTH_FILES),$(SYNTH_UNIT_SDC),$(SYNTH_UNIT_DIR)/$*) \
	  > $(SYNTH_UNIT_DIR)/$*/synth.log 2>&1 || \
	  { tail -5 $(SYNTH_UNIT_DIR)/$*/synth.log >&2; \
	    echo "timing: not measured, synthesis stopped" >> $(SYNTH_UNIT_DIR)/$*/summary.txt; }
	@cat $(SYNTH_UNIT_DIR)/$*/summary.txt

synth-unit: $(addprefix synth-unit-,$(UNIT))
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=name" >&2; exit 1; }
	@$(call SYNTH_UNIT_VERDICT,$(SYNTH_UNIT_DIR)/$(UNIT),$(UNIT))

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))
	@echo "synth-units: $(SYNTH_BUILD) build"
	@for unit in $(SYNTH_UNITS); do \
	  summary=$(SYNTH_UNIT_DIR)/$$unit/summary.txt; \
	  verdict=$$(grep -h '^timing:' $$summary 2>/dev/null || echo 'timing: no summary'); \
	  through=$$(grep -h '^paths through the unit without a register:' $$summary 2>/dev/null || \
	    echo 'paths through the unit without a register: not counted'); \
	  check=$$(grep -h '^netlist check' $$summary 2>/dev/null | sed 's/, see check.txt$$//' || echo 'no netlist check'); \
	  printf '%-16s %-22s %-48s %s\n' $$unit "$$verdict" "$$through" "$$check"; \
	done
	@failed=0; \
	$(foreach unit,$(SYNTH_UNITS),( $(call SYNTH_UNIT_VERDICT,$(SYNTH_UNIT_DIR)/$(unit),$(unit)) ) || failed=1;) \
	exit $$failed
