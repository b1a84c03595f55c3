# =============================================================================
# Makefile : top-level testbench build and regression
# =============================================================================

ROOT  := $(abspath ../..)
BUILD := $(ROOT)/build/tb
JOBS  ?= $(shell nproc)
# Job slots of run when no job server is given. Under make -j the builds and
# runs take the slots of the calling make instead, and BUILD_JOBS applies
# only to a build started without one.
BUILD_JOBS ?= $(JOBS)
# Verilator groups the model into this many files per speed class whatever
# the core count, so every machine compiles the same files.
OUTPUT_GROUPS ?= 8
LIST  ?= $(CURDIR)/tests.list
MESH_LIST ?= $(CURDIR)/mesh.list
MACRO_LIST ?= $(CURDIR)/macros.list
THREE_LIST ?= $(CURDIR)/three.list

# A list chosen on the command line runs alone; the default list brings the
# mesh, macro-model and three-device lists with it
RUN_MESH := $(if $(filter $(CURDIR)/tests.list,$(LIST)),1)

TB_SV   := dv/tb/tb_if.sv dv/tb/tb_pkg.sv dv/tb/tb_top.sv
STUB_SV := rtl/pkg/pk_pkg.sv dv/tb/tb_if.sv dv/tb/tb_pkg.sv dv/tb/tb_stub_pkg.sv dv/tb/tb_stub_fic.sv dv/tb/tb_top.sv
TB_C    := dv/tb/tb_dpi.c dv/cmodel/pk_model.c dv/cmodel/pk_model_dpi.c
MODELS  := $(shell cat $(ROOT)/syn/asap7/macro_models.f)
TB_DEPS := $(wildcard $(ROOT)/dv/tb/*.sv $(ROOT)/dv/tb/*.svh $(ROOT)/dv/tb/*.c $(ROOT)/dv/cmodel/*.[ch])
RTL_DEPS = $(shell find $(ROOT)/rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)

# Lint of the testbench itself is not this build's job, and the RTL is
# linted by the top-level lint target, so warnings do not stop the build.
# Small output files and functions at -O1 build the two devices about eight
# times faster than the defaults and simulate about 15 % slower.
VFLAGS := --binary --timing --assert --timescale 1ps/1ps --x-assign unique --x-initial unique \
          -Wno-fatal -Wno-lint -Wno-style --top-module tb_top --build-jobs $(BUILD_JOBS) \
          --output-split 4000 --output-split-cfuncs 400 --output-groups $(OUTPUT_GROUPS) \
          +incdir+dv/tb -CFLAGS "-O1 -I$(ROOT)/dv/cmodel" -LDFLAGS "-lz"
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VFLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

.PHONY: all run run-fabric run-mesh run-macros run-three build build-mesh build-macros build-three cmodel \
        selftest selftest-build perf perf-build clean

all: run

# C model self-test, then each simulator and its listed runs. The mesh and
# macro-model builds go alongside the fabric one, so that their runs do not
# wait for the whole fabric list. Without a job server from the caller, one
# of JOBS slots is made here for all three builds and their runs.
run:
	@mkdir -p $(BUILD)
	@case "$$MAKEFLAGS" in *jobserver-auth*) slots= ;; *) slots="-j $(JOBS)" ;; esac; \
	rc=0; \
	$(MAKE) --no-print-directory cmodel || rc=1; \
	$(MAKE) --no-print-directory $$slots run-fabric $(if $(RUN_MESH),run-mesh run-macros run-three) || rc=1; \
	exit $$rc

run-fabric:
	@mkdir -p $(BUILD)
	@if ! $(MAKE) --no-print-directory build > $(BUILD)/build.log 2>&1; then \
	  echo "FAIL build: top-level testbench did not build (log $(BUILD)/build.log)"; \
	  grep -m5 -E '%Error' $(BUILD)/build.log; rm -f $(BUILD)/rtl/Vtb_top; fi; \
	bash run_tests.sh $(BUILD)/rtl/Vtb_top $(LIST) $(BUILD)/logs $(JOBS) $(BUILD)/build.log

# The reduced mesh build, its two devices wired link to link
run-mesh:
	@mkdir -p $(BUILD)
	@if ! $(MAKE) --no-print-directory build-mesh > $(BUILD)/mesh_build.log 2>&1; then \
	  echo "FAIL build: mesh testbench did not build (log $(BUILD)/mesh_build.log)"; \
	  grep -m5 -E '%Error' $(BUILD)/mesh_build.log; rm -f $(BUILD)/mesh/Vtb_top; fi; \
	bash run_tests.sh $(BUILD)/mesh/Vtb_top $(MESH_LIST) $(BUILD)/mesh_logs $(JOBS) $(BUILD)/mesh_build.log

# The reduced fabric build with every RAM wrapper on the ASAP7 macro models,
# run only from random initial state
run-macros:
	@mkdir -p $(BUILD)
	@if ! $(MAKE) --no-print-directory build-macros > $(BUILD)/macros_build.log 2>&1; then \
	  echo "FAIL build: macro-model testbench did not build (log $(BUILD)/macros_build.log)"; \
	  grep -m5 -E '%Error' $(BUILD)/macros_build.log; rm -f $(BUILD)/macros/Vtb_top; fi; \
	TB_INITS=rand TB_TAG=macros bash run_tests.sh $(BUILD)/macros/Vtb_top $(MACRO_LIST) $(BUILD)/macros_logs \
	  $(JOBS) $(BUILD)/macros_build.log

# Three reduced fabric devices on the fabric-element model (TB_THREE), for
# the tests that need a healthy pair beside a third device
run-three:
	@mkdir -p $(BUILD)
	@if ! $(MAKE) --no-print-directory build-three > $(BUILD)/three_build.log 2>&1; then \
	  echo "FAIL build: three-device testbench did not build (log $(BUILD)/three_build.log)"; \
	  grep -m5 -E '%Error' $(BUILD)/three_build.log; rm -f $(BUILD)/three/Vtb_top; fi; \
	TB_TAG=three bash run_tests.sh $(BUILD)/three/Vtb_top $(THREE_LIST) $(BUILD)/three_logs $(JOBS) \
	  $(BUILD)/three_build.log

cmodel: $(BUILD)/test_pk_model
	@$(BUILD)/test_pk_model

$(BUILD)/test_pk_model: $(ROOT)/dv/cmodel/test_pk_model.c $(ROOT)/dv/cmodel/pk_model.c $(ROOT)/dv/cmodel/pk_model.h
	@mkdir -p $(BUILD)
	gcc -O2 -Wall -Wextra -o $@ $(ROOT)/dv/cmodel/test_pk_model.c $(ROOT)/dv/cmodel/pk_model.c -lm

build: $(BUILD)/rtl/Vtb_top

$(BUILD)/rtl/Vtb_top: $(TB_DEPS) $(RTL_DEPS)
	@mkdir -p $(BUILD)
	cd $(ROOT) && { git log -1 --format='%h %s' 2>/dev/null; git status --short rtl 2>/dev/null; } > $(BUILD)/rtl_version.txt || true
	cd $(ROOT) && verilator $(VFLAGS) -Mdir $(BUILD)/rtl -f rtl/pk_fic.f $(TB_SV) $(TB_C)

# Target measurements on two devices of the full profile
PERF_LIST ?= $(CURDIR)/perf.list

perf: cmodel
	@mkdir -p $(BUILD)
	@if ! $(MAKE) --no-print-directory perf-build > $(BUILD)/full_build.log 2>&1; then \
	  echo "FAIL build: full-profile testbench did not build (log $(BUILD)/full_build.log)"; \
	  grep -m5 -E '%Error' $(BUILD)/full_build.log; rm -f $(BUILD)/full/Vtb_top; fi
	@TB_RUN_LIMIT=$${TB_RUN_LIMIT:-3600} bash run_tests.sh $(BUILD)/full/Vtb_top $(PERF_LIST) $(BUILD)/full_logs $(JOBS) \
	  $(BUILD)/full_build.log

perf-build: $(BUILD)/full/Vtb_top

$(BUILD)/full/Vtb_top: $(TB_DEPS) $(RTL_DEPS)
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VFLAGS) +define+TB_FULL -Mdir $(BUILD)/full -f rtl/pk_fic.f $(TB_SV) $(TB_C)

build-mesh: $(BUILD)/mesh/Vtb_top

$(BUILD)/mesh/Vtb_top: $(TB_DEPS) $(RTL_DEPS)
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VFLAGS) +define+TB_MESH -Mdir $(BUILD)/mesh -f rtl/pk_fic.f $(TB_SV) $(TB_C)

build-three: $(BUILD)/three/Vtb_top

$(BUILD)/three/Vtb_top: $(TB_DEPS) $(RTL_DEPS)
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VFLAGS) +define+TB_THREE -Mdir $(BUILD)/three -f rtl/pk_fic.f $(TB_SV) $(TB_C)

build-macros: $(BUILD)/macros/Vtb_top

$(BUILD)/macros/Vtb_top: $(TB_DEPS) $(RTL_DEPS) $(addprefix $(ROOT)/,$(MODELS))
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VFLAGS) +define+PK_MACRO_MODELS -Mdir $(BUILD)/macros $(MODELS) -f rtl/pk_fic.f \
	  $(TB_SV) $(TB_C)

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
