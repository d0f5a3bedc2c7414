# OpenROAD flow on ASAP7, one unit per run

ZM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME ?= zm_ctl
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Expand the file lists
zm_files = $(addprefix $(dir $(1)),$(shell grep -v -e '^[-+]' -e '^$$' $(1))) \
  $(foreach list,$(shell sed -n 's/^-F //p' $(1)),$(call zm_files,$(dir $(1))$(list)))

export VERILOG_FILES := $(call zm_files,$(ZM_ROOT)/rtl/zm.f)
export VERILOG_INCLUDE_DIRS = $(ZM_ROOT)/rtl/include $(ZM_ROOT)/rtl/common
export SDC_FILE = $(ZM_ROOT)/syn/pnr/constraint.sdc
export POST_FINAL_REPORT_TCL = $(ZM_ROOT)/syn/pnr/signoff.tcl

# Small build parameters
ZM_P ?= 4
ZM_NTAPS ?= 25
ZM_NPHASES ?= 16
ZM_TOP_FILE := $(filter %/$(DESIGN_NAME).v,$(VERILOG_FILES))
zm_param = $(if $(shell grep -l 'parameter *$(1)\b' $(ZM_TOP_FILE)),$(1) $(2))
ZM_UNIT_PARAMS := $(call zm_param,P,$(ZM_P)) $(call zm_param,NTAPS,$(ZM_NTAPS)) \
  $(call zm_param,NPHASES,$(ZM_NPHASES))

# Repeated modules laid out alone take the parameters that their unit
# gives them at P = 4. TEST_PHASE 16 is the first test phase off the
# axes (22.5 degrees), and NEGATE 10 (4'b1010) is the sign pattern of the
# real output parts. Stage 0 of the forward FFT has the most twiddles
# that are not trivial.
ZM_MODULE_PARAMS_zm_adapt_grad_coef = NADAPT 4
ZM_MODULE_PARAMS_zm_adapt_dd = NADAPT 4
ZM_MODULE_PARAMS_zm_cpr_hold = P 4 NPHASES 16 SIDE_W 52
ZM_MODULE_PARAMS_zm_cpr_dist_pair = TEST_PHASE 16
ZM_MODULE_PARAMS_zm_cpr_window_phase = P 4 HB 4
ZM_MODULE_PARAMS_zm_mimo_dot = A_W 12 B_W 16 OUT_W 30 NEGATE 10
ZM_MODULE_PARAMS_zm_tr_farrow_lane = P 4 RANGE 8
ZM_MODULE_PARAMS_zm_foe_lane = P 4
ZM_MODULE_PARAMS_zm_ingress_lane = P 4
ZM_MODULE_PARAMS_zm_ingress_sample = STAT 1
ZM_MODULE_PARAMS_zm_cdeq_fft_stage = N 16 DW 16 STAGE 0
ZM_MODULE_PARAMS_zm_cdeq_coef_bin = DW 16 CW 12 SHIFT 11
export VERILOG_TOP_PARAMS := $(or $(ZM_MODULE_PARAMS_$(DESIGN_NAME)),$(ZM_UNIT_PARAMS))

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.50
export TNS_END_PERCENT = 100

# Capture banks of zm_mon
ifeq ($(DESIGN_NAME),zm_mon)
  ZM_RAMS = fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram7_256x256
  export ADDITIONAL_LEFS = $(foreach ram,$(ZM_RAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
  export ADDITIONAL_LIBS = $(foreach ram,$(ZM_RAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
  export MACRO_PLACE_HALO = 2 2
  export GDS_ALLOW_EMPTY = fake.*
  export CORE_UTILIZATION = 30
endif

# Units whose register tree is balanced to large macros or wide input
# banks take their input launch from a register clock pin of their own.
# They also repair hold to 40 ps above zero on the global-route parasitics,
# because their register tree is the deepest and the extracted parasitics
# of the routed zm_mon gave hold slacks up to 25 ps lower at BC than the
# estimate it was repaired on.
ifneq ($(filter $(DESIGN_NAME),zm_mon zm_demap),)
  export ZM_INPUT_LAUNCH = register
  export HOLD_SLACK_MARGIN = 40
endif

# The quarter-wave table of zm_sincos is inferred as two 512 x 11 ROMs,
# which Yosys maps to gates. Raise the memory limit to exactly their size
# so that a RAM written in behavioural code is still caught.
ifneq ($(filter $(DESIGN_NAME),zm_foe_lane zm_adapt_dd),)
  export SYNTH_MEMORY_MAX_BITS = 5632
endif

# The hold of zm_cpr keeps its symbols in an array of 32 slots of 192 bits
# that shifts by one slot a beat, which Yosys maps to flops. Raise the
# memory limit to exactly its size.
ifeq ($(DESIGN_NAME),zm_cpr_hold)
  export SYNTH_MEMORY_MAX_BITS = 6144
endif
