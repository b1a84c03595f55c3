# =============================================================================
# Makefile : rumur models of the control handshakes
# =============================================================================

# -----------------------------------------------------------------------------
# Tools and paths
# -----------------------------------------------------------------------------

MODEL_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD     ?= $(abspath $(MODEL_DIR)/../../build/model)
RUMUR     ?= rumur
MODEL_CC  ?= cc
CFLAGS    := -O2 -mcx16
LIMIT     := 300
MODELS    := pk_setup pk_sync pk_index pk_credit

.PHONY: all model cex clean

all: model

# -----------------------------------------------------------------------------
# Checked models
# -----------------------------------------------------------------------------

# Each verifier must finish within LIMIT seconds, and a time-out fails.
model: $(MODELS:%=$(BUILD)/%)
	@status=0; \
	for m in $(MODELS); do \
	  if timeout $(LIMIT) $(BUILD)/$$m > $(BUILD)/$$m.log 2>&1; then \
	    echo "$$m: pass, $$(grep -h 'states,' $(BUILD)/$$m.log | sed 's/^[[:space:]]*//')"; \
	  else \
	    tail -n 60 $(BUILD)/$$m.log; \
	    echo "$$m: FAIL (see $(BUILD)/$$m.log)"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

$(BUILD)/%.c: $(MODEL_DIR)/%.m | $(BUILD)
	$(RUMUR) --quiet --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(MODEL_CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD):
	mkdir -p $@

# -----------------------------------------------------------------------------
# Counterexample runs
# -----------------------------------------------------------------------------

# Each RULE_ switch is cleared in a copy of its model, and that copy must
# fail. A copy that passes means the model no longer sees the fault that
# the rule fixes.
cex: | $(BUILD)
	@status=0; \
	for m in $(MODELS); do \
	  for rule in $$(sed -n 's/^  \(RULE_[A-Z_]*\) *: *true;/\1/p' $(MODEL_DIR)/$$m.m); do \
	    copy=$(BUILD)/cex_$${m}_$$rule; \
	    sed "s/^\(  $$rule *: *\)true;/\1false;/" $(MODEL_DIR)/$$m.m > $$copy.m; \
	    $(RUMUR) --quiet --output $$copy.c $$copy.m && \
	    $(MODEL_CC) $(CFLAGS) -o $$copy $$copy.c -lpthread || { status=1; continue; }; \
	    if timeout $(LIMIT) $$copy > $$copy.log 2>&1; then \
	      echo "$$m $$rule: PASSED, expected a failure"; \
	      status=1; \
	    elif grep -q -E 'failed|violated' $$copy.log; then \
	      echo "$$m $$rule: fails, $$(grep -h -m 1 -E 'failed|violated' $$copy.log | sed 's/^[[:space:]]*//')"; \
	    else \
	      echo "$$m $$rule: FAIL without a property failure (see $$copy.log)"; \
	      status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
