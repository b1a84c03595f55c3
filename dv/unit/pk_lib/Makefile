# =============================================================================
# Makefile : common library unit testbenches
# =============================================================================

REPO   := $(abspath ../../..)
BUILD  ?= $(REPO)/build/lib/pk_lib
LIB    := $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/lib.f))
MODELS := $(wildcard $(REPO)/syn/asap7/models/*.sv)

# ZERODLY is waived because the clock crossing testbench draws its clock
# periods and phase at run time
VERILATOR_FLAGS := --binary --assert --timing --timescale 1ns/1ps --x-assign unique \
                   --x-initial unique --build-jobs 2 -Wno-ZERODLY
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR_FLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

# Each run: build, seed, and whether flops start from random values
RUNS := crc_1_0 crc_2_2 \
        fifo_1_0 fifo_2_2 \
        arb_1_0 arb_2_2 \
        cdc_1_2 cdc_2_2 cdc_3_2 cdc_4_2 \
        ramflops_1_2 rammacros_2_2

# The builds are independent, so they run in parallel even when the top
# level calls this directory on its own
JOBS      ?= 4
ifeq ($(findstring jobserver-auth,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

.PHONY: all clean
.SECONDEXPANSION:

all: $(addprefix run-,$(RUNS))

# build name, top module, extra flags, extra sources
define build_rule
$(BUILD)/$(1)/sim: $(LIB) $(4) Makefile
	@mkdir -p $$(@D)
	@verilator $(VERILATOR_FLAGS) --top-module $(2) $(3) --Mdir $$(@D) -o sim $(LIB) $(4) \
	  > $$(@D)/build.log 2>&1 || { echo "FAIL $(1): build"; tail -20 $$(@D)/build.log; exit 1; }
endef

$(eval $(call build_rule,crc,tb_pk_crc32_step,-LDFLAGS -lz,tb_pk_crc32_step.sv zlib_dpi.c))
$(eval $(call build_rule,fifo,tb_pk_fifo,,tb_pk_fifo.sv))
$(eval $(call build_rule,arb,tb_pk_arb,,tb_pk_arb.sv))
$(eval $(call build_rule,cdc,tb_pk_cdc_req,,tb_pk_cdc_req.sv))
$(eval $(call build_rule,ramflops,tb_pk_ram,,tb_pk_ram.sv))
$(eval $(call build_rule,rammacros,tb_pk_ram,+define+PK_MACRO_MODELS,$(MODELS) tb_pk_ram.sv))

run-%: name = $(word 1,$(subst _, ,$*))
run-%: seed = $(word 2,$(subst _, ,$*))
run-%: init = $(word 3,$(subst _, ,$*))
run-%: $$(BUILD)/$$(word 1,$$(subst _, ,$$*))/sim
	@log=$(BUILD)/run-$*.log; \
	  timeout 120 $< +seed=$(seed) +verilator+seed+$(seed) +verilator+rand+reset+$(init) \
	    > $$log 2>&1; status=$$?; \
	  line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1); \
	  if [ $$status -eq 0 ] && echo "$$line" | grep -q '^PASS '; then \
	    echo "$$line seed=$(seed) init=$(init)"; \
	  else \
	    echo "FAIL $(name) seed=$(seed): $${line:-exit status $$status}"; tail -20 $$log; exit 1; \
	  fi

clean:
	rm -rf $(BUILD)
