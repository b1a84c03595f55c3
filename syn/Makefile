# =============================================================================
# Makefile : synthesis and slow-corner timing of one design
# =============================================================================

# make -C syn synth UNIT=pk_reo PROFILE=reduced

ROOT     := $(abspath $(CURDIR)/..)
UNIT     ?= pk_fic
PROFILE  ?= reduced
TOPOLOGY ?= fabric
VARIANT  := $(TOPOLOGY)_$(PROFILE)
WORK     := $(ROOT)/build/synth/$(UNIT)
RESULTS  := $(WORK)/results/asap7/$(UNIT)/$(VARIANT)
SUMMARY  := $(WORK)/timing_$(VARIANT).rpt

FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK) FLOW_VARIANT=$(VARIANT) \
  UNIT=$(UNIT) PROFILE=$(PROFILE) TOPOLOGY=$(TOPOLOGY)

.PHONY: synth synth-locked timing pnr pnr-locked check-setup clean

# One synthesis at a time on the machine, with its virtual memory capped, so
# that a large unit fails alone instead of exhausting the machine
SYNTH_MEMORY_KB ?= 16000000
SYNTH_LOCK      := $(ROOT)/build/synth.lock

synth: check-setup
	flock $(SYNTH_LOCK) $(MAKE) --no-print-directory synth-locked

synth-locked:
	ulimit -v $(SYNTH_MEMORY_KB) && $(FLOW) synth
	@$(MAKE) --no-print-directory timing

# Layout of one unit through detailed route, with the same lock. Placement
# and routing need more memory than synthesis (about 18 GB for 60,000 cells).
PNR_MEMORY_KB ?= 22000000

pnr: check-setup
	@test "$(UNIT)" != pk_fic || { echo "make pnr takes one unit, UNIT=<unit>"; exit 1; }
	flock $(SYNTH_LOCK) $(MAKE) --no-print-directory pnr-locked

pnr-locked:
	ulimit -v $(PNR_MEMORY_KB) && $(FLOW) route

# Timing of the netlist that synth left, without running synthesis again
timing:
	PK_LIBS="$$($(FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	PK_DONT_USE="$$($(FLOW) -s print-DONT_USE_CELLS | sed -n 's/^DONT_USE_CELLS: //p')" \
	PK_DB=$(RESULTS)/1_synth.odb \
	PK_SDC=$(CURDIR)/constraint.sdc \
	PK_TOP=$(UNIT) \
	PK_VARIANT=$(VARIANT) \
	PK_MEMORY_LIMIT="$(or $(SYNTH_MEMORY_MAX_BITS),4096 (flow default))" \
	PK_SUMMARY=$(SUMMARY) \
	  openroad -no_init -no_splash -exit $(CURDIR)/sta.tcl > $(WORK)/sta_$(VARIANT).log 2>&1 || \
	  { tail -n 20 $(WORK)/sta_$(VARIANT).log; exit 1; }
	@sed -n '1,/^$$/p' $(SUMMARY)

# A unit is built with its default BUILD, which PK_UNIT_PROFILE_FULL turns
# from the reduced into the full fabric build
UNIT_DEFINES := $(if $(filter full,$(PROFILE)),-DPK_UNIT_PROFILE_FULL)

check-setup:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test "$(UNIT)" = pk_fic -o -f $(ROOT)/rtl/$(UNIT)/$(UNIT).f || \
	  { echo "no file list for $(UNIT)"; exit 1; }
	@test "$(UNIT)" = pk_fic -o "$(TOPOLOGY)" = fabric || \
	  { echo "$(UNIT) takes only TOPOLOGY=fabric"; exit 1; }
	@mkdir -p $(WORK)
	@slang -q --top pk_syn_build_check $(if $(filter pk_fic,$(UNIT)),,$(UNIT_DEFINES)) \
	  $(ROOT)/rtl/pkg/pk_pkg.sv $(CURDIR)/pk_syn_build_check.sv

clean:
	rm -rf $(WORK)
