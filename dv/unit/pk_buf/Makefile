# =============================================================================
# Makefile : ingress buffer unit testbench
# =============================================================================

REPO    := $(abspath ../../..)
BUILD   ?= $(REPO)/build/unit/pk_buf
SOURCES := $(REPO)/rtl/pkg/pk_pkg.sv \
           $(addprefix $(REPO)/,$(filter-out rtl/pkg/pk_pkg.sv,$(shell cat $(REPO)/rtl/lib.f))) \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/pk_buf/pk_buf.f)) tb_pk_buf.sv
MODELS  := $(addprefix $(REPO)/,$(shell cat $(REPO)/syn/asap7/macro_models.f))

# Each run: build (0 reduced, 1 full, 2 reduced with the RAM wrappers on the
# macro models), test, cycles, seed, and whether flops start from random
# values (2) or zero (0)
RUNS := 0,random,30000,1,0 0,random,30000,2,2 0,race,20000,3,2 0,race,20000,4,0 \
        0,rate_one_voq,0,5,2 0,rate_bursts,0,6,2 0,reset,12000,7,2 \
        1,random,8000,8,2 1,race,8000,9,2 1,rate_one_voq,0,10,2 \
        2,random,20000,11,2 2,race,10000,12,2 2,rate_one_voq,0,13,2 2,rate_bursts,0,14,2 \
        0,peer_reset,20000,15,2 0,peer_reset,20000,16,0 1,peer_reset,6000,17,2 \
        0,pool,30000,18,2 1,pool,10000,19,2 2,pool,20000,20,0 \
        0,turn,0,21,2 1,turn,0,22,0 0,link_burst,0,23,2 1,link_burst,0,24,0 \
        2,link_burst,0,25,2

# The 1,024-bit datapath makes large C++ files, so they are split and built
# in parallel without C++ optimization. A run still takes a few seconds.
JOBS            ?= $(shell nproc)
VERILATOR_FLAGS := --binary --assert --timing --x-assign unique --x-initial unique \
                   -Wno-fatal --top-module tb_pk_buf --output-split 2000 \
                   --build-jobs $(JOBS) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR_FLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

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

build: $(BUILD)/full0/Vtb_pk_buf $(BUILD)/full1/Vtb_pk_buf $(BUILD)/full2/Vtb_pk_buf

BUILD_ARGS_0 := -GFULL=0 $(SOURCES)
BUILD_ARGS_1 := -GFULL=1 $(SOURCES)
BUILD_ARGS_2 := -GFULL=0 +define+PK_MACRO_MODELS $(MODELS) $(SOURCES)

# One build at a time on the machine. Verilator inlines every task into the
# test process, whose C++ function then needs about 7 GB to compile, and
# parallel builds of mutant copies ran out of memory.
BUILD_LOCK ?= $(or $(TMPDIR),/tmp)/pk_buf_tb_build.lock

$(BUILD)/full%/Vtb_pk_buf: $(SOURCES) $(MODELS) Makefile
	@mkdir -p $(@D)
	@flock $(BUILD_LOCK) verilator $(VERILATOR_FLAGS) --Mdir $(@D) -o Vtb_pk_buf \
	  $(BUILD_ARGS_$*) > $(@D)/build.log 2>&1 || { echo "FAIL pk_buf build $*"; \
	  tail -20 $(@D)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
