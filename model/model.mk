# PROTOCOL MODELS
MODELS := fb_protocol fb_sf_pipe fb_link
MODEL_DIR := $(BUILD)/model
# seconds per model, the limit of the specification
MODEL_TIME_LIMIT := 300

.PHONY: model

# The message models end each run quiet once their requests are spent, so there only a state with no
# rule left at all counts as a deadlock.
STUCK_MODELS := fb_protocol fb_link

model:
	@mkdir -p $(MODEL_DIR)
	@command -v rumur > /dev/null || { echo "model: rumur is not installed (Debian package rumur)" >&2; exit 1; }
	@status=0; \
	for name in $(MODELS); do \
	  log=$(MODEL_DIR)/$$name.log; \
	  flags="--threads $(JOBS)"; \
	  case " $(STUCK_MODELS) " in *" $$name "*) flags="$$flags --deadlock-detection stuck";; esac; \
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

# BITE CHECKS
# Each script in model/bites takes one rule out of a copy of a model, the pipe model for the scripts
# in PIPE_BITES, the link model for the scripts named link_* and the message model for the rest.
# Every copy must fail, so a script that changes nothing, a copy that passes and a copy that runs
# past the limit all fail the target. One thread keeps the search breadth-first, so each copy
# reports its shortest trace.
BITE_DIR := model/bites
BITES := $(sort $(basename $(notdir $(wildcard $(BITE_DIR)/*.sed))))
PIPE_BITES := stash_offer_stale

.PHONY: model-bites

model-bites:
	@mkdir -p $(MODEL_DIR)
	@command -v rumur > /dev/null || { echo "model-bites: rumur is not installed (Debian package rumur)" >&2; exit 1; }
	@test -n "$(BITES)" || { echo "model-bites: no script in $(BITE_DIR)" >&2; exit 1; }
	@status=0; \
	for name in $(BITES); do \
	  model=fb_protocol; flags="--deadlock-detection stuck"; \
	  case " $(PIPE_BITES) " in *" $$name "*) model=fb_sf_pipe; flags="";; esac; \
	  case $$name in link_*) model=fb_link;; esac; \
	  copy=$(MODEL_DIR)/bite_$$name; \
	  log=$$copy.log; \
	  sed -f $(BITE_DIR)/$$name.sed model/$$model.m > $$copy.m; \
	  if cmp -s model/$$model.m $$copy.m; then \
	    echo "model-bites: $$name: FAILED, the script changed nothing"; status=1; continue; \
	  fi; \
	  if ! rumur --threads 1 $$flags --output $$copy.c $$copy.m > $$log 2>&1 \
	     || ! cc -O2 -mcx16 -o $$copy $$copy.c -lpthread >> $$log 2>&1; then \
	    echo "model-bites: $$name: FAILED, the copy does not build"; cat $$log; status=1; continue; \
	  fi; \
	  rc=0; \
	  timeout $(MODEL_TIME_LIMIT) stdbuf -oL $$copy > $$log 2>&1 || rc=$$?; \
	  summary=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $$log | sed 's/^[[:space:]]*//; s/\.$$//' || true); \
	  failed=$$(awk '/error trace for the error/ {found = 1; next} found && NF {sub(/^[ \t]+/, ""); print; exit}' $$log); \
	  if [ $$rc = 124 ]; then \
	    echo "model-bites: $$name: FAILED, ran past $(MODEL_TIME_LIMIT) s"; status=1; \
	  elif [ -n "$$failed" ] && [ -n "$$summary" ]; then \
	    echo "model-bites: $$name ($$model): fails as it must, $$failed ($$summary, trace in $$log)"; \
	  else \
	    echo "model-bites: $$name: FAILED, the copy found no error (exit $$rc)"; status=1; \
	  fi; \
	done; \
	exit $$status
