# =============================================================================
# Makefile : top-level testbench build and regression
# =============================================================================

ROOT  := $(abspath ../..)
BUILD := $(ROOT)/build/tb
JOBS  ?= $(shell nproc)
LIST  ?= $(CURDIR)/tests.list

TB_SV   := dv/tb/tb_if.sv dv/tb/tb_pkg.sv dv/tb/tb_top.sv
STUB_SV := rtl/pkg/pk_pkg.sv dv/tb/tb_if.sv dv/tb/tb_pkg.sv dv/tb/tb_stub_pkg.sv dv/tb/tb_stub_fic.sv dv/tb/tb_top.sv
TB_C    := dv/tb/tb_dpi.c dv/cmodel/pk_model.c dv/cmodel/pk_model_dpi.c
TB_DEPS := $(wildcard $(ROOT)/dv/tb/*.sv $(ROOT)/dv/tb/*.svh $(ROOT)/dv/tb/*.c $(ROOT)/dv/cmodel/*.[ch])
RTL_DEPS = $(shell find $(ROOT)/rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)

# Lint of the testbench itself is not this build's job, and the RTL is
# linted by the top-level lint target, so warnings do not stop the build.
# Small output files and functions at -O1 build the two devices about eight
# times faster than the defaults and simulate about 15 % slower.
VFLAGS := --binary --timing --assert --timescale 1ps/1ps --x-assign unique --x-initial unique \
          -Wno-fatal -Wno-lint -Wno-style --top-module tb_top -j $(JOBS) \
          --output-split 4000 --output-split-cfuncs 400 \
          +incdir+dv/tb -CFLAGS "-O1 -I$(ROOT)/dv/cmodel" -LDFLAGS "-lz"

.PHONY: all run build cmodel selftest selftest-build clean

all: run

# C model self-test, then the simulator, then every listed run
run:
	@mkdir -p $(BUILD)
	@rc=0; \
	$(MAKE) --no-print-directory cmodel || rc=1; \
	if ! $(MAKE) --no-print-directory build > $(BUILD)/build.log 2>&1; then \
	  echo "FAIL build: top-level testbench did not build (log $(BUILD)/build.log)"; \
	  grep -m5 -E '%Error' $(BUILD)/build.log; rm -f $(BUILD)/rtl/Vtb_top; fi; \
	bash run_tests.sh $(BUILD)/rtl/Vtb_top $(LIST) $(BUILD)/logs $(JOBS) $(BUILD)/build.log || rc=1; \
	exit $$rc

cmodel: $(BUILD)/test_pk_model
	@$(BUILD)/test_pk_model

$(BUILD)/test_pk_model: $(ROOT)/dv/cmodel/test_pk_model.c $(ROOT)/dv/cmodel/pk_model.c $(ROOT)/dv/cmodel/pk_model.h
	@mkdir -p $(BUILD)
	gcc -O2 -Wall -Wextra -o $@ $(ROOT)/dv/cmodel/test_pk_model.c $(ROOT)/dv/cmodel/pk_model.c

build: $(BUILD)/rtl/Vtb_top

$(BUILD)/rtl/Vtb_top: $(TB_DEPS) $(RTL_DEPS)
	@mkdir -p $(BUILD)
	cd $(ROOT) && { git log -1 --format='%h %s' 2>/dev/null; git status --short rtl 2>/dev/null; } > $(BUILD)/rtl_version.txt
	cd $(ROOT) && verilator $(VFLAGS) -Mdir $(BUILD)/rtl -f rtl/pk_fic.f $(TB_SV) $(TB_C)

# The testbench against a behavioural device, to check the environment
# apart from the RTL
selftest: selftest-build cmodel
	@bash run_tests.sh $(BUILD)/stub/Vtb_top $(CURDIR)/selftest.list $(BUILD)/stub_logs $(JOBS) $(BUILD)/stub_build.log
	@TB_XPASS_FAILS=1 bash run_tests.sh $(BUILD)/stub/Vtb_top $(CURDIR)/selftest_faults.list $(BUILD)/stub_fault_logs \
	  $(JOBS) $(BUILD)/stub_build.log

selftest-build: $(BUILD)/stub/Vtb_top

$(BUILD)/stub/Vtb_top: $(TB_DEPS)
	cd $(ROOT) && verilator $(VFLAGS) +define+TB_DUT=tb_stub_fic -Mdir $(BUILD)/stub $(STUB_SV) $(TB_C)

clean:
	rm -rf $(BUILD)
