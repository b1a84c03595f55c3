# =============================================================================
# Makefile : burst scheduler unit testbench
# =============================================================================

REPO    := $(abspath ../../..)
BUILD   ?= $(REPO)/build/unit/pk_ing_sched
SOURCES := $(REPO)/rtl/pkg/pk_pkg.sv \
           $(addprefix $(REPO)/,$(filter-out rtl/pkg/pk_pkg.sv,$(shell cat $(REPO)/rtl/lib.f))) \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/pk_ing_sched/pk_ing_sched.f)) \
           tb_pk_ing_sched.sv
MODELS  := $(addprefix $(REPO)/,$(shell cat $(REPO)/syn/asap7/macro_models.f))

# Each run: build (0 reduced, 1 full, 2 reduced with the RAM wrappers on the
# macro models), test, seed, and whether flops start from random values (2)
# or zero (0)
TESTS := shared closed device open_unready move remap
RUNS  := $(foreach t,$(TESTS),0,$(t),1,0 0,$(t),2,2 1,$(t),3,2 2,$(t),4,2) \
         0,random,5,0 0,random,6,2 0,random,7,2 1,random,8,2 2,random,9,2

JOBS            ?= 2
VERILATOR_FLAGS := --binary --assert --timing --x-assign unique --x-initial unique \
                   -Wno-fatal -O2 --build-jobs $(JOBS) --top-module tb_pk_ing_sched
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR_FLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

.PHONY: all build clean

all: build
	@rc=0; for run in $(RUNS); do \
	  set -- $$(echo $$run | tr ',' ' '); \
	  log=$(BUILD)/run-$$2-$$1-$$3.log; \
	  timeout 600 $(BUILD)/full$$1/Vtb_pk_ing_sched +test=$$2 +seed=$$3 +verilator+seed+$$3 \
	    +verilator+rand+reset+$$4 > $$log 2>&1; status=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1); \
	  if [ $$status -eq 0 ] && echo "$$line" | grep -q '^PASS '; then \
	    echo "$$line build=$$1 seed=$$3 init=$$4"; \
	  else \
	    echo "FAIL pk_ing_sched_$$2 build=$$1 seed=$$3: $${line:-exit status $$status}"; \
	    grep -m 10 -E 'ERROR|Error|Assertion' $$log; rc=1; \
	  fi; \
	done; exit $$rc

build: $(BUILD)/full0/Vtb_pk_ing_sched $(BUILD)/full1/Vtb_pk_ing_sched \
       $(BUILD)/full2/Vtb_pk_ing_sched

BUILD_ARGS_0 := -GFULL=0 $(SOURCES)
BUILD_ARGS_1 := -GFULL=1 $(SOURCES)
BUILD_ARGS_2 := -GFULL=0 +define+PK_MACRO_MODELS $(MODELS) $(SOURCES)

$(BUILD)/full%/Vtb_pk_ing_sched: $(SOURCES) $(MODELS) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) --Mdir $(@D) -o Vtb_pk_ing_sched \
	  $(BUILD_ARGS_$*) > $(@D)/build.log 2>&1 || { echo "FAIL pk_ing_sched build $*"; \
	  tail -20 $(@D)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
