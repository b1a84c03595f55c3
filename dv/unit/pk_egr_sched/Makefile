# =============================================================================
# Makefile : egress credit scheduler unit testbench
# =============================================================================

REPO    := $(abspath ../../..)
BUILD   ?= $(REPO)/build/egress/pk_egr_sched
SOURCES := $(REPO)/rtl/pkg/pk_pkg.sv \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/lib.f)) \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/pk_egr_sched/pk_egr_sched.f)) \
           tb_pk_egr_sched.sv

MODELS  := $(addprefix $(REPO)/,$(shell cat $(REPO)/syn/asap7/macro_models.f))

# Each run: seed and whether flops start from random values. The last run
# uses the macro models behind the RAM wrappers.
RUNS    := 1_0 2_2

JOBS            ?= 2
VERILATOR_FLAGS := --binary --assert --timing --x-assign unique --x-initial unique \
                   -Wno-fatal -O2 --build-jobs $(JOBS) --top-module tb_pk_egr_sched
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR_FLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

# The two models are built side by side, each in its own folder, so that
# neither build can see the other's files.
FLOPS_BIN  := $(BUILD)/flops/Vtb_pk_egr_sched
MACROS_BIN := $(BUILD)/macros/Vtb_pk_egr_sched

# Runs one model and prints its PASS and FAIL lines with a suffix. A model
# that exits non-zero, also by a signal, or that prints no final PASS line
# fails with its exit status and the end of its log.
# Arguments: binary, log, suffix, then the plusargs.
RUN = run() { bin=$$1; log=$$2; tag=$$3; shift 3; \
  "$$bin" "$$@" > "$$log" 2>&1; status=$$?; \
  grep -E '^(PASS|FAIL) ' "$$log" | sed "s/$$/ ($$tag)/"; \
  if [ $$status -ne 0 ]; then \
    if [ $$status -gt 128 ]; then why="killed by signal $$((status - 128))"; else why="exit status $$status"; fi; \
    echo "FAIL pk_egr_sched: simulation $$why ($$tag, log $$log)"; tail -n 20 "$$log"; return 1; \
  elif grep -q '^FAIL' "$$log" || ! grep -q '^PASS pk_egr_sched seed' "$$log"; then \
    grep -q '^FAIL' "$$log" || echo "FAIL pk_egr_sched: no final PASS line ($$tag, log $$log)"; \
    grep -E 'ERROR|Assertion|%Error' "$$log" | head -20; return 1; \
  fi; }; run

.PHONY: all clean run-macros
all: $(foreach run,$(RUNS),run-$(run)) run-macros

$(FLOPS_BIN): $(SOURCES) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) --Mdir $(@D) -o Vtb_pk_egr_sched $(SOURCES) \
	  > $(@D)/build.log 2>&1 || { echo "FAIL pk_egr_sched: build"; tail -20 $(@D)/build.log; exit 1; }

run-%: seed = $(word 1,$(subst _, ,$*))
run-%: init = $(word 2,$(subst _, ,$*))
run-%: $(FLOPS_BIN)
	@$(RUN) $(FLOPS_BIN) $(BUILD)/run-$(seed).log "seed $(seed), init $(init)" \
	  +seed=$(seed) +verilator+seed+$(seed) +verilator+rand+reset+$(init)

$(MACROS_BIN): $(SOURCES) $(MODELS) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) +define+PK_MACRO_MODELS --Mdir $(@D) -o Vtb_pk_egr_sched \
	  $(MODELS) $(SOURCES) > $(@D)/build.log 2>&1 || \
	  { echo "FAIL pk_egr_sched: build with macro models"; tail -20 $(@D)/build.log; exit 1; }

run-macros: $(MACROS_BIN)
	@$(RUN) $(MACROS_BIN) $(BUILD)/run-macros.log "seed 3, macro models" \
	  +seed=3 +verilator+seed+3 +verilator+rand+reset+2

clean:
	rm -rf $(BUILD)
