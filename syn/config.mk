export PLATFORM = asap7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# UNITS
fth_frz_LIST := rtl/fth_frz.f
fth_frz_MACROS := fakeram7_2048x39
fth_llr_LIST := rtl/fth_llr.f
fth_llr_MACROS := fakeram7_256x256 fakeregfile_32x46
fth_csr_LIST := rtl/fth_top_units.f
# fth_top gives the register block three log ports
fth_csr_PARAMS := LOG_PORTS 3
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
fth_pbch_LIST := rtl/fth_pbch.f
fth_pbch_MACROS := fakeram_32x46
fth_top_LIST := rtl/fth_top.f
fth_top_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeregfile_32x46 fakeram7_64x256

# HIERARCHY
# Flat mapping of fth_pe ran past 40 minutes in ABC, so the engine keeps its
# submodules and ABC maps one module at a time. fth_top takes the engine as a
# part, a black box here whose own netlist synth.sh joins before timing. The
# rest of fth_top is flattened, because the flow's hierarchical mode stops at
# a black box that has no area.
fth_pe_HIERARCHICAL := 1
fth_top_PARTS := fth_pe

# ONE-ENGINE TOP LEVEL
# fth_top at NUM_ENGINES = 1 for the gate-level tests. It joins the same
# engine netlist as fth_top.
fth_top_e1_TOP := fth_top
fth_top_e1_PARAMS := NUM_ENGINES 1
fth_top_e1_LIST := rtl/fth_top.f
fth_top_e1_MACROS := $(fth_top_MACROS)
fth_top_e1_PARTS := fth_pe
fth_top_e1_CORNERS := WC

# REDUCED RUNS
# A unit past 40,000 cells is laid out by its submodules, each a run of its
# own, and a submodule still past that size at the proof size of fth_pkg
# (list size 4, N = 16) or at a smaller parameter. A run names its top
# module when that differs from the run name.
fth_crc_proof_LIST := rtl/fth_path_crc.f
fth_crc_proof_TOP := fth_crc
fth_crc_proof_DEFINES := -D FTH_PROOF_SIZE
fth_pe_leaf_LIST := rtl/fth_engine.f
# Engine modules at list size 8
fth_pe_prog_LIST := rtl/fth_engine.f
fth_pe_ptr_LIST := rtl/fth_engine.f
fth_pe_seq_LIST := rtl/fth_engine.f
fth_pe_bits_LIST := rtl/fth_engine.f
fth_pe_bits_MACROS := fakeram7_64x256
fth_pe_decide_LIST := rtl/fth_engine.f
fth_pe_array_LIST := rtl/fth_engine.f
fth_pe_ports_LIST := rtl/fth_engine.f
fth_pe_restart_LIST := rtl/fth_engine.f
# One frame and the shared pipeline at the proof size, in place of the
# whole proof-size engine
fth_pe_frame_proof_LIST := rtl/fth_engine.f
fth_pe_frame_proof_TOP := fth_pe_frame
fth_pe_frame_proof_DEFINES := -D FTH_PROOF_SIZE
fth_pe_frame_proof_MACROS := fakeram7_64x256
fth_pe_core_proof_LIST := rtl/fth_engine.f
fth_pe_core_proof_TOP := fth_pe_core
fth_pe_core_proof_DEFINES := -D FTH_PROOF_SIZE
fth_pe_wide_mem_LIST := rtl/fth_engine.f
fth_pe_wide_mem_MACROS := fakeram7_64x256
# The two largest stages of the partial sums of one frame
fth_pe_psum_s8_LIST := rtl/fth_engine.f
fth_pe_psum_s8_TOP := fth_pe_psum_stage
fth_pe_psum_s8_PARAMS := STAGE 8
fth_pe_psum_s7_LIST := rtl/fth_engine.f
fth_pe_psum_s7_TOP := fth_pe_psum_stage
fth_pe_psum_s7_PARAMS := STAGE 7
fth_crc_buf_LIST := rtl/fth_path_crc.f
fth_llr_ingest_LIST := rtl/fth_llr.f
fth_llr_stage_LIST := rtl/fth_llr.f
fth_llr_stage_MACROS := fakeregfile_32x46
# One of the sixteen LLR sub-banks, the RAM wrapper at the parameters that
# fth_llr gives it. The macro name reaches slang as a string literal.
fth_llr_bank_LIST := rtl/fth_llr.f
fth_llr_bank_TOP := fth_ram_sp
fth_llr_bank_PARAMS := WORDS 256 DATA_W 128 MACRO {"fakeram7_256x256"}
fth_llr_bank_MACROS := fakeram7_256x256
# The macro is 84 um tall, more than the side of a core at 40 %, so the
# core is sized at 30 % (about 99 um).
fth_llr_bank_UTILIZATION := 30
# fth_pe_ports has 1,099 pins on about 900 cells, more than the edge of a
# core at 40 % can hold, so its core is sized at 14 %.
fth_pe_ports_UTILIZATION := 14
# Stage 7 of the partial sums has about 3,500 pins on 26,000 cells, so its
# core is sized at 25 % to give the pin placer room on the edge.
fth_pe_psum_s7_UTILIZATION := 25
# The CRC entry buffer is wiring-bound: both runs at 40 % left thousands of
# violations in the later passes of detailed routing, so its core is sized
# at 30 %.
fth_crc_buf_UTILIZATION := 30
fth_frz_mask_LIST := rtl/fth_frz.f
fth_frz_crc_LIST := rtl/fth_frz.f
fth_frz_walk_LIST := rtl/fth_frz.f
fth_frz_store_LIST := rtl/fth_frz.f
fth_frz_store_MACROS := fakeram7_2048x39
fth_srch_accept_LIST := rtl/fth_srch.f
fth_srch_slot_LIST := rtl/fth_srch.f
fth_srch_rank_LIST := rtl/fth_srch.f
fth_srch_disp_LIST := rtl/fth_srch.f
fth_srch_rec_LIST := rtl/fth_srch.f
fth_srch_sum_LIST := rtl/fth_srch.f
fth_enc_crc_LIST := rtl/fth_enc.f
fth_enc_ins_LIST := rtl/fth_enc.f
fth_enc_xform_LIST := rtl/fth_enc.f
fth_rm_prep_LIST := rtl/fth_rm.f
fth_rm_cw_store_LIST := rtl/fth_rm.f
fth_rm_walk_LIST := rtl/fth_rm.f
fth_rm_select_LIST := rtl/fth_rm.f
fth_rm_pack_LIST := rtl/fth_rm.f
fth_rm_fbuf_LIST := rtl/fth_rm.f
fth_rm_fbuf_MACROS := fakeram7_64x256
fth_rm_drain_LIST := rtl/fth_rm.f
# The output job queue of fth_rm with its mark stamps, at the width of
# fth_rm_out_job_t
fth_rm_queue_LIST := rtl/fth_rm.f
fth_rm_queue_TOP := fth_rm_fifo
fth_rm_queue_PARAMS := WIDTH 106 DEPTH 4 MARK_STAMP 1

# COVERAGE RUNS
# Stages 6 to 0 of the partial sums of one frame
fth_pe_psum_s6_LIST := rtl/fth_engine.f
fth_pe_psum_s6_TOP := fth_pe_psum_stage
fth_pe_psum_s6_PARAMS := STAGE 6
fth_pe_psum_s5_LIST := rtl/fth_engine.f
fth_pe_psum_s5_TOP := fth_pe_psum_stage
fth_pe_psum_s5_PARAMS := STAGE 5
fth_pe_psum_s4_LIST := rtl/fth_engine.f
fth_pe_psum_s4_TOP := fth_pe_psum_stage
fth_pe_psum_s4_PARAMS := STAGE 4
fth_pe_psum_s3_LIST := rtl/fth_engine.f
fth_pe_psum_s3_TOP := fth_pe_psum_stage
fth_pe_psum_s3_PARAMS := STAGE 3
fth_pe_psum_s2_LIST := rtl/fth_engine.f
fth_pe_psum_s2_TOP := fth_pe_psum_stage
fth_pe_psum_s2_PARAMS := STAGE 2
fth_pe_psum_s1_LIST := rtl/fth_engine.f
fth_pe_psum_s1_TOP := fth_pe_psum_stage
fth_pe_psum_s1_PARAMS := STAGE 1
fth_pe_psum_s0_LIST := rtl/fth_engine.f
fth_pe_psum_s0_TOP := fth_pe_psum_stage
fth_pe_psum_s0_PARAMS := STAGE 0
# Event counters of fth_top
fth_top_cnt_LIST := rtl/fth_top.f
# fth_llr serving one engine, with one load port
fth_llr_e1_LIST := rtl/fth_llr.f
fth_llr_e1_TOP := fth_llr
fth_llr_e1_PARAMS := NUM_ENGINES 1
fth_llr_e1_MACROS := $(fth_llr_MACROS)

# LEAF RUNS
# fth_pe_leaf is laid out by its submodules. The run of one path's sort and
# running list stands for all eight paths, and the frame flags with the
# rate-0 queues are the other run.
fth_pe_leaf_path_LIST := rtl/fth_engine.f
fth_pe_leaf_path_LAYOUT_GB := 3
fth_pe_leaf_frame_LIST := rtl/fth_engine.f
fth_pe_leaf_frame_LAYOUT_GB := 4

# SYNTHESIS ONLY
# Past the size of a layout run, so these are taken by make synth alone.
fth_pe_proof_LIST := rtl/fth_engine.f
fth_pe_proof_TOP := fth_pe
fth_pe_proof_DEFINES := -D FTH_PROOF_SIZE
fth_pe_proof_MACROS := fakeram7_64x256
fth_pe_psum_LIST := rtl/fth_engine.f
fth_llr_load_LIST := rtl/fth_llr.f
# The load ports with a window of four words in place of eight, which
# shortens their worst path and so stands for no part of the layout
fth_llr_load_window4_LIST := rtl/fth_llr.f
fth_llr_load_window4_TOP := fth_llr_load
fth_llr_load_window4_PARAMS := WINDOW 4

ifeq ($(strip $($(DESIGN)_LIST)),)
  $(error DESIGN must name a unit of syn/config.mk, got '$(DESIGN)')
endif

export DESIGN_NAME = $(or $($(DESIGN)_TOP),$(DESIGN))
export VERILOG_TOP_PARAMS = $($(DESIGN)_PARAMS)

export VERILOG_DEFINES = $($(DESIGN)_DEFINES)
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

# LAYOUT RUNS
# Plain make pnr takes every run below. A run's expected peak memory in GB
# (<run>_LAYOUT_GB, 6 unless set) lets syn/pnr.sh start runs side by side
# while their sum fits the memory it finds free. The figures are the peaks
# of earlier runs, rounded up, or for a run that has not finished, the peak
# of a run of about its size.
LAYOUT_RUNS := fth_ras fth_csr fth_dma fth_pbch fth_path \
  fth_llr_ingest fth_llr_stage fth_llr_bank \
  fth_llr_e1 \
  fth_pe_leaf_path fth_pe_leaf_frame fth_pe_wide_mem fth_pe_psum_s8 fth_pe_psum_s7 fth_pe_psum_s6 fth_pe_psum_s5 \
  fth_pe_psum_s4 fth_pe_psum_s3 fth_pe_psum_s2 fth_pe_psum_s1 fth_pe_psum_s0 \
  fth_pe_prog fth_pe_ptr fth_pe_seq fth_pe_bits \
  fth_pe_decide fth_pe_array fth_pe_ports fth_pe_restart \
  fth_pe_frame_proof fth_pe_core_proof fth_crc_proof fth_crc_buf \
  fth_frz_mask fth_frz_crc fth_frz_walk fth_frz_store \
  fth_srch_accept fth_srch_slot fth_srch_rank fth_srch_disp fth_srch_rec fth_srch_sum \
  fth_enc_crc fth_enc_ins fth_enc_xform \
  fth_rm_prep fth_rm_cw_store fth_rm_walk fth_rm_select fth_rm_pack fth_rm_fbuf \
  fth_rm_drain fth_rm_queue fth_top_cnt

# PARTS WITHOUT A RUN
# Logic of the block that no run of LAYOUT_RUNS stands for at its shipped
# size. Plain make pnr fails on each of these by name, and a part leaves the
# list only when a run that holds it with its worst path passes.
#   fth_llr_own          skid register, sub-bank write and address selects
#                        and ECC counters of fth_llr at four engines
#                        (fth_llr_e1 holds them for one engine)
#   fth_llr_load_w8      the four load ports at the window of eight words,
#                        with their chain of read choices
#   fth_frz_own          requests, arbitration, slot key table and reference
#                        counts of fth_frz
#   fth_srch_own         the logic of fth_srch around its submodules
#   fth_enc_own          the two RAMs and the logic of fth_enc around its
#                        submodules
#   fth_rm_own           the header queue and the logic of fth_rm around its
#                        submodules
#   fth_pe_own           frame selects, path request pick and result
#                        multiplexers of fth_pe
#   fth_pe_psum_select   the beat output select of fth_pe_psum
#   fth_pe_llr_mem_l8    the stage 0 to 6 LLR flops at list size 8
#   fth_pe_core_l8       the logic of fth_pe_core at list size 8
#   fth_crc_l8           the logic of fth_crc at list size 8 with CRC24
#   fth_top_own          the logic of fth_top around its units
LAYOUT_UNCOVERED := fth_llr_own fth_llr_load_w8 fth_frz_own fth_srch_own fth_enc_own \
  fth_rm_own fth_pe_own fth_pe_psum_select fth_pe_llr_mem_l8 fth_pe_core_l8 fth_crc_l8 \
  fth_top_own

fth_llr_e1_LAYOUT_GB := 13
fth_dma_LAYOUT_GB := 13
fth_pe_psum_s8_LAYOUT_GB := 13
fth_pe_core_proof_LAYOUT_GB := 12
fth_path_LAYOUT_GB := 10
fth_pe_ptr_LAYOUT_GB := 10
fth_pe_psum_s7_LAYOUT_GB := 10
fth_frz_store_LAYOUT_GB := 10
fth_csr_LAYOUT_GB := 9
fth_enc_xform_LAYOUT_GB := 8
fth_crc_proof_LAYOUT_GB := 8
fth_crc_buf_LAYOUT_GB := 7
fth_pe_wide_mem_LAYOUT_GB := 8
fth_frz_mask_LAYOUT_GB := 7
fth_frz_crc_LAYOUT_GB := 7
fth_pe_frame_proof_LAYOUT_GB := 7
fth_pe_bits_LAYOUT_GB := 7
fth_srch_slot_LAYOUT_GB := 8
fth_enc_ins_LAYOUT_GB := 8
fth_rm_cw_store_LAYOUT_GB := 8
fth_pe_prog_LAYOUT_GB := 5
fth_frz_walk_LAYOUT_GB := 5
fth_llr_ingest_LAYOUT_GB := 4
fth_llr_stage_LAYOUT_GB := 4
fth_llr_bank_LAYOUT_GB := 4
fth_pe_seq_LAYOUT_GB := 4
fth_pe_ports_LAYOUT_GB := 4
fth_pe_restart_LAYOUT_GB := 4
fth_ras_LAYOUT_GB := 4
fth_rm_drain_LAYOUT_GB := 4
fth_rm_queue_LAYOUT_GB := 4
fth_pbch_LAYOUT_GB := 5
fth_pe_psum_s6_LAYOUT_GB := 5
fth_pe_psum_s5_LAYOUT_GB := 4
fth_pe_psum_s4_LAYOUT_GB := 3
fth_pe_psum_s3_LAYOUT_GB := 3
fth_pe_psum_s2_LAYOUT_GB := 2
fth_pe_psum_s1_LAYOUT_GB := 2
fth_pe_psum_s0_LAYOUT_GB := 2
export LAYOUT_GB = $(or $($(DESIGN)_LAYOUT_GB),6)

# TIME LIMITS
# A layout run stops at its limit, which allows for a machine shared with
# other jobs.
fth_ras_LAYOUT_LIMIT := 90m
export LAYOUT_LIMIT = $(or $($(DESIGN)_LAYOUT_LIMIT),240m)

# FLOORPLAN AND PLACEMENT
# Units run on a square core sized from their cell and macro area, so
# utilization and placement density may be set per unit.
export CORE_UTILIZATION = $(or $($(DESIGN)_UTILIZATION),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = $(or $($(DESIGN)_DENSITY_ADDON),0.20)

# TIMING REPAIR
# Hold is repaired to 20 ps past zero, because the repair after global
# routing works on estimated wires and a port path fixed to exactly zero
# there can end a few picoseconds short after detailed routing. fth_pe_bits
# takes 10 ps, because at 20 ps the hold buffers on its macro write data
# reach the repair's limit of buffers in clock tree synthesis.
fth_pe_bits_HOLD_MARGIN := 10
export HOLD_SLACK_MARGIN = $(or $($(DESIGN)_HOLD_MARGIN),20)
