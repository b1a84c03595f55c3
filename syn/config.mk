# =============================================================================
# config.mk : OpenROAD flow setup for pk_fic and its units
# =============================================================================

# Pass UNIT (pk_fic or one unit), PROFILE (reduced or full) and TOPOLOGY
# (fabric or mesh) on the flow's command line. A unit is built with its
# default BUILD, the fabric build of PROFILE, so only pk_fic takes the mesh
# topology.

PK_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PK_ROOT    := $(patsubst %/,%,$(dir $(PK_SYN_DIR)))

UNIT     ?= pk_fic
PROFILE  ?= reduced
TOPOLOGY ?= fabric

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# A file list holds one source per line, "-f list" to nest another list and
# "-GNAME=value" for a top-level parameter. The flow expands every variable
# once without arguments, hence the guard on the list name.
pk_list_items  = $(if $(1),$(shell sed -E 's/^-f[[:space:]]+/-f:/' $(PK_ROOT)/$(1)))
pk_list_files  = $(foreach item,$(call pk_list_items,$(1)),$(if $(filter -f:%,$(item)),$(call pk_list_files,$(item:-f:%=%)),$(if $(filter -%,$(item)),,$(PK_ROOT)/$(item))))
pk_list_params = $(foreach item,$(call pk_list_items,$(1)),$(if $(filter -f:%,$(item)),$(call pk_list_params,$(item:-f:%=%)),$(subst =, ,$(filter -G%,$(item)))))

ifeq ($(UNIT),pk_fic)
  PK_FILE_LIST              = rtl/pk_fic_$(TOPOLOGY)_$(PROFILE).f
  export VERILOG_FILES      = $(call pk_list_files,$(PK_FILE_LIST))
  export VERILOG_TOP_PARAMS = $(patsubst -G%,%,$(call pk_list_params,$(PK_FILE_LIST)))
else
  export VERILOG_DEFINES    = $(if $(filter full,$(PROFILE)),-DPK_UNIT_PROFILE_FULL)
  export VERILOG_FILES      = $(PK_ROOT)/rtl/pkg/pk_pkg.sv \
                              $(call pk_list_files,rtl/lib.f) \
                              $(call pk_list_files,rtl/$(UNIT)/$(UNIT).f)
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = $(UNIT)
export DESIGN_NICKNAME    = $(UNIT)
export SDC_FILE           = $(PK_SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

# Every macro the RAM wrappers can choose. The choice depends on the array
# sizes of each build, so all of them are listed. Their Liberty views make
# them black boxes in synthesis.
PK_MACROS = fakeram7_256x256   \
            fakeram7_64x256    \
            fakeram7_2048x39   \
            fakeram7_256x32    \
            fakeram7_256x34    \
            fakeram7_128x64    \
            fakeram7_64x21     \
            fakeram7_64x25     \
            fakeram7_64x28     \
            fakeregfile_128x64 \
            fakeregfile_64x64  \
            fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(PK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform adder map puts extracted full adders on the smallest ASAP7
# adder cells. Left empty, adders keep the flow's Kogge-Stone carry tree.
export ADDER_MAP_FILE =

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
