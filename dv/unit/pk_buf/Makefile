# =============================================================================
# Makefile : ingress buffer unit testbench
# =============================================================================

REPO    := $(abspath ../../..)
BUILD   ?= $(REPO)/build/unit/pk_buf
SOURCES := $(REPO)/rtl/pkg/pk_pkg.sv \
           $(addprefix $(REPO)/,$(filter-out rtl/pkg/pk_pkg.sv,$(shell cat $(REPO)/rtl/lib.f))) \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/pk_buf/pk_buf.f)) tb_pk_buf.sv

# Each run: profile (0 reduced, 1 full), test, cycles, seed, and whether flops
# start from random values (2) or zero (0)
RUNS := 0,random,30000,1,0 0,random,30000,2,2 0,race,20000,3,2 0,race,20000,4,0 \
        0,rate_one_voq,0,5,2 0,rate_bursts,0,6,2 0,reset,12000,7,2 \
        1,random,8000,8,2 1,race,8000,9,2 1,rate_one_voq,0,10,2

# The 1,024-bit datapath makes large C++ files, so they are split and built
# in parallel without C++ optimization. A run still takes a few seconds.
JOBS            ?= $(shell nproc)
VERILATOR_FLAGS := --binary --assert --timing --x-assign unique --x-initial unique \
                   -Wno-fatal --top-module tb_pk_buf --output-split 2000 \
                   --build-jobs $(JOBS) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

.PHONY: all build clean

all: build
	@rc=0; for run in $(RUNS); do \
	  set -- $$(echo $$run | tr ',' ' '); \
	  log=$(BUILD)/run-$$2-$$1-$$4.log; \
	  $(BUILD)/full$$1/Vtb_pk_buf +test=$$2 +cycles=$$3 +verilator+seed+$$4 \
	    +verilator+rand+reset+$$5 > $$log 2>&1; status=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1); \
	  if [ $$status -eq 0 ] && echo "$$line" | grep -q '^PASS '; then \
	    echo "$$line seed=$$4 init=$$5"; \
	  else \
	    echo "FAIL pk_buf_$$2 seed=$$4: $${line:-exit status $$status}"; \
	    grep -m 10 -i 'error' $$log; rc=1; \
	  fi; \
	done; exit $$rc

build: $(BUILD)/full0/Vtb_pk_buf $(BUILD)/full1/Vtb_pk_buf

$(BUILD)/full%/Vtb_pk_buf: $(SOURCES) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) -GFULL=$* --Mdir $(@D) -o Vtb_pk_buf \
	  $(SOURCES) > $(@D)/build.log 2>&1 || { echo "FAIL pk_buf FULL=$*: build"; \
	  tail -20 $(@D)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
