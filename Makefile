# =============================================================================
# Makefile : lint, elaboration and tests of Pukaki-FIC
# =============================================================================

BUILDS   := fabric_full fabric_reduced mesh_full mesh_reduced
OUT      := build
UNIT_TBS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/Makefile)))))

# Verilator builds compile through ccache where it is installed, with the
# cache in the build folder. The runtime library, which every model
# compiles, and the files a mutant copy shares with the tree then compile
# once per run. Paths below this folder are hashed relative to it, so the
# mutant copies hit the same entries. The depend mode takes the headers from
# the compiler's own dependency output, because running the preprocessor
# first on every miss costs more than the hits save on the large models.
CCACHE := $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
export OBJCACHE       := $(CCACHE)
export CCACHE_DIR     ?= $(abspath $(OUT))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_DEPEND  := 1
endif

# Runs one check, keeps its log and prints one PASS or FAIL line
CHECK = check() { name=$$1; log=$$2; shift 2; mkdir -p $$(dirname $$log); \
  if "$$@" >$$log 2>&1; then echo "PASS $$name"; \
  else echo "FAIL $$name (log $$log)"; tail -n 40 $$log; return 1; fi; }; check

VERILATOR_LINT = verilator --lint-only -Wall --top-module pk_fic rtl/lint/waivers.vlt
SLANG_LINT     = slang --top pk_fic -Weverything -Werror $(SLANG_WAIVERS)

# Slang waivers, each with its reason:
#   unused-def, unused-package-parameter, unused-typedef: the package and the
#     library serve all four builds, so each build leaves some items unused
#   useless-cast: width casts written for every parameter set become no-ops
#     where two widths happen to match
#   unused-but-set-variable: library outputs a unit does not need (FIFO
#     counts) land on named signals, which Verilator's UNUSEDSIGNAL check
#     already covers with a reason at each site
SLANG_WAIVERS = -Wno-unused-def -Wno-unused-package-parameter -Wno-unused-typedef \
                -Wno-useless-cast -Wno-unused-but-set-variable

# Yosys elaboration: no latch, no loop, no undriven or multiply driven net
ELAB_SCRIPT = read_slang -DSYNTHESIS -f syn/asap7/macro_models.f -f rtl/pk_fic_$(1).f --top pk_fic; \
  hierarchy -top pk_fic; proc; flatten; opt_clean; check -assert; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr

.PHONY: all ci lint elab test test-units test-top perf mutants model synth pnr clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix unit-,$(UNIT_TBS))

all: ci

# Every job of ci, builds and simulations alike, takes a slot of the one job
# server of make -j, so the machine is never loaded past its slots. The
# top-level builds and their lists form the longest chain and start first,
# then the mutant rows and the elaboration, the longest single job.
ci: test-top mutants elab test-units lint

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@$(CHECK) lint-verilator-$* $(OUT)/lint/verilator_$*.log $(VERILATOR_LINT) -f rtl/pk_fic_$*.f
	@$(CHECK) lint-slang-$* $(OUT)/lint/slang_$*.log $(SLANG_LINT) -f rtl/pk_fic_$*.f

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@$(CHECK) elab-$* $(OUT)/elab/yosys_$*.log yosys -q -p '$(call ELAB_SCRIPT,$*)'

# Runs one testbench make or script and keeps its output. When it fails
# without a FAIL line, one FAIL line names it, the targets make reported and
# the exit status, because a crashed simulator prints no result of its own.
RUN = run() { name=$$1; log=$$2; shift 2; mkdir -p $$(dirname $$log); \
  { "$$@" 2>&1; echo $$? > $$log.status; } | tee $$log; status=$$(cat $$log.status); \
  if [ "$$status" -ne 0 ] && ! grep -q '^FAIL ' $$log; then \
    targets=$$(sed -n 's/^make[^ ]*: \*\*\* \[[^]]*: \([^]]*\)\] \(.*\)/\1 (\2)/p' $$log | paste -sd, -); \
    echo "FAIL $$name: exited with status $$status and no result line$${targets:+, failed $$targets} (log $$log)"; \
  fi; return $$status; }; run

test: test-top test-units

test-units: $(addprefix unit-,$(UNIT_TBS))

$(addprefix unit-,$(UNIT_TBS)): unit-%:
	@$(RUN) $* $(OUT)/test/$*.log $(MAKE) --no-print-directory -C dv/unit/$* JOBS=1

test-top:
	@$(RUN) top $(OUT)/test/top.log $(MAKE) --no-print-directory -C dv/tb

# Target measurements on two full-profile devices, not in CI
perf:
	@$(MAKE) --no-print-directory -C dv/tb perf

model:
	@$(MAKE) --no-print-directory -C dv/model model

# Mutant rows: every row, or the rows of the units named in MUTANT_UNITS (rtl
# folder or testbench name). CI runs every row.
MUTANT_UNITS ?=

mutants:
	+@$(RUN) mutants $(OUT)/test/mutants.log dv/mutants/run $(MUTANT_UNITS)

# Synthesis and timing of one unit or the whole block, not in CI
UNIT    ?= pk_fic
PROFILE ?= reduced

synth:
	@$(MAKE) --no-print-directory -C syn synth UNIT=$(UNIT) PROFILE=$(PROFILE)

# Layout of one unit at the reduced profile, not in CI
pnr:
	@$(MAKE) --no-print-directory -C syn pnr UNIT=$(UNIT) PROFILE=reduced

clean:
	rm -rf $(OUT)
