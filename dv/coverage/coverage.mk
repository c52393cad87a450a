# COVERAGE
# Each test names its data file by a hash of its plusargs, which scripts/coverage.py
# recomputes to keep the data of passing tests only. Builds stay between runs, so a
# rebuild compiles only what changed.
COVERAGE_OUT = $(BUILD)/coverage
COVERAGE_BUILD = $(subst --assert,--assert --coverage-line --coverage-user,$(VERILATOR_BUILD))
COVERAGE_RUN = $(VERILATOR_RUN) \
  +verilator+coverage+file+{dir}/cov_$$(printf %s {plusargs} | md5sum | cut -c1-12).dat
COVERAGE_MIN ?= 90
# Up to JOBS benches build at once, each compiler with JOBS threads, and on a loaded machine of 8
# cores the top-level bench took more than the runner's default 600 s to build. The benches with
# the most tests build first, and each bench's tests start as soon as it is built. A bench that
# still does not build in time fails its tests, as before. The Small SF pipe bench took 1,750 s
# in a clean-clone run beside the two-slice bench, so the limit is an hour.
COVERAGE_BUILD_TIMEOUT ?= 3600

coverage:
	@mkdir -p $(COVERAGE_OUT)
	@rm -f $(COVERAGE_OUT)/bench/*/cov_*.dat $(COVERAGE_OUT)/merged.dat $(COVERAGE_OUT)/results.json
	@status=0; \
	$(RUN_TESTS) --out $(COVERAGE_OUT) --json $(COVERAGE_OUT)/results.json \
	  --build-timeout $(COVERAGE_BUILD_TIMEOUT) \
	  --build '$(COVERAGE_BUILD)' --run '$(COVERAGE_RUN)' $(VERILATOR_INITIAL) || status=1; \
	$(RUN_TESTS) --out $(COVERAGE_OUT) --run true --list $(VERILATOR_INITIAL) > $(COVERAGE_OUT)/tests.txt || status=1; \
	python3 scripts/coverage.py --out $(COVERAGE_OUT) --results $(COVERAGE_OUT)/results.json \
	  --tests $(COVERAGE_OUT)/tests.txt --rtl rtl/fb_large.f --exclusions dv/coverage/exclusions.txt \
	  --min $(COVERAGE_MIN) || status=1; \
	if [ $$status = 0 ]; then echo "coverage: passed"; else echo "coverage: FAILED"; fi; \
	exit $$status
