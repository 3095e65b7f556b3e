# Team tool commands for the Makefile

TEAM_SIM := poppy
ELAB_TOOL := gatesyn

# Run one seed on the team simulator
# $(1) top, $(2) sources, $(3) seed, $(4) plusargs, $(5) module with random two-state start, $(6) work folder
SIM_TEAM_RUN = $(TEAM_SIM) sim --timescale 1ns/1ps --cache $(6) $(2) --top $(1) --seed $(3) \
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
# $(1) top, $(2) output folder, $(3) log, $(4) expected macros as cell:count
SYNTH_CHECK = python3 tools/synth_report.py --top $(1) --dir $(2) --log $(3) $(addprefix --macro ,$(4))
