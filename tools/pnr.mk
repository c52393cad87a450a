# LAYOUT
# Smallest first, so that a flow problem shows on a short run
PNR_UNITS ?= fb_backinv fb_cfg fb_req_ingress fb_atomic fb_mem_if fb_databuf fb_snoop fb_sf_pipe \
  fb_tracker
# Each build has its own unit folders
PNR_DIR ?= $(BUILD)/pnr/$(SYNTH_BUILD)
PNR_CORES ?= 4
PNR_CONFIG := syn/config.mk
PNR_EXE = $(shell command -v laypnr)
PNR_MACROS := fakeram_256x128 fakeram7_256x32 fakeram7_64x256
PNR_REPORT = python3 tools/pnr_report.py --dir $(PNR_DIR) --build $(SYNTH_BUILD)

# CLOCK TREE
# laypnr's clock_tree_synthesis allows a skew of 10 percent of the period unless -max_skew is given.
# Over the 68 macros of fb_sf_pipe that left 245 ps of skew in 16 levels (latency 373 to 618 ps),
# and hold padding on every input, register and reset path. With a limit of 75 ps the same placed
# unit got 63 ps in 10 levels (366 to 429 ps). The option is laypnr's own, so it is set here and
# passed to the flow as its CTS_ARGS, which replaces the flow's arguments.
PNR_CTS_ARGS_fb_sf_pipe := -sink_clustering_enable -repair_clock_nets -max_skew 75
# fb_tracker takes the same limit. A border input's early arrival comes from the earliest register,
# so a wide spread of latencies pads inputs such as ing_rsp_valid_i with hold buffer chains long
# enough to break their setup at WC.
PNR_CTS_ARGS_fb_tracker := -sink_clustering_enable -repair_clock_nets -max_skew 75

# UNIT-BORDER CLOCK
# After the tree is built, syn/hold.tcl and syn/signoff.tcl move the border port delays of
# syn/unit.sdc from the virtual clock clk_border onto the register latencies of each corner with
# syn/border_clock.tcl, which they source from their own folder. laypnr's align_virtual_clocks
# (PNR_ALIGN_VIRTUAL_CLOCKS) is not used: it gives the virtual clock one latency across WC and BC
# (LPN-0102), the earliest of BC to the latest of WC, which pads the outputs for hold at BC and
# takes the BC latency from their setup at WC.

# The stock flow takes the netlist as it is and runs every step on laypnr. MAKEFLAGS is cleared so
# that none of this Makefile's settings reach the flow. The build is passed on, because the settings
# of a unit may differ between builds.
# $(1) unit
PNR_FLOW = env -u MAKEFLAGS -u MAKELEVEL make -C $(PNR_DIR)/$(1) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(1) SLICE_BUILD=$(SYNTH_BUILD) WORK_HOME=. \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$(1)/synth/netlist.v) \
  $(if $(PNR_CTS_ARGS_$(1)),CTS_ARGS='$(PNR_CTS_ARGS_$(1))') \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) finish

PNR_RESULTS = $(PNR_DIR)/$(1)/results/asap7/$(1)/base

# EQUIVALENCE
# The reference is the RTL in word-level cells with the macros as boxes. eqcheck refuses inputs in
# its own folder and paths through links, so it runs in eq/ with every input in eq/in/.
# $(1) unit
PNR_REF = gatesyn ref --top $(1) \
  $(foreach lib,$(SYNTH_STD_LIBS) $(SYNTH_MACRO_LIBS),--lib $(lib)) \
  $(foreach name,$(PNR_MACROS),--blackbox $(name)) \
  -o $(PNR_DIR)/$(1)/eq/in/ref.v --findings $(PNR_DIR)/$(1)/eq/in/ref.found -f $(SYNTH_FILES)

# The fakeram macros are cells of their Liberty files, with no function, so both sides keep them as
# boxes and the proof meets them at their pins.
# $(1) unit
PNR_EQ_LIBS = $(shell echo $(SYNTH_STD_LIBS) $(SYNTH_MACRO_LIBS) | sed 's/ /, /g')
PNR_EQ_JOB = 'input_paths:' '  - [in/ref.v, in/ref.v.boxes]' '  - [in/final.v, in/ref.v.boxes]' \
  'verilog_design1_top: $(1)' 'verilog_design2_top: $(1)' 'liberty_files: [$(PNR_EQ_LIBS)]' \
  'mode: replace' 'golden_x: free' 'coarse_cells: true' 'clock: [clk_i]' 'hints: [in/stages]' \
  'report_json: report.json' 'log_file: eqcheck.log' 'threads: $(PNR_CORES)' 'budget_wall_s: 3600'

PNR_EQ = cd $(PNR_DIR)/$(1)/eq && \
  { eqcheck --config job.yaml > run.log 2>&1; echo $$? > status; }

# UNIT RUN
# A step that fails ends the unit and leaves its log. The report reader judges a unit that got through.
# The check of one unit can run beside the layout of the next.
pnr-unit-%:
	@$(MAKE) --no-print-directory pnr-layout-$* && $(MAKE) --no-print-directory pnr-check-$*

pnr-layout-%: SYNTH_THREADS = $(PNR_CORES)
pnr-layout-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "pnr: laypnr is not on PATH" >&2; exit 1; }
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/eq/in
	@echo "pnr: $*, $(SYNTH_BUILD) build, synthesis"
	@$(call SYNTH_RUN,$*,$(SYNTH_FILES),$(SYNTH_UNIT_SDC),$(PNR_DIR)/$*/synth) \
	  -stages $(abspath $(PNR_DIR)/$*/eq/in/stages) > $(PNR_DIR)/$*/synth/synth.log 2>&1 || \
	  { tail -5 $(PNR_DIR)/$*/synth/synth.log >&2; exit 1; }
	@$(call SYNTH_CHECK_VERDICT,$(PNR_DIR)/$*/synth,$*)
	@$(call PNR_REF,$*) > $(PNR_DIR)/$*/eq/ref.log 2>&1 || \
	  { tail -5 $(PNR_DIR)/$*/eq/ref.log >&2; exit 1; }
	@echo "pnr: $*, layout on $(PNR_CORES) cores, log in $(PNR_DIR)/$*/flow.log"
	@$(call PNR_FLOW,$*) > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/$*/flow.log >&2; exit 1; }

pnr-check-%:
	@echo "pnr: $*, equivalence of the routed netlist"
	@cp $(call PNR_RESULTS,$*)/6_final.v $(PNR_DIR)/$*/eq/in/final.v
	@printf '%s\n' $(call PNR_EQ_JOB,$*) > $(PNR_DIR)/$*/eq/job.yaml
	@$(call PNR_EQ,$*)
	@status=0; $(PNR_REPORT) $* || status=1; \
	$(MAKE) --no-print-directory pnr-tidy-$*; exit $$status

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: give UNIT=name" >&2; exit 1; }
	@$(MAKE) --no-print-directory pnr-unit-$(UNIT)

pnr-report:
	@$(PNR_REPORT) $(PNR_UNITS)

# A routed unit keeps its reports and final files, and drops the flow's intermediate databases
pnr-tidy-%:
	@rm -f $(PNR_DIR)/$*/results/asap7/$*/base/[1-5]_*.odb $(PNR_DIR)/$*/results/asap7/$*/base/6_1_*

# GATE-LEVEL TEST
# The slice netlist of make synth runs one top-level test on the platform's cell models, with timing
# checks off and every flop starting at X.
GATE_NETLIST ?= $(SYNTH_DIR)/$(TOP)_$(SYNTH_BUILD)/netlist.v
# Each build runs a test of its own build
GATE_TEST ?= $(if $(filter small,$(SYNTH_BUILD)),top_latency_small,top_rs_basic)
GATE_DIR ?= $(BUILD)/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_PLUSARGS = $(shell awk '$$1 == "$(GATE_TEST)" { $$1 = ""; print }' dv/tests/top_tests.txt)
GATE_SIM = poppy sim -nospecify $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) \
  $(GATE_CELL_DIR)/empty.v $(GATE_NETLIST) -f dv/gate/gate.f --top tb_top --seed 1 $(GATE_PLUSARGS)

.PHONY: gate-test pnr-unit pnr-report

gate-test:
	@test -f $(GATE_NETLIST) || { echo "gate-test: no netlist at $(GATE_NETLIST), run make synth first" >&2; exit 1; }
	@test -n "$(GATE_PLUSARGS)" || { echo "gate-test: $(GATE_TEST) is not in dv/tests/top_tests.txt" >&2; exit 1; }
	@mkdir -p $(GATE_DIR)
	@echo "gate-test: $(GATE_TEST) on $(GATE_NETLIST), log in $(GATE_DIR)/$(GATE_TEST).log"
	@$(GATE_SIM) > $(GATE_DIR)/$(GATE_TEST).log 2>&1 || { tail -20 $(GATE_DIR)/$(GATE_TEST).log >&2; exit 1; }
	@grep -q '^TEST PASSED: $(GATE_TEST) ' $(GATE_DIR)/$(GATE_TEST).log || \
	  { echo "gate-test: no pass line in $(GATE_DIR)/$(GATE_TEST).log" >&2; exit 1; }
	@grep -e '^TEST PASSED' -e '^INFO: control outputs' $(GATE_DIR)/$(GATE_TEST).log
