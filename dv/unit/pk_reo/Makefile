# =============================================================================
# Makefile : pk_reo unit testbench under Verilator
# =============================================================================

ROOT       := $(abspath ../../..)
BUILD      ?= $(ROOT)/build/reo/sim
BUILD_DIR  ?= $(BUILD)
TESTS      ?= basic loss loss_first link_fail scatter wrap drops throughput reset reset_twice reset_keep \
              reset_keep_restart tail expire_order tick
FULL_TESTS ?= basic link_fail reset
MACRO_TESTS ?= basic loss reset
SEEDS      ?= 1 2

RTL := $(ROOT)/rtl/pkg/pk_pkg.sv \
       $(wildcard $(ROOT)/rtl/lib/*.sv) \
       $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/pk_reo/pk_reo.f))

MODELS := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/syn/asap7/macro_models.f))

# Reduced profile for every test, full profile for a subset, and the reduced
# profile once more with the RAM wrappers on the macro models
SIM_REDUCED := $(BUILD_DIR)/reduced/Vtb_pk_reo
SIM_FULL    := $(BUILD_DIR)/full/Vtb_pk_reo
SIM_MACRO   := $(BUILD_DIR)/macro/Vtb_pk_reo

VERILATOR := verilator --binary --timing --assert -j 2 -O2 --top-module tb_pk_reo \
             -Wno-fatal -Wno-lint -Wno-style
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

.PHONY: all run clean

all: run

$(SIM_REDUCED): $(RTL) tb_pk_reo.sv
	mkdir -p $(dir $@)
	$(VERILATOR) -GPROFILE=1 -Mdir $(dir $@) -o Vtb_pk_reo $(RTL) tb_pk_reo.sv > $(dir $@)build.log

$(SIM_FULL): $(RTL) tb_pk_reo.sv
	mkdir -p $(dir $@)
	$(VERILATOR) -GPROFILE=0 -Mdir $(dir $@) -o Vtb_pk_reo $(RTL) tb_pk_reo.sv > $(dir $@)build.log

$(SIM_MACRO): $(RTL) $(MODELS) tb_pk_reo.sv
	mkdir -p $(dir $@)
	$(VERILATOR) -GPROFILE=1 +define+PK_MACRO_MODELS -Mdir $(dir $@) -o Vtb_pk_reo $(MODELS) $(RTL) \
	  tb_pk_reo.sv > $(dir $@)build.log

# Each test runs from random initial state and fails on a missing PASS line
run: $(SIM_REDUCED) $(SIM_FULL) $(SIM_MACRO)
	@passed=0; failed=0; \
	for run in $(foreach t,$(TESTS),reduced:$(t)) $(foreach t,$(FULL_TESTS),full:$(t)) \
	           $(foreach t,$(MACRO_TESTS),macro:$(t)); do \
	  profile=$${run%%:*}; test=$${run##*:}; \
	  for seed in $(SEEDS); do \
	    log=$(BUILD_DIR)/$$profile/$$test.$$seed.log; \
	    timeout 120 $(BUILD_DIR)/$$profile/Vtb_pk_reo +test=$$test +seed=$$seed \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; rc=$$?; \
	    grep -E "^(PASS|FAIL)|^  " $$log | \
	      sed "s/^PASS $$test/PASS $$test $$profile seed $$seed/; s/^FAIL $$test/FAIL $$test $$profile seed $$seed/"; \
	    if [ $$rc -ne 0 ] || ! grep -q "^PASS $$test" $$log; then \
	      grep -q "^FAIL $$test" $$log || echo "FAIL $$test $$profile seed $$seed: exit code $$rc, see $$log"; \
	      failed=$$((failed + 1)); \
	    else \
	      passed=$$((passed + 1)); \
	    fi; \
	  done; \
	done; \
	echo "pk_reo: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
