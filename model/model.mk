# Murphi models of the dispatch handshake and the LSU pipes, run outside CI

MODEL_DIR := $(BUILD_DIR)/lsu/model
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -mcx16 -std=gnu11
MODEL_LIMIT := 300

# The order model is one rule per clock, so a stalled cycle repeats its state
# and stuttering detection would flag it. Its liveness property covers deadlock.
MODEL_FLAGS_bv_dispatch :=
MODEL_FLAGS_bv_lsu_order := --deadlock-detection off

.PHONY: model

model: model-bv_dispatch model-bv_lsu_order

model-%: model/%.m FORCE_MODEL
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --threads 2 $(MODEL_FLAGS_$*) $< -o $(MODEL_DIR)/$*.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	@timeout $(MODEL_LIMIT) $(MODEL_DIR)/$* >$(MODEL_DIR)/$*.log 2>&1; rc=$$?; \
	  grep -v -e 'states explored' -e 'constraints proved' $(MODEL_DIR)/$*.log \
	    | sed -n -e '/error trace for/,+2p' -e '/^Status/,$$p'; \
	  if [ $$rc -eq 124 ]; then echo "$*: over $(MODEL_LIMIT) s"; fi; \
	  exit $$rc

FORCE_MODEL:
