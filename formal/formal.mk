# FORMAL
# Each entry is an .sby file in formal/ and one of its tasks (none for a file without tasks).
# Proofs run in parallel, and a job passes only when the prover exits 0 and reports PASS.
FORMAL_OUT = $(BUILD)/formal
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS := \
  fb_fifo:prove_depth3 fb_fifo:prove_depth4 fb_fifo:cover_depth3 \
  fb_rr_arb:prove fb_rr_arb:cover \
  fb_sharer_enc:large fb_sharer_enc:small \
  fb_migratory: \
  fb_secded:width24 fb_secded:width34 fb_secded:width39 \
  fb_trk_rsp:prove fb_trk_rsp:cover \
  fb_snoop: \
  fb_databuf: \
  fb_mem_wtable:bmc fb_mem_wtable:cover \
  fb_link_snq:prove_entries6 fb_link_snq:prove_entries8 fb_link_snq:cover_entries6

# Property wrappers in the simulator, with their concurrent assertions
FORMAL_SIM_FILES = rtl/fb_pkg.sv rtl/fb_secded_pkg.sv rtl/fb_secded_enc.sv rtl/fb_secded_dec.sv \
  rtl/fb_sharer_enc.sv rtl/fb_migratory.sv rtl/fb_fifo.sv rtl/fb_rr_arb.sv rtl/fb_ram_sp.sv \
  rtl/fb_link_snq.sv \
  rtl/fb_trk_rsp.sv rtl/fb_snoop.sv rtl/fb_databuf_banks.sv rtl/fb_databuf.sv \
  rtl/fb_mem_wtable.sv $(MACRO_FILES) \
  $(filter-out formal/tb_formal_props.sv,$(wildcard formal/*.sv)) formal/tb_formal_props.sv
FORMAL_SIM = $(subst {top},tb_formal_props,$(subst {seed},1,$(subst {plusargs},,$(SIM_RUN))))

.PHONY: formal formal-proofs formal-sim

formal:
	@status=0; \
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory formal-proofs || status=1; \
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory formal-sim || status=1; \
	if [ $$status = 0 ]; then echo "formal: passed"; else echo "formal: FAILED"; fi; \
	exit $$status

formal-proofs:
	@rm -rf $(FORMAL_OUT)/proofs
	@mkdir -p $(FORMAL_OUT)/proofs
	@for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$${job#*:}; name=$$file$${task:+_$$task}; \
	  ( start=$$(date +%s); code=0; \
	    TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_OUT)/proofs/$$name formal/$$file.sby $$task \
	      > $(FORMAL_OUT)/proofs/$$name.log 2>&1 || code=$$?; \
	    echo "$$code $$(( $$(date +%s) - start ))" > $(FORMAL_OUT)/proofs/$$name.rc ) & \
	done; \
	wait; \
	status=0; \
	printf '%-28s %-7s %-6s %-8s %s\n' job mode depth seconds result; \
	for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$${job#*:}; name=$$file$${task:+_$$task}; \
	  code=none; seconds=-; read code seconds < $(FORMAL_OUT)/proofs/$$name.rc || true; \
	  config=$(FORMAL_OUT)/proofs/$$name/config.sby; \
	  mode=$$(awk '$$1 == "mode" {print $$2}' $$config 2>/dev/null | tail -n 1 || true); \
	  depth=$$(awk '$$1 == "depth" {print $$2}' $$config 2>/dev/null | tail -n 1 || true); \
	  result=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_OUT)/proofs/$$name.log 2>/dev/null | tail -n 1 | cut -c7- || true); \
	  [ "$$code" = 124 ] && result=TIMEOUT; \
	  if [ "$$code" != 0 ] || [ "$$result" != PASS ]; then \
	    status=1; result="$${result:-ERROR} (exit $$code, log $(FORMAL_OUT)/proofs/$$name.log)"; \
	  fi; \
	  printf '%-28s %-7s %-6s %-8s %s\n' $$name "$${mode:-?}" "$${depth:--}" $$seconds "$$result"; \
	done; \
	if [ $$status = 0 ]; then echo "formal: every proof passed"; else echo "formal: a proof FAILED or did not finish"; fi; \
	exit $$status

# The wrappers run in both builds, each with random inputs and resets.
formal-sim:
	@mkdir -p $(FORMAL_OUT)/sim
	@status=0; \
	for build in large small; do \
	  define=; if [ $$build = small ]; then define=+define+FB_BUILD_SMALL; fi; \
	  $(subst {sources},$$define $(FORMAL_SIM_FILES),$(FORMAL_SIM)) > $(FORMAL_OUT)/sim/$$build.log 2>&1 \
	    && grep -q '^TEST PASSED: formal_props' $(FORMAL_OUT)/sim/$$build.log \
	    && echo "formal: property wrappers pass in the simulator, $$build build" \
	    || { status=1; echo "formal: property wrappers FAILED in the simulator, $$build build, log $(FORMAL_OUT)/sim/$$build.log"; }; \
	done; \
	exit $$status
