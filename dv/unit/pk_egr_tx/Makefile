# =============================================================================
# Makefile : egress buffer unit testbench
# =============================================================================

REPO    := $(abspath ../../..)
BUILD   ?= $(REPO)/build/unit/pk_egr_tx
SOURCES := $(REPO)/rtl/pkg/pk_pkg.sv $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/lib.f)) \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/pk_egr_tx/pk_egr_tx.f)) tb_pk_egr_tx.sv
MODELS  := $(wildcard $(REPO)/syn/asap7/models/*.sv)

VERILATOR_FLAGS := --binary --assert --timing --x-assign unique --x-initial unique \
                   --timescale 1ns/1ps --build-jobs 2 --top-module tb_pk_egr_tx
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR_FLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

# Each run: RAM form, seed, and whether flops start from random values. The
# macro form uses the ASAP7 macro models behind the RAM wrappers.
RUNS := flops_1_0 flops_2_2 macros_3_2

JOBS      ?= 3
ifeq ($(findstring jobserver-auth,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

.PHONY: all clean
.SECONDEXPANSION:
all: $(addprefix run-,$(RUNS))

$(BUILD)/flops/sim: $(SOURCES) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) --Mdir $(@D) -o sim $(SOURCES) > $(@D)/build.log 2>&1 || \
	  { echo "FAIL pk_egr_tx flops: build"; tail -20 $(@D)/build.log; exit 1; }

$(BUILD)/macros/sim: $(SOURCES) $(MODELS) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) +define+PK_MACRO_MODELS --Mdir $(@D) -o sim $(MODELS) \
	  $(SOURCES) > $(@D)/build.log 2>&1 || \
	  { echo "FAIL pk_egr_tx macros: build"; tail -20 $(@D)/build.log; exit 1; }

run-%: form = $(word 1,$(subst _, ,$*))
run-%: seed = $(word 2,$(subst _, ,$*))
run-%: init = $(word 3,$(subst _, ,$*))
run-%: $$(BUILD)/$$(word 1,$$(subst _, ,$$*))/sim
	@log=$(BUILD)/run-$*.log; \
	  timeout 600 $< +seed=$(seed) +verilator+seed+$(seed) +verilator+rand+reset+$(init) \
	    > $$log 2>&1; status=$$?; \
	  line=$$(grep -E '^(PASS|XFAIL|FAIL) ' $$log | tail -1); \
	  if [ $$status -eq 0 ] && echo "$$line" | grep -q '^\(PASS\|XFAIL\) '; then \
	    echo "$$line form=$(form) seed=$(seed) init=$(init)"; \
	  else \
	    echo "FAIL pk_egr_tx form=$(form) seed=$(seed): $${line:-exit status $$status}"; \
	    tail -20 $$log; exit 1; \
	  fi

clean:
	rm -rf $(BUILD)
