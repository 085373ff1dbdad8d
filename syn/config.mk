export PLATFORM = asap7

# DESIGN
# The Makefile names the unit and the build, and hands over the synthesized
# netlist and its SDC in place of the flow's own synthesis.
export DESIGN_NAME     ?= rb_home_slice
export DESIGN_NICKNAME  = riverbank
export SYNTH_NETLIST_FILES ?= $(LAYOUT_NETLIST)
export SDC_FILE         = $(dir $(DESIGN_CONFIG))constraints.sdc

# MACROS
# The RAM wrappers map every array over 4,096 bits to these two macros.
MACRO_NAMES = fakeram7_256x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# Setup and hold are signed off at both the slow and the fast corner.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55

# Units with wide flit ports and little logic need more die edge than their
# cells give at the usual utilization, or the pins do not fit.
PIN_LIMITED_UNITS = rb_mesh_in rb_egress
ifneq ($(filter $(DESIGN_NAME),$(PIN_LIMITED_UNITS)),)
export CORE_UTILIZATION = 25
endif

# MACRO PLACEMENT
# The router reached many register-file pins of these units through vias
# whose M4 enclosure lands too close to the macros' own supply stripes. The
# script places the macros in back-to-back pairs facing open channels and
# blocks the via layer over the strip behind each pin edge.
MACRO_GRID_UNITS = rb_data_buffer rb_io_port rb_req_buffer
ifneq ($(filter $(DESIGN_NAME),$(MACRO_GRID_UNITS)),)
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl
endif

# REPORTS
# The sign-off check reads the slack of each corner and the routed state from
# the report that this hook writes after the flow's own final report.
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_signoff.tcl
