export PLATFORM = asap7

export DESIGN_NAME ?= mqr_llr_arbiter
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))mqr_rx.sdc

# gate netlist of one unit, synthesized at the build's parameters
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES names no netlist)

# slow corner for the steps, both corners for the timing reports
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the wrappers
MQR_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_64x256 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MQR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MQR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# the 128x64 register file has its 212 M4 pins along one short side, and a
# 2 um channel in front of them left the tracking unit with hundreds of M4
# spacing violations, so units with these macros keep 12 um beside each one
ifneq ($(filter $(DESIGN_NAME),mqr_tracking mqr_fft mqr_crs_est),)
export MACRO_PLACE_HALO = 12 2
endif

# the tracking unit, grown by the derotator's tables, left 582 spacing
# violations and shorts in front of its register files' pins at 40 %
# utilization; at 30 % it routed clean with the 12 um halo (a 20 um halo
# left 6, and 25 % and 35 % left over 240)
ifeq ($(DESIGN_NAME),mqr_tracking)
export CORE_UTILIZATION = 30
endif

# the CRS estimator's 37 single-port macros routed clean with the 12 um halo
# above and about five times their own area
ifeq ($(DESIGN_NAME),mqr_crs_est)
export CORE_UTILIZATION = 20
endif

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.55

# the reset net is buffered only at placement, so the floorplan's repair
# leaves paths from rst_n out and its delays are taken back afterwards
export PRE_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))pnr_floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))pnr_floorplan_post.tcl

# the RE buffer's wide context inputs reach the lane reader with hundreds of
# hold violations after clock tree synthesis, more than the hold repair's
# default buffer budget covers, so it runs again with a larger one
ifeq ($(DESIGN_NAME),mqr_re_buffer)
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))pnr_cts_post.tcl
endif
