# Unit layout configuration for the OpenROAD flow (ASAP7)

export DESIGN_NAME ?= rk_recip
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = asap7

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(shell sed -e 's/\#.*//' $(ROOT)/rtl/rk_rx.f | awk 'NF && $$1 !~ /^[-+]/ {print "$(ROOT)/" $$1}')
export VERILOG_INCLUDE_DIRS = $(ROOT)/rtl
export VERILOG_TOP_PARAMS ?=
export SDC_FILE = $(ROOT)/syn/constraints.sdc

# Register-file macros for the stores of rk_ram over 4,096 bits
RAM_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export VERILOG_DEFINES = -DRK_RAM_MACRO
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Map with the area script of ABC, because the five mapping rounds of the
# speed script did not finish rk_cdiv in 26 minutes on the shared machine.
# Setup paths are left to the repair steps of the flow.
export ABC_AREA = 1
export SYNTH_HIERARCHICAL ?= 0
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Repair hold to 20 ps beyond the target. The extracted parasitics of the
# routed rk_recip took 1.5 ps more than the repair had left on a BC hold path.
export HOLD_SLACK_MARGIN ?= 20
export REPAIR_BUFFER_PERCENT ?= 100
export PRE_CTS_TCL = $(ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ROOT)/syn/repair.tcl

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.55

# rk_cpr_line_fix has 3,087 ports, which do not fit the edge of a die at
# 45 percent utilization, so its die is made larger
ifeq ($(DESIGN_NAME),rk_cpr_line_fix)
export CORE_UTILIZATION = 12
endif

# Die size for the pins of wide-port designs
# The die must be large enough for every port at two tracks apart, so these
# designs take a lower utilization than the logic alone would need.
ifeq ($(DESIGN_NAME),rk_upd_write)
export CORE_UTILIZATION = 7
endif
ifeq ($(DESIGN_NAME),rk_ctl_regs)
export CORE_UTILIZATION = 20
endif
ifeq ($(DESIGN_NAME),rk_tr_godard)
export CORE_UTILIZATION = 30
endif

# Hold repair rounds of small port-fed designs
# Almost every register of these designs takes its input straight from a
# port, so the hold chains against the 20 ps minimum input delay need more
# buffers than the design has cells, which takes more than one repair call.
ifneq ($(filter $(DESIGN_NAME),rk_ctl_axil rk_ctl_tap rk_ctl_cfg rk_ctl_regs rk_ctl_status rk_ctl_mon_norm rk_ctl_mon_scale),)
export REPAIR_ROUNDS = 4
endif
# The hold buffers of rk_ctl_axil come to twice its own cells, so its core is
# sized to hold them.
ifeq ($(DESIGN_NAME),rk_ctl_axil)
export CORE_UTILIZATION = 15
endif
