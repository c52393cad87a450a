# SIMULATOR
# The simulator compiles and runs in one call. The build step only checks that the bench compiles,
# so that a compile error is told apart from a failing test.
# Placeholders in braces are filled per test by scripts/run_tests.py.
SIM_BUILD := poppy sim --lint-only {sources} --top {top}
SIM_RUN   := poppy sim {sources} --top {top} --seed {seed} {plusargs}
SIM_VERSION = poppy --version

# Test lines with +initial=zeros or +initial=ones run the slice in two states from that value
SIM_INITIAL = --initial 'zeros=--two-state=0 --two-state-module $(TOP)' \
  --initial 'ones=--two-state=1 --two-state-module $(TOP)'

# SYNTHESIS READ CHECK
# $(1) top, $(2) file list, $(3) macro model files, $(4) macro module names.
# The macro models serve only as declarations. Each is read as trusted and kept a black box.
SYNTH_LINT = gatesyn lint --top $(1) --rules chip --no-latches \
  $(foreach model,$(3),--ours $(model)) \
  $(foreach name,$(4),--blackbox $(name)) \
  -f $(2)
SYNTH_VERSION = gatesyn --version

# ROUTER AND EQUIVALENCE
PNR_VERSION = laypnr --version
EQUIV_VERSION = eqcheck --version

TOOL_VERSIONS = $(SIM_VERSION); $(SYNTH_VERSION); $(PNR_VERSION); $(EQUIV_VERSION)
