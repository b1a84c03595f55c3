# =============================================================================
# Makefile : pk_regs unit testbench under Verilator
# =============================================================================

ROOT      := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/regs/sim

RTL := $(ROOT)/rtl/pkg/pk_pkg.sv \
       $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/lib.f)) \
       $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/pk_regs/pk_regs.f))

# Each run is profile:test:seed:APB period in ps. The core clock is 600 MHz,
# the APB clock 100 MHz with a random phase, or 333 MHz and 588 MHz on the
# runs that say 3000 and 1700.
TESTS := regs unmapped table counters irq apb_reset core_reset
RUNS  := $(foreach t,$(TESTS),reduced:$(t):1:10000 reduced:$(t):2:10000) \
         reduced:apb_reset:3:3000 reduced:core_reset:3:3000 reduced:counters:3:3000 \
         reduced:apb_reset:4:1700 reduced:core_reset:4:1700 \
         $(foreach t,regs table counters apb_reset core_reset,full:$(t):1:10000)

SIM_REDUCED := $(BUILD_DIR)/reduced/Vtb_pk_regs
SIM_FULL    := $(BUILD_DIR)/full/Vtb_pk_regs

# ZERODLY: the clock periods and phase are drawn at run time
JOBS      ?= 2
VERILATOR := verilator --binary --timing --assert -j $(JOBS) -O2 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" --top-module tb_pk_regs --timescale 1ps/1ps \
             --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

.PHONY: all run clean

all: run

$(SIM_REDUCED): $(RTL) tb_pk_regs.sv Makefile
	mkdir -p $(dir $@)
	$(VERILATOR) -GPROFILE=1 -Mdir $(dir $@) -o Vtb_pk_regs $(RTL) tb_pk_regs.sv > $(dir $@)build.log 2>&1 \
	  || { echo "FAIL pk_regs build (reduced): see $(dir $@)build.log"; exit 1; }

$(SIM_FULL): $(RTL) tb_pk_regs.sv Makefile
	mkdir -p $(dir $@)
	$(VERILATOR) -GPROFILE=0 -Mdir $(dir $@) -o Vtb_pk_regs $(RTL) tb_pk_regs.sv > $(dir $@)build.log 2>&1 \
	  || { echo "FAIL pk_regs build (full): see $(dir $@)build.log"; exit 1; }

# Every run starts from random flop values and fails on a missing PASS line
run: $(SIM_REDUCED) $(SIM_FULL)
	@passed=0; failed=0; \
	for run in $(RUNS); do \
	  profile=$$(echo $$run | cut -d: -f1); test=$$(echo $$run | cut -d: -f2); \
	  seed=$$(echo $$run | cut -d: -f3); period=$$(echo $$run | cut -d: -f4); \
	  name="$$test $$profile seed $$seed apb $$period ps"; \
	  log=$(BUILD_DIR)/$$profile/$$test.$$seed.$$period.log; \
	  timeout 120 $(BUILD_DIR)/$$profile/Vtb_pk_regs +test=$$test +seed=$$seed +apb_period=$$period \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$test" $$log; then \
	    echo "PASS $$name"; passed=$$((passed + 1)); \
	  else \
	    reason=$$(grep -m1 "^FAIL" $$log | sed "s/^FAIL $$test: //"); \
	    echo "FAIL $$name: $${reason:-exit code $$rc}, see $$log"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "pk_regs: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)
