# Murphi models of the node cache and stack protocols, run with rumur outside CI

MODEL_NAMES   := cache_msg cache_pipe
MODEL_BUILD   := $(BUILD)/model
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
MODEL_CC      ?= cc

.PHONY: model model-tools $(addprefix model-,$(MODEL_NAMES))

model: $(addprefix model-,$(MODEL_NAMES))

model-tools:
	@for tool in rumur $(MODEL_CC) timeout; do \
	  command -v $$tool > /dev/null || { echo "model: $$tool not found"; exit 1; }; \
	done

# Unpacked states and no scalarset schedules make the verifiers about twice
# as fast. A counterexample then shows scalarset values permuted between steps.
RUMUR_FLAGS := --deadlock-detection stuck --set-capacity 536870912 \
               --pack-state off --scalarset-schedules off

# A verifier exits non-zero on a failed property, a deadlock or a cover
# that was never hit. Exit 124 from timeout is an over-time run.
$(addprefix model-,$(MODEL_NAMES)): model-%: model-tools
	@mkdir -p $(MODEL_BUILD)
	rumur --threads $(MODEL_THREADS) $(RUMUR_FLAGS) --output $(MODEL_BUILD)/$*.c model/$*.m
	$(MODEL_CC) -O2 -mcx16 -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@start=$$(date +%s); \
	timeout -k 10 $(MODEL_TIMEOUT) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q "No error found" $(MODEL_BUILD)/$*.log; then \
	  echo "$*: $$(grep -E 'states, .* rules fired' $(MODEL_BUILD)/$*.log | tail -1 | sed 's/^[[:space:]]*//; s/\.$$//'), $$seconds s wall, $(MODEL_THREADS) threads"; \
	elif [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	  echo "$*: FAILED, ran past $(MODEL_TIMEOUT) s (see $(MODEL_BUILD)/$*.log)"; \
	  exit 1; \
	else \
	  grep -v -e 'further liveness' -e 'states explored in' $(MODEL_BUILD)/$*.log | tail -60; \
	  echo "$*: FAILED with exit $$status after $$seconds s (see $(MODEL_BUILD)/$*.log)"; \
	  exit 1; \
	fi
