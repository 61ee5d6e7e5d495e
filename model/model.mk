# Murphi models of the node cache and stack protocols, run with rumur outside CI

MODEL_NAMES   := cache_msg cache_pipe
MODEL_BUILD   := $(BUILD)/model
MODEL_TIMEOUT ?= 300
# Verifier threads, every core when empty
MODEL_THREADS ?=

.PHONY: model $(addprefix model-,$(MODEL_NAMES))

model: $(addprefix model-,$(MODEL_NAMES))

# A verifier exits non-zero on a failed property, a deadlock or a cover
# that was never hit, and timeout stops a run past five minutes.
$(addprefix model-,$(MODEL_NAMES)): model-%:
	@mkdir -p $(MODEL_BUILD)
	rumur $(if $(MODEL_THREADS),--threads $(MODEL_THREADS)) --deadlock-detection stuck --set-capacity 536870912 --output $(MODEL_BUILD)/$*.c model/$*.m
	cc -O2 -mcx16 -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@start=$$(date +%s); \
	if timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1 \
	   && grep -q "No error found" $(MODEL_BUILD)/$*.log; then \
	  echo "$*: $$(grep -E 'states, .* rules fired' $(MODEL_BUILD)/$*.log | tail -1 | sed 's/^[[:space:]]*//; s/\.$$//'), $$(( $$(date +%s) - start )) s wall"; \
	else \
	  grep -v -e 'further liveness' -e 'states explored in' $(MODEL_BUILD)/$*.log | tail -60; \
	  echo "$*: FAILED (see $(MODEL_BUILD)/$*.log)"; \
	  exit 1; \
	fi
