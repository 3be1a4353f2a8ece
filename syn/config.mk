export PLATFORM = asap7
export DESIGN_NAME ?= dmsc_tag_pipe
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef $(PLATFORM_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55

# HOOKS
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))reset_timing.tcl
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl
