# =============================================================================
# Makefile : segmenter unit testbench under peer resets
# =============================================================================

ROOT    := $(abspath ../../..)
BUILD   ?= $(ROOT)/build/unit/pk_seg
LIB     ?= $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/lib.f))
SEED    ?= 1
JOBS    ?= 2
TESTS   := discard open_cell

RTL := $(ROOT)/rtl/pkg/pk_pkg.sv $(LIB) $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/pk_seg/pk_seg.f))
TB  := ../pk_link/tb_seg_model.sv tb_pk_seg.sv

VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          --top-module tb_pk_seg -CFLAGS -O1
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VFLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

.PHONY: all build run clean

all: run

$(BUILD)/Vtb_pk_seg: $(RTL) $(TB)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD) -o Vtb_pk_seg $(RTL) $(TB) > $(BUILD)/build.log 2>&1 || \
	  { echo "FAIL pk_seg build"; tail -20 $(BUILD)/build.log; exit 1; }

build: $(BUILD)/Vtb_pk_seg

# Each test runs twice, from zero and from a random initial state
run: $(BUILD)/Vtb_pk_seg
	@fail=0; for t in $(TESTS); do for init in 0 2; do \
	  log=$(BUILD)/$$t-$$init.log; \
	  timeout 300 $(BUILD)/Vtb_pk_seg +test=$$t +verilator+seed+$(SEED) +verilator+rand+reset+$$init \
	    > $$log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|INFO)" $$log | sed "s/\$$/ (init $$init)/"; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS $$t" $$log; then \
	    grep -q "^FAIL $$t" $$log || echo "FAIL $$t: exit $$rc, see $$log"; fail=1; fi; \
	done; done; exit $$fail

clean:
	rm -rf $(BUILD)
