# =============================================================================
# Makefile : pk_voq unit testbench
# =============================================================================

REPO    := $(abspath ../../..)
BUILD   ?= $(REPO)/build/unit/pk_voq
MODELS  := $(wildcard $(REPO)/syn/asap7/models/*.sv)
SOURCES := $(REPO)/rtl/pkg/pk_pkg.sv \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/lib.f)) \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/pk_voq/pk_voq.f)) \
           tb_pk_voq.sv

# Each run: build, seed and whether flops start from random values. The
# macros build runs the RAM wrappers on the macro models.
RUNS    := flops_1_0 flops_2_2 macros_3_2

VERILATOR_FLAGS := --binary --assert --timing --x-assign unique --x-initial unique \
                   -Wno-fatal -O2 --build-jobs 2 --top-module tb_pk_voq
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR_FLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

.PHONY: all clean
.SECONDEXPANSION:
all: $(addprefix run-,$(RUNS))

$(BUILD)/flops/sim: $(SOURCES) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) --Mdir $(@D) -o sim $(SOURCES) \
	  > $(@D)/build.log 2>&1 || { echo "FAIL pk_voq: build"; tail -20 $(@D)/build.log; exit 1; }

$(BUILD)/macros/sim: $(SOURCES) $(MODELS) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) +define+PK_MACRO_MODELS --Mdir $(@D) -o sim $(MODELS) $(SOURCES) \
	  > $(@D)/build.log 2>&1 || { echo "FAIL pk_voq: macros build"; tail -20 $(@D)/build.log; exit 1; }

run-%: build = $(word 1,$(subst _, ,$*))
run-%: seed = $(word 2,$(subst _, ,$*))
run-%: init = $(word 3,$(subst _, ,$*))
run-%: $(BUILD)/$$(word 1,$$(subst _, ,$$*))/sim
	@log=$(BUILD)/run-$*.log; \
	  timeout 300 $< +seed=$(seed) +verilator+seed+$(seed) +verilator+rand+reset+$(init) \
	    > $$log 2>&1; status=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1); \
	  if [ $$status -eq 0 ] && echo "$$line" | grep -q '^PASS '; then \
	    echo "$$line ($(build), init $(init))"; \
	  else \
	    echo "FAIL pk_voq seed=$(seed): $${line:-exit status $$status}"; \
	    grep -E 'ERROR|Assertion|%Error' $$log | head -20; exit 1; \
	  fi

clean:
	rm -rf $(BUILD)
