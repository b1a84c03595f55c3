# =============================================================================
# Makefile : link unit testbench of pk_seg, pk_ftx and pk_frx
# =============================================================================

ROOT    := $(abspath ../../..)
BUILD   ?= $(ROOT)/build/link/tb
LIB     ?= $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/lib.f))
SEED    ?= 1
JOBS    ?= 2
TESTS   := seg_rate peer_reset traffic corrupt flap no_route side_queue reset rx_stall pool_burst pool_surplus \
           pool_link_down pool_move pool_plane pool_spread pool_skew pool_fewest silent_link
# The mesh build has no reachability, so its run leaves out those two tests
MESH_TESTS := traffic corrupt flap reset rx_stall pool_surplus
# Runs on the macro models of the RAM wrappers
MACRO_TESTS := seg_rate traffic flap side_queue pool_burst
MODELS      := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/syn/asap7/macro_models.f))

RTL := $(ROOT)/rtl/pkg/pk_pkg.sv $(LIB) \
       $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/pk_seg/pk_seg.f $(ROOT)/rtl/pk_ftx/pk_ftx.f $(ROOT)/rtl/pk_frx/pk_frx.f))
TB  := tb_seg_model.sv tb_link.sv tb_crc.c

VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          --top-module tb_link -CFLAGS -O1 -LDFLAGS -lz
# Compile without the precompiled header: a header that the compiler
# finds unusable (seen under load) otherwise fails the build.
VFLAGS += -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="

.PHONY: all build run mesh macros $(TESTS) clean

# The two builds run one after the other, because two Verilator builds of
# this testbench at once have broken each other's precompiled headers
all:
	@$(MAKE) --no-print-directory run
	@$(MAKE) --no-print-directory macros

$(BUILD)/Vtb_link: $(RTL) $(TB)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD) -o Vtb_link $(RTL) $(TB)

build: $(BUILD)/Vtb_link

# Each test runs from a random initial state on a fixed seed
run: $(BUILD)/Vtb_link
	@fail=0; for t in $(TESTS); do \
	  timeout 300 $(BUILD)/Vtb_link +test=$$t +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    > $(BUILD)/$$t.log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|INFO)" $(BUILD)/$$t.log; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS $$t" $(BUILD)/$$t.log; then \
	    grep -q "^FAIL $$t" $(BUILD)/$$t.log || echo "FAIL $$t: exit $$rc, see $(BUILD)/$$t.log"; fail=1; fi; \
	done; exit $$fail

# Reduced mesh build, one spray group of four links toward the peer
$(BUILD)/mesh/Vtb_link: $(RTL) $(TB)
	mkdir -p $(BUILD)/mesh
	verilator $(VFLAGS) -DTB_MESH --Mdir $(BUILD)/mesh -o Vtb_link $(RTL) $(TB)

mesh: $(BUILD)/mesh/Vtb_link
	@fail=0; for t in $(MESH_TESTS); do \
	  timeout 300 $(BUILD)/mesh/Vtb_link +test=$$t +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    > $(BUILD)/mesh/$$t.log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|INFO)" $(BUILD)/mesh/$$t.log | sed 's/^\(PASS\|FAIL\|INFO\) /\1 mesh_/'; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS $$t" $(BUILD)/mesh/$$t.log; then \
	    grep -q "^FAIL $$t" $(BUILD)/mesh/$$t.log || echo "FAIL mesh_$$t: exit $$rc, see $(BUILD)/mesh/$$t.log"; fail=1; fi; \
	done; exit $$fail

# Reduced fabric build with every RAM wrapper on its macro models
$(BUILD)/macros/Vtb_link: $(RTL) $(TB) $(MODELS)
	mkdir -p $(BUILD)/macros
	verilator $(VFLAGS) -DPK_MACRO_MODELS --Mdir $(BUILD)/macros -o Vtb_link $(MODELS) $(RTL) $(TB)

macros: $(BUILD)/macros/Vtb_link
	@fail=0; for t in $(MACRO_TESTS); do \
	  timeout 300 $(BUILD)/macros/Vtb_link +test=$$t +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    > $(BUILD)/macros/$$t.log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|INFO)" $(BUILD)/macros/$$t.log | sed 's/^\(PASS\|FAIL\|INFO\) /\1 macros_/'; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS $$t" $(BUILD)/macros/$$t.log; then \
	    grep -q "^FAIL $$t" $(BUILD)/macros/$$t.log || echo "FAIL macros_$$t: exit $$rc, see $(BUILD)/macros/$$t.log"; fail=1; fi; \
	done; exit $$fail

$(TESTS): $(BUILD)/Vtb_link
	$(BUILD)/Vtb_link +test=$@ +verilator+seed+$(SEED) +verilator+rand+reset+2

clean:
	rm -rf $(BUILD)
