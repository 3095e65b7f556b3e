# Team tool commands for the Makefile

TEAM_SIM := poppy
ELAB_TOOL := gatesyn

# Run one seed on the team simulator
# $(1) top, $(2) sources, $(3) seed, $(4) plusargs, $(5) module with random two-state start, $(6) work folder
# A run ends at the error of number ERROR_LIMIT, set in the Makefile.
SIM_TEAM_RUN = $(TEAM_SIM) sim --timescale 1ns/1ps --cache $(6) $(2) --top $(1) --seed $(3) \
	$(if $(ERROR_LIMIT),--stop-after-errors $(ERROR_LIMIT)) \
	$(if $(5),--two-state=random:$(3) $(addprefix --two-state-module ,$(5))) +seed=$(3) $(4)

# Macro define flag of the team simulator
SIM_TEAM_DEFINE = $(addprefix -D,$(1))

# Read the whole design and refuse latches, loops, undriven and multiply driven nets
# $(1) top, $(2) design sources, $(3) macro model files
ELAB_CHECK = $(ELAB_TOOL) lint --top $(1) --rules chip --no-latches \
	$(addprefix --ours ,$(3)) $(addprefix --blackbox ,$(basename $(notdir $(3)))) $(2)

# Tool versions for the record
TEAM_TOOLS_VERSION = for tool in gatesyn laypnr poppy eqcheck; do $$tool --version; done

# Synthesize one top at the slow corner and write its netlist and reports
# $(1) top, $(2) file lists, $(3) libraries with the cells ahead of the macros, $(4) LEF files,
# $(5) constraints, $(6) top parameters, $(7) barred cell patterns, $(8) output folder, $(9) threads
SYNTH_RUN = gatesyn tools/synth.tcl -top $(1) -out $(8) -threads $(9) $(addprefix -list ,$(2)) \
	$(addprefix -lib ,$(3)) $(addprefix -lef ,$(4)) $(addprefix -sdc ,$(5)) $(addprefix -param ,$(6)) \
	$(foreach pattern,$(7),-dont_use '$(pattern)')

# Check the synthesis reports and print the figures
# $(1) top, $(2) output folder, $(3) log, $(4) expected macros as cell:count, $(5) stated period in ps
SYNTH_CHECK = python3 tools/synth_report.py --top $(1) --dir $(2) --log $(3) $(addprefix --macro ,$(4)) --period $(5)

# Write the inner stages of synthesis for the equivalence checker
# $(1) folder, added behind SYNTH_RUN
SYNTH_STAGES = -stages $(1)

# Layout by the OpenROAD flow scripts with the team's router in place of openroad
LAYOUT_FLOW := $(or $(FLOW_HOME),/opt/orfs/flow)/Makefile
LAYOUT_TOOL = $(shell command -v laypnr)

# Lay out one unit from its netlist
# $(1) top, $(2) netlist, $(3) layout config, $(4) work folder, $(5) threads
LAYOUT_RUN = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f $(LAYOUT_FLOW) DESIGN_CONFIG=$(abspath $(3)) \
	DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(2)) WORK_HOME=$(abspath $(4)) \
	OPENROAD_EXE=$(LAYOUT_TOOL) NUM_CORES=$(5)

# Prove a routed netlist equal to its RTL, macros compared at their pins
# $(1) top, $(2) work folder, $(3) routed netlist, $(4) synthesis stages, $(5) cell libraries,
# $(6) macros, $(7) top parameters, $(8) sources
EQUIV_RUN = tools/equivalence.sh $(1) $(2) $(3) $(4) '$(5)' '$(6)' '$(7)' $(8)

# Gate-level runs on the team simulator: specify blocks off, four states from the start
GATE_SIM_OPTIONS := -nospecify
