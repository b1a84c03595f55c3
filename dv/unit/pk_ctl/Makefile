# =============================================================================
# Makefile : pk_ctl with pk_egr_sched unit testbench
# =============================================================================

REPO    := $(abspath ../../..)
BUILD   ?= $(REPO)/build/ctl/pk_ctl
SOURCES := $(REPO)/rtl/pkg/pk_pkg.sv \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/lib.f)) \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/pk_ctl/pk_ctl.f)) \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/pk_egr_sched/pk_egr_sched.f)) \
           tb_pk_ctl.sv

# Each run: seed and whether flops start from random values
RUNS    := 1_0 2_2

JOBS            ?= 2
VERILATOR_FLAGS := --binary --assert --timing --x-assign unique --x-initial unique \
                   -Wno-fatal -O2 --build-jobs $(JOBS) --top-module tb_pk_ctl
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR_FLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

BIN := $(BUILD)/Vtb_pk_ctl

# A run passes on its final PASS line and an exit status of zero
RUN = run() { log=$$1; tag=$$2; shift 2; \
  timeout 600 $(BIN) "$$@" > "$$log" 2>&1; status=$$?; \
  grep -E '^(PASS|FAIL|setup_at_ack|status_at_loss|setup_after_reset)' "$$log" | sed "s/$$/ ($$tag)/"; \
  if [ $$status -ne 0 ] || ! grep -q '^PASS pk_ctl' "$$log"; then \
    grep -q '^FAIL pk_ctl' "$$log" || echo "FAIL pk_ctl: exit status $$status, no PASS line ($$tag, log $$log)"; \
    grep -E 'ERROR|Assertion|%Error' "$$log" | head -20; return 1; \
  fi; }; run

.PHONY: all clean
all: $(foreach run,$(RUNS),run-$(run))

$(BIN): $(SOURCES) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) --Mdir $(@D) -o Vtb_pk_ctl $(SOURCES) \
	  > $(@D)/build.log 2>&1 || { echo "FAIL pk_ctl: build"; tail -20 $(@D)/build.log; exit 1; }

run-%: seed = $(word 1,$(subst _, ,$*))
run-%: init = $(word 2,$(subst _, ,$*))
run-%: $(BIN)
	@$(RUN) $(BUILD)/run-$(seed).log "seed $(seed), init $(init)" \
	  +seed=$(seed) +verilator+seed+$(seed) +verilator+rand+reset+$(init)

clean:
	rm -rf $(BUILD)
