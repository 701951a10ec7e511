export PLATFORM = asap7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# UNITS
fth_frz_LIST := rtl/fth_frz.f
fth_frz_MACROS := fakeram7_2048x39
fth_llr_LIST := rtl/fth_llr.f
fth_llr_MACROS := fakeram7_2048x39 fakeregfile_32x46
fth_csr_LIST := rtl/fth_top_units.f
fth_dma_LIST := rtl/fth_top_units.f
fth_srch_LIST := rtl/fth_srch.f
fth_path_LIST := rtl/fth_path_crc.f
fth_crc_LIST := rtl/fth_path_crc.f
fth_enc_LIST := rtl/fth_enc.f
fth_rm_LIST := rtl/fth_rm.f
fth_rm_MACROS := fakeram7_64x256
fth_ras_LIST := rtl/fth_ras.f
fth_pe_LIST := rtl/fth_engine.f
fth_pe_MACROS := fakeram7_64x256
fth_top_LIST := rtl/fth_top.f
fth_top_MACROS := fakeram7_2048x39 fakeregfile_32x46 fakeram7_64x256

# HIERARCHY
# Flat mapping of fth_pe ran past 40 minutes in ABC, so the engine keeps its
# submodules and ABC maps one module at a time. fth_top takes the engine as a
# part, a black box here whose own netlist synth.sh joins before timing. The
# rest of fth_top is flattened, because the flow's hierarchical mode stops at
# a black box that has no area.
fth_pe_HIERARCHICAL := 1
fth_top_PARTS := fth_pe

ifeq ($(strip $($(DESIGN)_LIST)),)
  $(error DESIGN must name a unit of syn/config.mk, got '$(DESIGN)')
endif

export DESIGN_NAME = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)

# File lists nest with -f and name files from the repository root, so they
# are flattened here and repeated files are dropped to keep slang from
# seeing a module twice.
FILE_LIST_EXPAND = cd $(REPO_DIR) && expand() { while read -r word argument; do \
  case "$$word" in -f) expand "$$argument" ;; ""|//*) ;; *) echo "$(REPO_DIR)/$$word" ;; esac; \
  done < "$$1"; }; expand $(1) | awk '!seen[$$0]++'
export VERILOG_FILES := $(shell $(call FILE_LIST_EXPAND,$($(DESIGN)_LIST)))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# FRONT END
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = $(if $($(DESIGN)_HIERARCHICAL),1,0)
export SYNTH_BLACKBOXES = $($(DESIGN)_PARTS)
export ADDER_MAP_FILE :=
export TMPDIR = /tmp

# MACROS
export ADDITIONAL_LEFS = $(foreach macro,$($(DESIGN)_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$($(DESIGN)_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# The report reads only WC, so fth_top loads WC alone. That holds its timing
# run to about 12 GB, and with both corners it did not fit beside other jobs.
fth_top_CORNERS := WC
export CORNER = WC
export CORNERS = $(or $($(DESIGN)_CORNERS),WC BC)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# Units run on a square core sized from their cell and macro area, so
# utilization and placement density may be set per unit.
export CORE_UTILIZATION = $(or $($(DESIGN)_UTILIZATION),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = $(or $($(DESIGN)_DENSITY_ADDON),0.20)
