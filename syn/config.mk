# Jackdaw-DAS on ASAP7
export PLATFORM = asap7

# Name each run by its nickname, which is the module unless it is a reduced layout below
export DESIGN_NICKNAME ?= jd_top

# Reduced layouts of the units past 40,000 cells
ifeq ($(DESIGN_NICKNAME),jd_dc_mf_8taps)
export DESIGN_NAME = jd_dc_mf
export VERILOG_TOP_PARAMS = Taps 8
else ifeq ($(DESIGN_NICKNAME),jd_phase_demod_1stage)
export DESIGN_NAME = jd_phase_demod
export VERILOG_TOP_PARAMS = Stages 1
else ifeq ($(DESIGN_NICKNAME),jd_pc_fft_64)
export DESIGN_NAME = jd_pc_fft
export VERILOG_TOP_PARAMS = Length 64
else ifeq ($(DESIGN_NICKNAME),jd_pc_fft_16)
export DESIGN_NAME = jd_pc_fft
export VERILOG_TOP_PARAMS = Length 16
else ifeq ($(DESIGN_NICKNAME),jd_pc_ifft_16)
export DESIGN_NAME = jd_pc_fft
export VERILOG_TOP_PARAMS = Length 16 Inverse 1 InWidth 36 OutWidth 46 FracBits 12
else ifeq ($(DESIGN_NICKNAME),jd_pc_ifft_rotate)
export DESIGN_NAME = jd_pc_fft_rotate
export VERILOG_TOP_PARAMS = Length 1024 Period 1024 Inverse 1 InWidth 44 OutWidth 44 Shift 22
else ifeq ($(DESIGN_NICKNAME),jd_pc_fft_rotate_last)
export DESIGN_NAME = jd_pc_fft_rotate
export VERILOG_TOP_PARAMS = Length 1024 Period 16 Inverse 0 InWidth 30 OutWidth 30 Shift 22
else ifeq ($(DESIGN_NICKNAME),jd_pc_fft_line_512)
export DESIGN_NAME = jd_pc_fft_stage
export VERILOG_TOP_PARAMS = Delay 512 InWidth 15 Rotate 0 RotateBit 0 Inverse 0
else ifeq ($(DESIGN_NICKNAME),jd_pc_ifft_line_512)
export DESIGN_NAME = jd_pc_fft_stage
export VERILOG_TOP_PARAMS = Delay 512 InWidth 45 Rotate 1 RotateBit 8 Inverse 1

# Synthesis of the compressor's inverse engine alone
else ifeq ($(DESIGN_NICKNAME),jd_pc_ifft)
export DESIGN_NAME = jd_pc_fft
export VERILOG_TOP_PARAMS = Inverse 1 InWidth 36 OutWidth 46 FracBits 12
else ifeq ($(DESIGN_NICKNAME),jd_pc_ifft_64)
export DESIGN_NAME = jd_pc_fft
export VERILOG_TOP_PARAMS = Length 64 Inverse 1 InWidth 36 OutWidth 46 FracBits 12
endif
export DESIGN_NAME ?= $(DESIGN_NICKNAME)

# Sources and constraints
export JD_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(JD_ROOT)/,$(shell grep -v -e '^\#' -e '^ *$$' $(JD_ROOT)/rtl/jd_top.f))
export SDC_FILE = $(JD_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Keep the hierarchy, so that ABC maps each module on its own. Mapping the flattened design
# had not finished after 50 minutes, most of it in the matched filter's multipliers.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MEMORY_MAX_BITS = 4096

# Macros behind the RAM wrapper
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
	$(PLATFORM_DIR)/lef/fakeram_256x64.lef \
	$(PLATFORM_DIR)/lef/fakeram_256x128.lef \
	$(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# Floorplan and placement
# The compressor's small modules get a larger core than their cells need, because the event queue has
# more pins than a core of its size can place, and the tall fakeram macros do not fit in a square
# core sized for the other modules' few cells.
ifeq ($(DESIGN_NICKNAME),jd_pc_events)
export CORE_UTILIZATION ?= 8
else ifeq ($(DESIGN_NICKNAME),jd_pc_flags)
export CORE_UTILIZATION ?= 20
else ifeq ($(DESIGN_NICKNAME),jd_pc_outbuf)
export CORE_UTILIZATION ?= 15
else ifeq ($(DESIGN_NICKNAME),jd_pc_hmem)
export CORE_UTILIZATION ?= 15
else ifeq ($(DESIGN_NICKNAME),jd_pc_blocks)
export CORE_UTILIZATION ?= 25
else ifeq ($(DESIGN_NICKNAME),jd_pc_fft_line_512)
export CORE_UTILIZATION ?= 20
else ifeq ($(DESIGN_NICKNAME),jd_pc_ifft_line_512)
export CORE_UTILIZATION ?= 25
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export SKIP_LAST_GASP ?= 1

# Repair hold to a margin, because the fakeram macros need 50 ps of hold at the fast corner and the
# extracted wires after detailed routing come out a few picoseconds faster than the global-route estimate.
# The reduced matched filter's coefficient memory still missed by 0.7 ps with 20 ps, so it gets 35 ps.
ifeq ($(DESIGN_NICKNAME),jd_dc_mf_8taps)
export HOLD_SLACK_MARGIN ?= 35
endif
export HOLD_SLACK_MARGIN ?= 20
