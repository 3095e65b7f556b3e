# Salakot-PSD build and test

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-builtin-rules

BUILD := build
DESIGN_LIST := rtl/slk_top.f
MODEL_LIST := rtl/slk_models.f
CHECK_LIST := rtl/slk_checkers.f
LINT_WAIVERS := rtl/slk_lint.vlt
ANALYZER_LIST := rtl/slk_analyzer_top.f
ANALYZER_CHECK_LIST := rtl/slk_analyzer_checkers.f
GAIN_LIST := rtl/slk_gain_top.f
GAIN_CHECK_LIST := rtl/slk_gain_checkers.f
FILTER_LIST := rtl/slk_filter_top.f
FILTER_CHECK_LIST := rtl/slk_filter_checkers.f
SIMULATORS := team verilator icarus

# Errors, failed assertions included, after which a simulator ends the run
ERROR_LIMIT := 100

include tools/tools.mk

# Files named by a mix of .f lists and sources. Each list is read once and kept,
# because the test rules ask for the same lists thousands of times.
list_files = $(or $(list_files_$(1)),$(eval list_files_$(1) := $(shell grep -Ev '^\s*($$|[-+]|//)' $(1)))$(list_files_$(1)))
list_sources = $(filter-out %.f,$(1)) $(foreach list,$(filter %.f,$(1)),$(call list_files,$(list)))
file_args = $(foreach file,$(1),$(if $(filter %.f,$(file)),-f $(file),$(file)))

MODEL_FILES := $(call list_sources,$(MODEL_LIST))
DESIGN_FILES := $(call list_sources,$(DESIGN_LIST))

# Design tops: the whole block once it exists, its units until then
UNIT_TOPS := $(basename $(notdir $(filter-out %_pkg.sv %_if.sv,$(DESIGN_FILES))))
DESIGN_TOPS := $(if $(filter rtl/slk_top.sv,$(DESIGN_FILES)),slk_top,$(UNIT_TOPS))
ANALYZER_FILES := $(call list_sources,$(ANALYZER_LIST))
ANALYZER_TOPS := $(if $(filter rtl/slk_analyzer_top.sv,$(ANALYZER_FILES)),slk_analyzer_top)
GAIN_FILES := $(call list_sources,$(GAIN_LIST))
GAIN_TOPS := $(if $(filter rtl/slk_gain_top.sv,$(GAIN_FILES)),slk_gain_top)
FILTER_FILES := $(call list_sources,$(FILTER_LIST))
FILTER_TOPS := $(if $(filter rtl/slk_filter_top.sv,$(FILTER_FILES)),slk_filter_top)

VERILATOR_LINT := verilator --quiet --lint-only -Wall $(LINT_WAIVERS)
# Every Verilator build counts lines, branches and cover points, so one run serves both
# make test and make coverage. The coverage counters keep the integrator's bank write
# block whole, so Verilator reports a loop through the gate sums' read issue that an
# uninstrumented build splits apart. The loop settles in one more evaluation pass, so
# it is waived here.
VERILATOR_SIM := verilator --binary --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique \
	--coverage-line --coverage-user -Wno-UNOPTFLAT -j 0 $(LINT_WAIVERS)

# Compile the Verilator builds through ccache where it is installed. The builds then
# share the run-time library, and a mutant's build recompiles only the files its fault
# changed. The mutants' copies of the tree take this cache from the environment.
OBJCACHE := $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR

SLANG := slang -q -Wextra --allow-toplevel-iface-ports
ICARUS := iverilog -g2012

# Test registration: fragments add names to TESTS and set the name_ variables
TESTS :=
include $(sort $(wildcard dv/unit/*/unit.mk)) $(wildcard dv/tb/top.mk)
include $(wildcard dv/analyzer/analyzer.mk)
include $(wildcard dv/gain/gain.mk)
include $(wildcard dv/filter/filter.mk)

T ?= $(TESTS)

.PHONY: ci lint elab test coverage formal synth pnr mutants clean versions

# Everything CI runs, each step with the machine's cores
JOBS ?= $(shell nproc)

# Tests and measurements share one call, and so do coverage, the proofs and the
# mutants, so the long runs of one overlap the short runs of the others. The
# mutants take their baselines from the runs of the first call.
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) -j$(JOBS) test test-top_registers_netlist-icarus measure
	$(MAKE) -j$(JOBS) coverage formal mutants MUTANT_JOBS=$(JOBS)

# Lint every shipped build
lint:
	@echo "lint: tops $(DESIGN_TOPS)"
	@for file in $(wildcard rtl/*.sv); do \
	  grep -qx "$$file" $(DESIGN_LIST) $(MODEL_LIST) $(CHECK_LIST) $(ANALYZER_LIST) $(ANALYZER_CHECK_LIST) \
	    $(GAIN_LIST) $(GAIN_CHECK_LIST) $(FILTER_LIST) $(FILTER_CHECK_LIST) \
	    || echo "NOTE: $$file is in no file list"; \
	done
	@for top in $(DESIGN_TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR_LINT) -f $(MODEL_LIST) -f $(DESIGN_LIST) -f $(CHECK_LIST) --top-module $$top; \
	  echo "lint: slang $$top"; \
	  $(SLANG) -f $(MODEL_LIST) -f $(DESIGN_LIST) -f $(CHECK_LIST) --top $$top; \
	done
	@for top in $(ANALYZER_TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR_LINT) -f $(MODEL_LIST) -f $(ANALYZER_LIST) -f $(ANALYZER_CHECK_LIST) --top-module $$top; \
	  echo "lint: slang $$top"; \
	  $(SLANG) -f $(MODEL_LIST) -f $(ANALYZER_LIST) -f $(ANALYZER_CHECK_LIST) --top $$top; \
	done
	@for top in $(GAIN_TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR_LINT) -f $(GAIN_LIST) -f $(GAIN_CHECK_LIST) --top-module $$top; \
	  echo "lint: slang $$top"; \
	  $(SLANG) -f $(GAIN_LIST) -f $(GAIN_CHECK_LIST) --top $$top; \
	done
	@for top in $(FILTER_TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR_LINT) -f $(FILTER_LIST) -f $(FILTER_CHECK_LIST) --top-module $$top; \
	  echo "lint: slang $$top"; \
	  $(SLANG) -f $(FILTER_LIST) -f $(FILTER_CHECK_LIST) --top $$top; \
	done
	@echo "PASS lint"

# Elaborate the design for synthesis
elab:
	@for top in $(DESIGN_TOPS); do \
	  echo "elab: $$top"; \
	  $(call ELAB_CHECK,$$top,-f $(DESIGN_LIST),$(MODEL_FILES)); \
	done
	@for top in $(ANALYZER_TOPS); do \
	  echo "elab: $$top"; \
	  $(call ELAB_CHECK,$$top,-f $(ANALYZER_LIST),$(MODEL_FILES)); \
	done
	@for top in $(GAIN_TOPS); do \
	  echo "elab: $$top"; \
	  $(call ELAB_CHECK,$$top,-f $(GAIN_LIST),); \
	done
	@for top in $(FILTER_TOPS); do \
	  echo "elab: $$top"; \
	  $(call ELAB_CHECK,$$top,-f $(FILTER_LIST),); \
	done
	@echo "PASS elab"

# Test runs
# Each run leaves build/test/NAME/SIM/SEED/run.log and a result file of one word
test_sims = $(filter $(SIMULATORS),$($(1)_SIMS))
test_checks = $(if $(filter undefined,$(origin $(1)_CHECKS)),$(CHECK_LIST),$($(1)_CHECKS))
test_sources = $(call list_sources,$(MODEL_LIST) $($(1)_FILES))
uniq = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))
check_sources = $(filter-out $(call test_sources,$(1)),$(call uniq,$(call list_sources,$(call test_checks,$(1)))))
test_defines = $($(1)_DEFINES)
# Icarus image of a test, its own unless the test names a shared one in name_VVP
icarus_image = $(or $($(1)_VVP),$(BUILD)/test/$(1)/icarus/sim.vvp)
# Verilator binary of a test, shared by the directed cases of one testbench through name_VBUILD
verilator_binary = $(if $($(1)_VBUILD),$(BUILD)/vbuild/$($(1)_VBUILD)/obj/sim,$(BUILD)/test/$(1)/verilator/obj/sim)
verilator_deps = $(MODEL_LIST) $($(1)_FILES) $(call test_checks,$(1)) $(call test_sources,$(1)) \
	$(call check_sources,$(1)) $(LINT_WAIVERS)

# Count the results of a set of runs and fail on any failure or missing result
define summarize
	@pass=0; fail=0; \
	for result in $(1); do \
	  if [ -f $$result ] && [ "$$(cat $$result)" = PASS ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "failed: $$(dirname $$result)"; fi; \
	done; \
	echo "$(2): $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]
endef

# Judge one run from its exit code and log. Verilator goes on past a failed assertion below
# its error limit and exits 0, so its time-stamped error lines count as well.
define judge
	if [ $$status -eq 0 ] && grep -Eq '^PASS' $(1)/run.log \
	    && ! grep -Eq '^(\[[0-9]+\] )?(FAIL|ERROR|%Error|%Fatal|FATAL)' $(1)/run.log; then \
	  echo PASS > $(1)/result; echo "PASS $(2)"; \
	else \
	  echo FAIL > $(1)/result; echo "FAIL $(2) (exit $$status, log $(1)/run.log)"; \
	fi
endef

# Build one Verilator binary
# $(1) test whose sources are used, $(2) binary
define verilator_build
$(2): $(call verilator_deps,$(1))
	@echo "build: $(or $($(1)_VBUILD),$(1)) verilator"
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@$(VERILATOR_SIM) --top-module $($(1)_TOP) -Mdir $$(@D) -o sim $(addprefix -D,$(call test_defines,$(1))) \
	  -f $(MODEL_LIST) $(call file_args,$($(1)_FILES)) $(call check_sources,$(1)) \
	  > $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }
endef

define sim_rules
$(if $($(1)_VBUILD),,$(call verilator_build,$(1),$(call verilator_binary,$(1))))

$(if $($(1)_VVP),,$(call icarus_image,$(1))): $(MODEL_LIST) $($(1)_FILES) $(call test_sources,$(1))
	@echo "build: $(1) icarus"
	@mkdir -p $$(@D)
	@$(ICARUS) -o $$@ -s $($(1)_TOP) $(addprefix -D,$(call test_defines,$(1))) \
	  -f $(MODEL_LIST) $(call file_args,$($(1)_FILES)) 2>&1 | tee $$(@D)/build.log
	@! grep -q -i error $$(@D)/build.log

$(foreach seed,$($(1)_SEEDS),$(eval $(call seed_rules,$(1),$(seed))))

test-$(1)-team: $(foreach seed,$($(1)_SEEDS),run-$(1)-team-$(seed))
	$$(call summarize,$(foreach seed,$($(1)_SEEDS),$(BUILD)/test/$(1)/team/$(seed)/result),test-$(1)-team)

test-$(1)-verilator: $(foreach seed,$($(1)_SEEDS),run-$(1)-verilator-$(seed))
	$$(call summarize,$(foreach seed,$($(1)_SEEDS),$(BUILD)/test/$(1)/verilator/$(seed)/result),test-$(1)-verilator)

test-$(1)-icarus: $(foreach seed,$($(1)_SEEDS),run-$(1)-icarus-$(seed))
	$$(call summarize,$(foreach seed,$($(1)_SEEDS),$(BUILD)/test/$(1)/icarus/$(seed)/result),test-$(1)-icarus)

test-$(1): $(foreach sim,$(call test_sims,$(1)),$(foreach seed,$($(1)_SEEDS),run-$(1)-$(sim)-$(seed)))
	$$(call summarize,$(foreach sim,$(call test_sims,$(1)),$(foreach seed,$($(1)_SEEDS),$(BUILD)/test/$(1)/$(sim)/$(seed)/result)),test-$(1))

.PHONY: test-$(1) test-$(1)-team test-$(1)-verilator test-$(1)-icarus
endef

define seed_rules
run-$(1)-team-$(2): $($(1)_PRE)
	@echo "run: $(1) team seed $(2)"
	@dir=$(BUILD)/test/$(1)/team/$(2); rm -rf $$$$dir; mkdir -p $$$$dir; status=0; \
	$(call SIM_TEAM_RUN,$($(1)_TOP),$(call SIM_TEAM_DEFINE,$(call test_defines,$(1))) -f $(MODEL_LIST) \
	  $(call file_args,$($(1)_FILES)) $(call check_sources,$(1)),$(2),$($(1)_ARGS),$($(1)_DUT),$(BUILD)/test/$(1)/team/cache) \
	  2>&1 | tee $$$$dir/run.log || status=$$$$?; \
	$$(call judge,$$$$dir,$(1) team seed $(2))

# A shared binary is linked into the test's own folder, where a mutant run looks for it
run-$(1)-verilator-$(2): $(call verilator_binary,$(1)) $($(1)_PRE)
	@echo "run: $(1) verilator seed $(2)"
	@$(if $($(1)_VBUILD),mkdir -p $(BUILD)/test/$(1)/verilator/obj && \
	  ln -sfn $(CURDIR)/$(call verilator_binary,$(1)) $(BUILD)/test/$(1)/verilator/obj/sim;)
	@dir=$(BUILD)/test/$(1)/verilator/$(2); rm -rf $$$$dir; mkdir -p $$$$dir; status=0; \
	$(call verilator_binary,$(1)) +verilator+rand+reset+2 +verilator+seed+$(2) \
	  +verilator+error+limit+$(ERROR_LIMIT) +verilator+coverage+file+$$$$dir/coverage.dat \
	  +seed=$(2) $($(1)_ARGS) 2>&1 | tee $$$$dir/run.log || status=$$$$?; \
	$$(call judge,$$$$dir,$(1) verilator seed $(2))

run-$(1)-icarus-$(2): $(call icarus_image,$(1)) $($(1)_PRE)
	@echo "run: $(1) icarus seed $(2)"
	@dir=$(BUILD)/test/$(1)/icarus/$(2); rm -rf $$$$dir; mkdir -p $$$$dir; status=0; \
	vvp -n $(call icarus_image,$(1)) +seed=$(2) $($(1)_ARGS) 2>&1 | tee $$$$dir/run.log || status=$$$$?; \
	$$(call judge,$$$$dir,$(1) icarus seed $(2))

.PHONY: run-$(1)-team-$(2) run-$(1)-verilator-$(2) run-$(1)-icarus-$(2)
endef

# The directed cases of each testbench top share one Verilator binary
$(foreach entry,$(TOP_DIRECTED),$(eval top_$(call top_field,$(entry),1)_VBUILD := top))
$(foreach entry,$(ANALYZER_DIRECTED),$(eval analyzer_$(call top_field,$(entry),1)_VBUILD := analyzer))
$(foreach entry,$(GAIN_DIRECTED),$(eval gain_$(call top_field,$(entry),1)_VBUILD := gain))
$(foreach entry,$(FILTER_DIRECTED),$(eval filter_$(call top_field,$(entry),1)_VBUILD := filter))
VBUILDS := $(sort $(foreach name,$(TESTS),$($(name)_VBUILD)))
$(foreach build,$(VBUILDS),$(eval $(call verilator_build,$(firstword $(foreach name,$(TESTS),$(if $(filter $(build),$($(name)_VBUILD)),$(name)))),$(BUILD)/vbuild/$(build)/obj/sim)))

$(foreach name,$(TESTS),$(eval $(call sim_rules,$(name))))

test: $(foreach name,$(T),$(foreach sim,$(call test_sims,$(name)),$(foreach seed,$($(name)_SEEDS),run-$(name)-$(sim)-$(seed))))
	$(call summarize,$(foreach name,$(T),$(foreach sim,$(call test_sims,$(name)),$(foreach seed,$($(name)_SEEDS),$(BUILD)/test/$(name)/$(sim)/$(seed)/result))),test)

# Line, branch and cover point coverage over Verilator runs of the unit tests and directed cases
include dv/coverage/coverage.mk

# Formal proofs: fragments add names to FORMAL and set name_SBY
FORMAL :=
include $(sort $(wildcard dv/formal/*/formal.mk))

# Each proof runs as a target of its own, so make -j runs them side by side
define formal_rules
formal-run-$(1):
	@mkdir -p $(BUILD)/formal; echo "formal: $(1)"; \
	if sby -f -d $(BUILD)/formal/$(1) $($(1)_SBY) > $(BUILD)/formal/$(1).log 2>&1; then \
	  echo PASS > $(BUILD)/formal/$(1).result; echo "PASS formal $(1)"; \
	else echo FAIL > $(BUILD)/formal/$(1).result; echo "FAIL formal $(1) (log $(BUILD)/formal/$(1).log)"; fi

.PHONY: formal-run-$(1)
endef

$(foreach name,$(FORMAL),$(eval $(call formal_rules,$(name))))

formal: $(addprefix formal-run-,$(FORMAL))
	@[ -n "$(strip $(FORMAL))" ] || { echo "FAIL formal: no proofs registered"; exit 1; }
	$(call summarize,$(foreach name,$(FORMAL),$(BUILD)/formal/$(name).result),formal)

# Synthesis at the slow corner
ASAP7 := $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7
CELL_LIBS := $(foreach kind,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,$(ASAP7)/lib/NLDM/asap7sc7p5t_$(kind))
MACRO_CELLS := fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64
# The macro libraries count in nanoseconds, so they come after the cells that set picoseconds
SYNTH_LIBS := $(CELL_LIBS) $(foreach macro,$(MACRO_CELLS),$(ASAP7)/lib/NLDM/$(macro).lib)
SYNTH_LEFS := $(ASAP7)/lef/asap7_tech_1x_201209.lef $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(foreach macro,$(MACRO_CELLS),$(ASAP7)/lef/$(macro).lef)
SYNTH_CONSTRAINTS := syn/constraints.sdc syn/unplaced.sdc
# The stated clock, 500 MHz: synthesis or a layout timed at any other period fails its check
CLOCK_PERIOD_PS := 2000
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS := $(shell nproc)
slk_top_PARAMS := NUM_CHANNELS=16
slk_top_MACROS := fakeram7_256x32:36 fakeregfile_128x64:4
slk_analyzer_top_LIST := $(ANALYZER_LIST)
slk_analyzer_top_MACROS := fakeram7_2048x39:1 fakeregfile_128x64:4
slk_gain_top_LIST := $(GAIN_LIST)
slk_gain_top_MACROS :=
slk_filter_top_LIST := $(FILTER_LIST)
slk_filter_top_MACROS :=

# Each top leaves build/synth/TOP with its log, netlist, reports and summary
synth_list = $(or $($(1)_LIST),$(DESIGN_LIST))

define synth_rules
synth-$(1):
	@echo "synth: $(1)"
	@rm -rf $(BUILD)/synth/$(1) && mkdir -p $(BUILD)/synth/$(1)
	@$(call SYNTH_RUN,$(1),$(call synth_list,$(1)),$(SYNTH_LIBS),$(SYNTH_LEFS),$(SYNTH_CONSTRAINTS),$($(1)_PARAMS),$(SYNTH_DONT_USE),$(BUILD)/synth/$(1),$(SYNTH_THREADS)) \
	  > $(BUILD)/synth/$(1)/synth.log 2>&1 || { tail -20 $(BUILD)/synth/$(1)/synth.log; echo "FAIL synth $(1)"; exit 1; }
	@$(call SYNTH_CHECK,$(1),$(BUILD)/synth/$(1),$(BUILD)/synth/$(1)/synth.log,$($(1)_MACROS),$(CLOCK_PERIOD_PS))

.PHONY: synth-$(1)
endef

$(foreach top,$(DESIGN_TOPS) $(ANALYZER_TOPS) $(GAIN_TOPS) $(FILTER_TOPS),$(eval $(call synth_rules,$(top))))

synth: $(addprefix synth-,$(DESIGN_TOPS) $(ANALYZER_TOPS) $(GAIN_TOPS) $(FILTER_TOPS))

# Layout unit by unit, equivalence of the routed netlists and gate-level checks
# Past 40,000 cells a unit is laid out at a reduced size: the register file
# with 8 channels.
PNR_UNITS := slk_channel_layout slk_event_processor_layout slk_merger_layout slk_timebase slk_registers_layout
PNR_LISTS := $(DESIGN_LIST) syn/layout/slk_layout.f
PNR_SOURCES := $(MODEL_FILES) $(DESIGN_FILES) $(call list_sources,syn/layout/slk_layout.f)
PNR_CONFIG := syn/layout/config.mk
PNR_THREADS := $(SYNTH_THREADS)
# The one timing exception a layout may carry, as the constraint writer gives it back; its
# reason stands beside it in the constraints
PNR_EXCEPTIONS := --exception 'set_false_path -from [get_ports {sync_in}]'
slk_channel_layout_MACROS := fakeram7_256x32:2
slk_event_processor_layout_MACROS := fakeram7_256x32:4
slk_merger_layout_MACROS := fakeregfile_128x64:4
slk_registers_layout_PARAMS := NUM_CHANNELS=8

# The whole discriminator is also laid out in one piece, which times the paths between its
# units after routing
PNR_WHOLE := slk_top

# The analyzer, the gain engine and the filter are laid out whole, from their own file lists
slk_analyzer_top_SOURCES := $(MODEL_FILES) $(ANALYZER_FILES)
slk_gain_top_SOURCES := $(GAIN_FILES)
slk_filter_top_SOURCES := $(FILTER_FILES)
pnr_lists = $(or $($(1)_LIST),$(PNR_LISTS))
pnr_sources = $(or $($(1)_SOURCES),$(PNR_SOURCES))

CELL_EQUIV_LIBS := $(filter-out $(foreach macro,$(MACRO_CELLS),%/$(macro).lib),$(SYNTH_LIBS))
CELL_MODELS := $(wildcard $(ASAP7)/verilog/stdcell/*RVT*.v) $(ASAP7)/verilog/stdcell/empty.v
GATE_NETLIST := $(BUILD)/synth/slk_top/netlist.v
GATE_DIR := $(BUILD)/pnr/gate
GATE_CASE := apply_edge
GATE_CASE_CLOCKS := 30000
ANALYZER_GATE_NETLIST := $(BUILD)/synth/slk_analyzer_top/netlist.v
ANALYZER_GATE_CASE := gate_edges
ANALYZER_GATE_CASE_CLOCKS := 20000
GAIN_CASES ?= $(BUILD)/gain/cases
GAIN_GATE_NETLIST := $(BUILD)/synth/slk_gain_top/netlist.v
GAIN_GATE_CASE := settle_edges
GAIN_GATE_CASE_CLOCKS := 40000
FILTER_GATE_NETLIST := $(BUILD)/synth/slk_filter_top/netlist.v
FILTER_GATE_CASE := both_rules
FILTER_GATE_CASE_CLOCKS := 4000

# Shell function that writes a step's status word and its time in seconds
# mark STATUS START FILE
STEP_MARK = mark() { if [ $$1 -eq 0 ]; then word=PASS; else word=FAIL; fi; echo "$$word $$(($$(date +%s) - $$2))" > $$3; }

# Each unit: synthesis with stages, layout, sign-off figures, equivalence
define pnr_rules
pnr-$(1):
	@$$(STEP_MARK); dir=$(BUILD)/pnr/$(1); rm -rf $$$$dir; mkdir -p $$$$dir/synth $$$$dir/status; \
	echo "pnr: $(1) synthesis"; start=$$$$(date +%s); status=0; \
	{ $(call SYNTH_RUN,$(1),$(call pnr_lists,$(1)),$(SYNTH_LIBS),$(SYNTH_LEFS),$(SYNTH_CONSTRAINTS),$($(1)_PARAMS),$(SYNTH_DONT_USE),$$$$dir/synth,$(PNR_THREADS)) \
	  $(call SYNTH_STAGES,$$$$dir/synth/stages) > $$$$dir/synth/synth.log 2>&1 \
	  && $(call SYNTH_CHECK,$(1),$$$$dir/synth,$$$$dir/synth/synth.log,$($(1)_MACROS),$(CLOCK_PERIOD_PS)); } || status=$$$$?; \
	mark $$$$status $$$$start $$$$dir/status/synth; \
	if [ $$$$status -eq 0 ]; then \
	  echo "pnr: $(1) layout"; start=$$$$(date +%s); \
	  $(call LAYOUT_RUN,$(1),$$$$dir/synth/netlist.v,$(PNR_CONFIG),$$$$dir/flow,$(PNR_THREADS)) \
	    > $$$$dir/flow.log 2>&1 || { status=$$$$?; tail -20 $$$$dir/flow.log; }; \
	  mark $$$$status $$$$start $$$$dir/status/layout; \
	fi; \
	routed=$$$$dir/flow/results/asap7/$(1)/base/6_final.v; \
	if [ -f $$$$routed ]; then \
	  start=$$$$(date +%s); status=0; \
	  $(call EQUIV_RUN,$(1),$$$$dir/eq,$$$$routed,$$$$dir/synth/stages,$(CELL_EQUIV_LIBS),$(MACRO_CELLS),$($(1)_PARAMS),$(call pnr_sources,$(1))) \
	    || status=$$$$?; \
	  mark $$$$status $$$$start $$$$dir/status/equivalence; \
	fi
	@python3 scripts/pnr_summary.py --build $(BUILD) --period $(CLOCK_PERIOD_PS) $(PNR_EXCEPTIONS) --unit $(1) --out $(BUILD)/pnr/$(1)/summary.txt

.PHONY: pnr-$(1)
endef

$(foreach unit,$(PNR_UNITS) $(PNR_WHOLE) $(ANALYZER_TOPS) $(GAIN_TOPS) $(FILTER_TOPS),$(eval $(call pnr_rules,$(unit))))

# Netlist of the whole block from make synth, renamed for the testbench wrapper
$(GATE_DIR)/slk_top_netlist.v: $(GATE_NETLIST)
	@mkdir -p $(@D)
	@sed 's/^module slk_top(/module slk_top_netlist(/' $< > $@

# Reset from unknown state with every control output known afterwards
pnr-gate-reset: $(GATE_NETLIST)
	@$(STEP_MARK); dir=$(GATE_DIR)/reset; rm -rf $$dir; mkdir -p $$dir $(GATE_DIR)/status; \
	echo "pnr: gate-level reset from unknown state"; start=$$(date +%s); status=0; \
	$(call SIM_TEAM_RUN,slk_gate_reset_tb,$(GATE_SIM_OPTIONS) $(CELL_MODELS) $(MODEL_FILES) $(GATE_NETLIST) \
	  dv/gate/slk_gate_reset_tb.sv,1,,,$$dir/cache) > $$dir/run.log 2>&1 || status=$$?; \
	grep -E '^(progress|PASS|FAIL|ERROR)' $$dir/run.log || true; \
	grep -q '^PASS' $$dir/run.log && ! grep -Eq '^(FAIL|ERROR)' $$dir/run.log || status=1; \
	mark $$status $$start $(GATE_DIR)/status/reset

# One short top-level case on the netlist, checked against the model
pnr-gate-top: $(GATE_DIR)/slk_top_netlist.v $(TOP_CASES)/$(GATE_CASE)/cmds.txt
	@$(STEP_MARK); dir=$(GATE_DIR)/top_$(GATE_CASE); rm -rf $$dir; mkdir -p $$dir $(GATE_DIR)/status; \
	echo "pnr: gate-level top case $(GATE_CASE)"; start=$$(date +%s); status=0; \
	$(call SIM_TEAM_RUN,slk_tb_top,$(GATE_SIM_OPTIONS) $(CELL_MODELS) rtl/slk_pkg.sv $(MODEL_FILES) \
	  $(GATE_DIR)/slk_top_netlist.v dv/tb/slk_tb_netlist.sv -f dv/tb/slk_tb_top.f,1, \
	  +case=$(TOP_CASES)/$(GATE_CASE) +out=$$dir +max_clocks=$(GATE_CASE_CLOCKS),,$(GATE_DIR)/cache) \
	  > $$dir/run.log 2>&1 || status=$$?; \
	grep -E '^(PASS|FAIL|ERROR)' $$dir/run.log || true; \
	for file in stim.hex cmds.txt truth.json case.json; do \
	  if [ -e $(TOP_CASES)/$(GATE_CASE)/$$file ]; then ln -sf $(CURDIR)/$(TOP_CASES)/$(GATE_CASE)/$$file $$dir/; fi; \
	done; \
	if [ $$status -eq 0 ]; then \
	  (cd dv/model && $(TOP_PYTHON) -m slk_model.check $(CURDIR)/$$dir) > $$dir/check.log 2>&1 || status=$$?; \
	  grep -v '^model:' $$dir/check.log || true; \
	  grep -q '^PASS' $$dir/check.log || status=1; \
	fi; \
	grep -q '^PASS' $$dir/run.log && ! grep -Eq '^(FAIL|ERROR)' $$dir/run.log || status=1; \
	mark $$status $$start $(GATE_DIR)/status/top_$(GATE_CASE)

pnr-gate: synth-slk_top
	@$(MAKE) --no-print-directory pnr-gate-reset pnr-gate-top

# Netlist of the analyzer from make synth, renamed for its testbench wrapper
$(GATE_DIR)/slk_analyzer_top_netlist.v: $(ANALYZER_GATE_NETLIST)
	@mkdir -p $(@D)
	@sed 's/^module slk_analyzer_top(/module slk_analyzer_top_netlist(/' $< > $@

# Analyzer reset from unknown state
pnr-gate-analyzer-reset: $(ANALYZER_GATE_NETLIST)
	@$(STEP_MARK); dir=$(GATE_DIR)/analyzer_reset; rm -rf $$dir; mkdir -p $$dir $(GATE_DIR)/status; \
	echo "pnr: analyzer gate-level reset from unknown state"; start=$$(date +%s); status=0; \
	$(call SIM_TEAM_RUN,slk_gate_analyzer_reset_tb,$(GATE_SIM_OPTIONS) $(CELL_MODELS) $(MODEL_FILES) \
	  $(ANALYZER_GATE_NETLIST) dv/gate/slk_gate_analyzer_reset_tb.sv,1,,,$$dir/cache) > $$dir/run.log 2>&1 || status=$$?; \
	grep -E '^(progress|PASS|FAIL|ERROR)' $$dir/run.log || true; \
	grep -q '^PASS' $$dir/run.log && ! grep -Eq '^(FAIL|ERROR)' $$dir/run.log || status=1; \
	mark $$status $$start $(GATE_DIR)/status/analyzer_reset

# Monitors of a gate-level case: the cover points stay out, because they bind to internal signals
# of the RTL that the netlist does not have
gate_monitors = $(filter-out %_cover.sv %_cover_bind.sv,$(call list_files,$(1)))

# One short analyzer case on the netlist, with the port monitors and the model check
ANALYZER_GATE_MONITORS := $(call gate_monitors,dv/analyzer/slk_tb_analyzer_monitors.f)
pnr-gate-analyzer-top: $(GATE_DIR)/slk_analyzer_top_netlist.v $(ANALYZER_CASES)/$(ANALYZER_GATE_CASE)/cmds.txt
	@$(STEP_MARK); run=analyzer_$(ANALYZER_GATE_CASE); dir=$(GATE_DIR)/$$run; rm -rf $$dir; \
	mkdir -p $$dir $(GATE_DIR)/status; \
	echo "pnr: analyzer gate-level case $(ANALYZER_GATE_CASE)"; start=$$(date +%s); status=0; \
	$(call SIM_TEAM_RUN,slk_tb_analyzer_top,$(GATE_SIM_OPTIONS) $(CELL_MODELS) \
	  $(MODEL_FILES) $(GATE_DIR)/slk_analyzer_top_netlist.v dv/analyzer/slk_tb_analyzer_netlist.sv \
	  -f dv/analyzer/slk_tb_analyzer_top.f $(ANALYZER_GATE_MONITORS),1, \
	  +case=$(ANALYZER_CASES)/$(ANALYZER_GATE_CASE) +out=$$dir +max_clocks=$(ANALYZER_GATE_CASE_CLOCKS),,$(GATE_DIR)/analyzer_cache) \
	  > $$dir/run.log 2>&1 || status=$$?; \
	grep -E '^(PASS|FAIL|ERROR)' $$dir/run.log || true; \
	for file in cmds.txt analyzer_cmds.txt beats.txt stim.hex truth.json case.json; do \
	  if [ -e $(ANALYZER_CASES)/$(ANALYZER_GATE_CASE)/$$file ]; then \
	    ln -sf $(CURDIR)/$(ANALYZER_CASES)/$(ANALYZER_GATE_CASE)/$$file $$dir/; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then \
	  (cd dv/model && $(TOP_PYTHON) -m slk_model.analyzer.check $(CURDIR)/$$dir) > $$dir/check.log 2>&1 || status=$$?; \
	  grep -v '^model:' $$dir/check.log || true; \
	  grep -q '^PASS' $$dir/check.log && ! grep -Eq '^(FAIL|ERROR)' $$dir/check.log || status=1; \
	fi; \
	grep -q '^PASS' $$dir/run.log && ! grep -Eq '^(FAIL|ERROR)' $$dir/run.log || status=1; \
	mark $$status $$start $(GATE_DIR)/status/$$run

pnr-gate-analyzer: synth-slk_analyzer_top
	@$(MAKE) --no-print-directory pnr-gate-analyzer-reset pnr-gate-analyzer-top

# Netlist of the gain engine from make synth, renamed for its testbench wrapper
$(GATE_DIR)/slk_gain_top_netlist.v: $(GAIN_GATE_NETLIST)
	@mkdir -p $(@D)
	@sed 's/^module slk_gain_top(/module slk_gain_top_netlist(/' $< > $@

# Gain engine reset from unknown state
pnr-gate-gain-reset: $(GAIN_GATE_NETLIST)
	@$(STEP_MARK); dir=$(GATE_DIR)/gain_reset; rm -rf $$dir; mkdir -p $$dir $(GATE_DIR)/status; \
	echo "pnr: gain engine gate-level reset from unknown state"; start=$$(date +%s); status=0; \
	$(call SIM_TEAM_RUN,slk_gate_gain_reset_tb,$(GATE_SIM_OPTIONS) $(CELL_MODELS) \
	  $(GAIN_GATE_NETLIST) dv/gate/slk_gate_gain_reset_tb.sv,1,,,$$dir/cache) > $$dir/run.log 2>&1 || status=$$?; \
	grep -E '^(progress|PASS|FAIL|ERROR)' $$dir/run.log || true; \
	grep -q '^PASS' $$dir/run.log && ! grep -Eq '^(FAIL|ERROR)' $$dir/run.log || status=1; \
	mark $$status $$start $(GATE_DIR)/status/gain_reset

# One short gain engine case on the netlist, with the port monitors and the model check
GAIN_GATE_MONITORS := $(call gate_monitors,dv/gain/slk_tb_gain_monitors.f)
pnr-gate-gain-top: $(GATE_DIR)/slk_gain_top_netlist.v $(GAIN_CASES)/$(GAIN_GATE_CASE)/cmds.txt
	@$(STEP_MARK); run=gain_$(GAIN_GATE_CASE); dir=$(GATE_DIR)/$$run; rm -rf $$dir; \
	mkdir -p $$dir $(GATE_DIR)/status; \
	echo "pnr: gain engine gate-level case $(GAIN_GATE_CASE)"; start=$$(date +%s); status=0; \
	$(call SIM_TEAM_RUN,slk_tb_gain_top,$(GATE_SIM_OPTIONS) $(CELL_MODELS) \
	  $(GATE_DIR)/slk_gain_top_netlist.v dv/gain/slk_tb_gain_netlist.sv -f dv/gain/slk_tb_gain_top.f \
	  $(GAIN_GATE_MONITORS),1, \
	  +case=$(GAIN_CASES)/$(GAIN_GATE_CASE) +out=$$dir +max_clocks=$(GAIN_GATE_CASE_CLOCKS),,$(GATE_DIR)/gain_cache) \
	  > $$dir/run.log 2>&1 || status=$$?; \
	grep -E '^(PASS|FAIL|ERROR)' $$dir/run.log || true; \
	for file in cmds.txt beats.txt case.json; do \
	  if [ -e $(GAIN_CASES)/$(GAIN_GATE_CASE)/$$file ]; then ln -sf $(CURDIR)/$(GAIN_CASES)/$(GAIN_GATE_CASE)/$$file $$dir/; fi; \
	done; \
	if [ $$status -eq 0 ]; then \
	  (cd dv/model && $(TOP_PYTHON) -m slk_model.gain.check $(CURDIR)/$$dir) > $$dir/check.log 2>&1 || status=$$?; \
	  grep -v '^model:' $$dir/check.log | tail -20 || true; \
	  grep -q '^PASS' $$dir/check.log && ! grep -Eq '^(FAIL|ERROR)' $$dir/check.log || status=1; \
	fi; \
	grep -q '^PASS' $$dir/run.log && ! grep -Eq '^(FAIL|ERROR)' $$dir/run.log || status=1; \
	mark $$status $$start $(GATE_DIR)/status/$$run

pnr-gate-gain: synth-slk_gain_top
	@$(MAKE) --no-print-directory pnr-gate-gain-reset pnr-gate-gain-top

# Netlist of the filter from make synth, renamed for its testbench wrapper
$(GATE_DIR)/slk_filter_top_netlist.v: $(FILTER_GATE_NETLIST)
	@mkdir -p $(@D)
	@sed 's/^module slk_filter_top(/module slk_filter_top_netlist(/' $< > $@

# Filter reset from unknown state
pnr-gate-filter-reset: $(FILTER_GATE_NETLIST)
	@$(STEP_MARK); dir=$(GATE_DIR)/filter_reset; rm -rf $$dir; mkdir -p $$dir $(GATE_DIR)/status; \
	echo "pnr: filter gate-level reset from unknown state"; start=$$(date +%s); status=0; \
	$(call SIM_TEAM_RUN,slk_gate_filter_reset_tb,$(GATE_SIM_OPTIONS) $(CELL_MODELS) \
	  $(FILTER_GATE_NETLIST) dv/gate/slk_gate_filter_reset_tb.sv,1,,,$$dir/cache) > $$dir/run.log 2>&1 || status=$$?; \
	grep -E '^(progress|PASS|FAIL|ERROR)' $$dir/run.log || true; \
	grep -q '^PASS' $$dir/run.log && ! grep -Eq '^(FAIL|ERROR)' $$dir/run.log || status=1; \
	mark $$status $$start $(GATE_DIR)/status/filter_reset

# One short filter case on the netlist, with the port monitors and the model check
pnr-gate-filter-top: $(GATE_DIR)/slk_filter_top_netlist.v $(FILTER_CASES)/$(FILTER_GATE_CASE)/cmds.txt
	@$(STEP_MARK); run=filter_$(FILTER_GATE_CASE); dir=$(GATE_DIR)/$$run; rm -rf $$dir; \
	mkdir -p $$dir $(GATE_DIR)/status; \
	echo "pnr: filter gate-level case $(FILTER_GATE_CASE)"; start=$$(date +%s); status=0; \
	$(call SIM_TEAM_RUN,slk_tb_filter_top,$(GATE_SIM_OPTIONS) $(CELL_MODELS) \
	  $(GATE_DIR)/slk_filter_top_netlist.v -f $(FILTER_NETLIST_TB_LIST) -f $(FILTER_TB_LIST) \
	  -f $(FILTER_MONITOR_LIST),1, \
	  +case=$(FILTER_CASES)/$(FILTER_GATE_CASE) +out=$$dir +max_clocks=$(FILTER_GATE_CASE_CLOCKS),,$(GATE_DIR)/filter_cache) \
	  > $$dir/run.log 2>&1 || status=$$?; \
	grep -E '^(PASS|FAIL|ERROR)' $$dir/run.log || true; \
	for file in cmds.txt beats.txt case.json source.txt; do \
	  if [ -e $(FILTER_CASES)/$(FILTER_GATE_CASE)/$$file ]; then ln -sf $(CURDIR)/$(FILTER_CASES)/$(FILTER_GATE_CASE)/$$file $$dir/; fi; \
	done; \
	if [ $$status -eq 0 ]; then \
	  (cd dv/model && $(TOP_PYTHON) -m slk_model.filter.check $(CURDIR)/$$dir) > $$dir/check.log 2>&1 || status=$$?; \
	  grep -v '^model:' $$dir/check.log | tail -20 || true; \
	  grep -q '^PASS' $$dir/check.log && ! grep -Eq '^(FAIL|ERROR)' $$dir/check.log || status=1; \
	fi; \
	grep -q '^PASS' $$dir/run.log && ! grep -Eq '^(FAIL|ERROR)' $$dir/run.log || status=1; \
	mark $$status $$start $(GATE_DIR)/status/$$run

pnr-gate-filter: synth-slk_filter_top
	@$(MAKE) --no-print-directory pnr-gate-filter-reset pnr-gate-filter-top

# Everything of make pnr; it fails on any unmet check
pnr: $(addprefix pnr-,$(PNR_UNITS) $(PNR_WHOLE) $(ANALYZER_TOPS) $(GAIN_TOPS) $(FILTER_TOPS)) pnr-gate \
	$(if $(ANALYZER_TOPS),pnr-gate-analyzer) $(if $(GAIN_TOPS),pnr-gate-gain) $(if $(FILTER_TOPS),pnr-gate-filter)
	@mkdir -p $(BUILD)/pnr
	@python3 scripts/pnr_summary.py --build $(BUILD) --period $(CLOCK_PERIOD_PS) $(PNR_EXCEPTIONS) \
	  $(addprefix --unit ,$(PNR_UNITS) $(PNR_WHOLE) $(ANALYZER_TOPS) $(GAIN_TOPS) $(FILTER_TOPS)) \
	  --gate-run reset --gate-run top_$(GATE_CASE) \
	  $(if $(ANALYZER_TOPS),--gate-run analyzer_reset --gate-run analyzer_$(ANALYZER_GATE_CASE)) \
	  $(if $(GAIN_TOPS),--gate-run gain_reset --gate-run gain_$(GAIN_GATE_CASE)) \
	  $(if $(FILTER_TOPS),--gate-run filter_reset --gate-run filter_$(FILTER_GATE_CASE)) \
	  --out $(BUILD)/pnr/summary.txt

.PHONY: pnr pnr-gate pnr-gate-reset pnr-gate-top pnr-gate-analyzer pnr-gate-analyzer-reset pnr-gate-analyzer-top \
	pnr-gate-gain pnr-gate-gain-reset pnr-gate-gain-top pnr-gate-filter pnr-gate-filter-reset pnr-gate-filter-top

# Deliberate faults from dv/mutants/mutants.tsv, each run in its own copy of the tree
MUTANT_JOBS ?= 2

mutants:
	@python3 scripts/mutants.py --build $(BUILD) run --jobs $(MUTANT_JOBS)

# Deliberate faults from dv/checkers/firing.tsv, each run on both simulators in its own copy of
# the tree to show that its assertion fires. It builds over two hundred copies, so make ci leaves
# it out.
FIRING_JOBS ?= 2

checker-firing:
	@python3 scripts/mutants.py --build $(BUILD) --table dv/checkers/firing.tsv run --message --jobs $(FIRING_JOBS)

.PHONY: checker-firing

versions:
	@$(TEAM_TOOLS_VERSION)
	@verilator --version; iverilog -V 2>&1 | head -1; slang --version; yosys -V

clean:
	rm -rf $(BUILD)
