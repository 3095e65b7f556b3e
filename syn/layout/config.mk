# Layout settings of every unit
# DESIGN_NAME and SYNTH_NETLIST_FILES come from the make call.

export PLATFORM = asap7
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))../constraints.sdc)

# Delay-line, record, history and histogram RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
	$(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Corner figures for the sign-off check
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))corner_report.tcl)

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Make the analyzer's core tall enough for the 167 um history RAM
ifeq ($(DESIGN_NAME),slk_analyzer_top)
export CORE_ASPECT_RATIO = 2
endif

# Fixed macro places of a unit where the macro placer's choice does not route
export MACRO_PLACEMENT_TCL = $(wildcard $(dir $(DESIGN_CONFIG))$(DESIGN_NAME)_macros.tcl)
