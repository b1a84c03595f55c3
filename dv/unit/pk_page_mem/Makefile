# =============================================================================
# Makefile : page memory unit testbench
# =============================================================================

REPO    := $(abspath ../../..)
BUILD   ?= $(REPO)/build/lib/pk_page_mem
LIB_F   := $(REPO)/rtl/lib.f
SOURCES := $(addprefix $(REPO)/,$(shell cat $(LIB_F))) tb_pk_page_mem.sv
MODELS  := $(addprefix $(REPO)/,$(shell cat $(REPO)/syn/asap7/macro_models.f))

# Each run: page count, seed, and whether flops start from random values. A
# page count with an m runs the RAM wrappers on the macro models.
RUNS    := 256_1_0 256_2_2 1024_3_0 1024_4_2 1024m_5_2

VERILATOR_FLAGS := --binary --assert --timing --x-assign unique --x-initial unique \
                   --timescale 1ns/1ps --build-jobs 2 --top-module tb_pk_page_mem
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR_FLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

# The builds are independent, so they run in parallel even when the top
# level calls this directory on its own
JOBS      ?= 4
ifeq ($(findstring jobserver-auth,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

.PHONY: all clean
.SECONDEXPANSION:
all: $(foreach run,$(RUNS),run-$(run))

$(BUILD)/pages%/Vtb_pk_page_mem: $(SOURCES) $(MODELS) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) -GPAGES=$(subst m,,$*) --Mdir $(@D) -o Vtb_pk_page_mem \
	  $(if $(findstring m,$*),+define+PK_MACRO_MODELS $(MODELS)) \
	  $(SOURCES) > $(@D)/build.log 2>&1 || { echo "FAIL pk_page_mem PAGES=$*: build"; \
	  tail -20 $(@D)/build.log; exit 1; }

run-%: pages = $(word 1,$(subst _, ,$*))
run-%: seed = $(word 2,$(subst _, ,$*))
run-%: init = $(word 3,$(subst _, ,$*))
run-%: $$(BUILD)/pages$$(pages)/Vtb_pk_page_mem
	@timeout 120 $(BUILD)/pages$(pages)/Vtb_pk_page_mem +seed=$(seed) +verilator+seed+$(seed) \
	  +verilator+rand+reset+$(init) > $(BUILD)/run-$(pages)-$(seed).log 2>&1; \
	  status=$$?; line=$$(grep -E '^(PASS|FAIL) ' $(BUILD)/run-$(pages)-$(seed).log | tail -1); \
	  if [ $$status -eq 0 ] && echo "$$line" | grep -q '^PASS '; then \
	    echo "$$line seed=$(seed) init=$(init)"; \
	  else \
	    echo "FAIL pk_page_mem PAGES=$(pages) seed=$(seed): $${line:-exit status $$status}"; \
	    tail -20 $(BUILD)/run-$(pages)-$(seed).log; exit 1; \
	  fi

clean:
	rm -rf $(BUILD)
