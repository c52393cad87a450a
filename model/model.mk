# PROTOCOL MODELS
MODELS := fb_protocol fb_sf_pipe
MODEL_DIR := $(BUILD)/model
MODEL_TIME_LIMIT := 300  # seconds per model, the limit of the specification

.PHONY: model

# The message model ends each run quiet once its requests are spent, so there only a state with no
# rule left at all counts as a deadlock.

model:
	@mkdir -p $(MODEL_DIR)
	@command -v rumur > /dev/null || { echo "model: rumur is not installed (Debian package rumur)" >&2; exit 1; }
	@status=0; \
	for name in $(MODELS); do \
	  log=$(MODEL_DIR)/$$name.log; \
	  flags="--threads $(JOBS)"; \
	  if [ $$name = fb_protocol ]; then flags="$$flags --deadlock-detection stuck"; fi; \
	  if ! rumur $$flags --output $(MODEL_DIR)/$$name.c model/$$name.m > $$log 2>&1; then \
	    echo "model: $$name: rumur failed"; cat $$log; status=1; continue; \
	  fi; \
	  if ! cc -O2 -mcx16 -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread >> $$log 2>&1; then \
	    echo "model: $$name: compile failed"; cat $$log; status=1; continue; \
	  fi; \
	  start=$$(date +%s); \
	  rc=0; \
	  timeout $(MODEL_TIME_LIMIT) stdbuf -oL $(MODEL_DIR)/$$name > $$log 2>&1 || rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  summary=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $$log | sed 's/^[[:space:]]*//; s/\.$$//' || true); \
	  if [ $$rc = 124 ]; then \
	    echo "model: $$name: FAILED, ran past $(MODEL_TIME_LIMIT) s"; tail -n 3 $$log; status=1; \
	  elif [ $$rc = 0 ] && grep -q 'No error found' $$log && [ -n "$$summary" ]; then \
	    echo "model: $$name: pass, $$summary ($$seconds s wall)"; \
	  else \
	    echo "model: $$name: FAILED (exit $$rc)"; \
	    sed -n '/error trace for the error/,/^Startstate/p' $$log | head -n 5; \
	    echo "$$summary"; \
	    echo "full trace in $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
