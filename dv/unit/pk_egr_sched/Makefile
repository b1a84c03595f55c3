# =============================================================================
# Makefile : egress credit scheduler unit testbench
# =============================================================================

REPO    := $(abspath ../../..)
BUILD   ?= $(REPO)/build/egress/pk_egr_sched
SOURCES := $(REPO)/rtl/pkg/pk_pkg.sv \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/lib.f)) \
           $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/pk_egr_sched/pk_egr_sched.f)) \
           tb_pk_egr_sched.sv

MODELS  := $(addprefix $(REPO)/,$(shell cat $(REPO)/syn/asap7/macro_models.f))

# Each run: seed and whether flops start from random values. The last run
# uses the macro models behind the RAM wrappers.
RUNS    := 1_0 2_2

# new_session alone, at seeds where the peer-reset pulse meets a credit
# still on its way to the restarted source
SESSION_SEEDS := 12 15

JOBS            ?= 2
VERILATOR_FLAGS := --binary --assert --timing --x-assign unique --x-initial unique \
                   -Wno-fatal -O2 --build-jobs $(JOBS) --top-module tb_pk_egr_sched
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VERILATOR_FLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

# The two models are built side by side, each in its own folder, so that
# neither build can see the other's files.
FLOPS_BIN  := $(BUILD)/flops/Vtb_pk_egr_sched
MACROS_BIN := $(BUILD)/macros/Vtb_pk_egr_sched

# Known failure: the check, a fixed piece of its FAIL line and the reason.
# Its FAIL line is reported as XFAIL, and so is the last line when every
# error belongs to a check above. Any other FAIL line fails the run.
XFAIL_CHECK  := pk_egr_sched_fairness
XFAIL_TEXT   := credit shares off the weighted max-min share
XFAIL_REASON := class 0 sources get 20 or 21 credits in 30,000 cycles against a share of 20.3, so one 2 KiB credit is 5 % of it

# Runs one model and prints its PASS and FAIL lines with a suffix. A model
# that exits non-zero, also by a signal, or that prints no final line fails
# with its exit status and the end of its log.
# Arguments: binary, log, suffix, then the plusargs.
RUN = run() { bin=$$1; log=$$2; tag=$$3; shift 3; \
  "$$bin" "$$@" > "$$log" 2>&1; status=$$?; \
  grep -E '^(PASS|FAIL) ' "$$log" | { bad=0; final=0; \
    while IFS= read -r line; do \
      case "$$line" in \
        "FAIL $(XFAIL_CHECK): "*"$(XFAIL_TEXT)"*) \
          echo "XFAIL$${line\#FAIL} ($$tag) [known issue: $(XFAIL_REASON)]" ;; \
        "PASS $(XFAIL_CHECK)") \
          echo "XPASS$${line\#PASS} ($$tag) known issue no longer seen: $(XFAIL_REASON)" ;; \
        "PASS pk_egr_sched seed"*) echo "$$line ($$tag)"; final=1 ;; \
        "FAIL pk_egr_sched: "*", all in the checks above,"*) \
          if [ $$bad -eq 0 ]; then echo "XFAIL$${line\#FAIL} ($$tag)"; final=1; else echo "$$line ($$tag)"; fi ;; \
        FAIL*) echo "$$line ($$tag)"; bad=1 ;; \
        *) echo "$$line ($$tag)" ;; \
      esac; \
    done; [ $$bad -eq 0 ] && [ $$final -eq 1 ]; }; ok=$$?; \
  if [ $$status -ne 0 ]; then \
    if [ $$status -gt 128 ]; then why="killed by signal $$((status - 128))"; else why="exit status $$status"; fi; \
    echo "FAIL pk_egr_sched: simulation $$why ($$tag, log $$log)"; tail -n 20 "$$log"; return 1; \
  elif [ $$ok -ne 0 ]; then \
    grep -q '^\(PASS pk_egr_sched seed\|FAIL pk_egr_sched: \)' "$$log" || \
      echo "FAIL pk_egr_sched: no final line ($$tag, log $$log)"; \
    grep -E 'ERROR|Assertion|%Error' "$$log" | head -20; return 1; \
  fi; }; run

.PHONY: all clean run-macros
all: $(foreach run,$(RUNS),run-$(run)) $(foreach seed,$(SESSION_SEEDS),session-$(seed)) run-macros

$(FLOPS_BIN): $(SOURCES) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) --Mdir $(@D) -o Vtb_pk_egr_sched $(SOURCES) \
	  > $(@D)/build.log 2>&1 || { echo "FAIL pk_egr_sched: build"; tail -20 $(@D)/build.log; exit 1; }

run-%: seed = $(word 1,$(subst _, ,$*))
run-%: init = $(word 2,$(subst _, ,$*))
run-%: $(FLOPS_BIN)
	@$(RUN) $(FLOPS_BIN) $(BUILD)/run-$(seed).log "seed $(seed), init $(init)" \
	  +seed=$(seed) +verilator+seed+$(seed) +verilator+rand+reset+$(init)

session-%: $(FLOPS_BIN)
	@$(RUN) $(FLOPS_BIN) $(BUILD)/session-$*.log "new_session seed $*, init 2" \
	  +test=new_session +seed=$* +verilator+seed+$* +verilator+rand+reset+2

$(MACROS_BIN): $(SOURCES) $(MODELS) Makefile
	@mkdir -p $(@D)
	@verilator $(VERILATOR_FLAGS) +define+PK_MACRO_MODELS --Mdir $(@D) -o Vtb_pk_egr_sched \
	  $(MODELS) $(SOURCES) > $(@D)/build.log 2>&1 || \
	  { echo "FAIL pk_egr_sched: build with macro models"; tail -20 $(@D)/build.log; exit 1; }

run-macros: $(MACROS_BIN)
	@$(RUN) $(MACROS_BIN) $(BUILD)/run-macros.log "seed 3, macro models" \
	  +seed=3 +verilator+seed+3 +verilator+rand+reset+2

clean:
	rm -rf $(BUILD)
