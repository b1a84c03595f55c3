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

VERILATOR_FLAGS := --binary --assert --timing --x-assign unique --x-initial unique \
                   -Wno-fatal -O2 --top-module tb_pk_egr_sched
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR_FLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

.PHONY: all clean run-macros
all: $(foreach run,$(RUNS),run-$(run)) run-macros

$(BUILD)/Vtb_pk_egr_sched: $(SOURCES) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) --Mdir $(@D) -o Vtb_pk_egr_sched $(SOURCES) \
	  > $(@D)/build.log 2>&1 || { echo "FAIL pk_egr_sched: build"; tail -20 $(@D)/build.log; exit 1; }

run-%: seed = $(word 1,$(subst _, ,$*))
run-%: init = $(word 2,$(subst _, ,$*))
run-%: $(BUILD)/Vtb_pk_egr_sched
	@$(BUILD)/Vtb_pk_egr_sched +seed=$(seed) +verilator+seed+$(seed) \
	  +verilator+rand+reset+$(init) > $(BUILD)/run-$(seed).log 2>&1; \
	  status=$$?; grep -E '^(PASS|FAIL) ' $(BUILD)/run-$(seed).log | sed 's/$$/ (seed $(seed), init $(init))/'; \
	  if [ $$status -ne 0 ] || grep -q '^FAIL' $(BUILD)/run-$(seed).log || \
	     ! grep -q '^PASS pk_egr_sched seed' $(BUILD)/run-$(seed).log; then \
	    grep -E 'ERROR|Assertion|%Error' $(BUILD)/run-$(seed).log | head -20; exit 1; fi

$(BUILD)/macros/Vtb_pk_egr_sched: $(SOURCES) $(MODELS) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) +define+PK_MACRO_MODELS --Mdir $(@D) -o Vtb_pk_egr_sched \
	  $(MODELS) $(SOURCES) > $(@D)/build.log 2>&1 || \
	  { echo "FAIL pk_egr_sched: build with macro models"; tail -20 $(@D)/build.log; exit 1; }

run-macros: $(BUILD)/macros/Vtb_pk_egr_sched
	@$(BUILD)/macros/Vtb_pk_egr_sched +seed=3 +verilator+seed+3 +verilator+rand+reset+2 \
	  > $(BUILD)/run-macros.log 2>&1; \
	  status=$$?; grep -E '^(PASS|FAIL) ' $(BUILD)/run-macros.log | sed 's/$$/ (seed 3, macro models)/'; \
	  if [ $$status -ne 0 ] || grep -q '^FAIL' $(BUILD)/run-macros.log || \
	     ! grep -q '^PASS pk_egr_sched seed' $(BUILD)/run-macros.log; then \
	    grep -E 'ERROR|Assertion|%Error' $(BUILD)/run-macros.log | head -20; exit 1; fi

clean:
	rm -rf $(BUILD)
