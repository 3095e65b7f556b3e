# Multiplicity analyzer tests and the system test

ANALYZER_CASES := $(BUILD)/analyzer/cases
ANALYZER_MODEL_FILES := $(wildcard dv/model/slk_model/*.py dv/model/slk_model/analyzer/*.py)
ANALYZER_NETLIST := $(BUILD)/analyzer/icarus/slk_analyzer_top_netlist.v
ANALYZER_MACROS := fakeram7_2048x39 fakeregfile_128x64
ANALYZER_TESTS :=

# Directed cases in make test: case, seeds, simulators, cycle limit
ANALYZER_DIRECTED := \
	registers:1,2:team,verilator:20000 \
	basic:1,2:team,verilator:80000 \
	commands:1,2:team,verilator:30000 \
	preset_drain:1,2:team,verilator:30000 \
	clear_readback:1,2:team,verilator:50000 \
	config_between_cycles:1,2:team,verilator:90000 \
	sticky_irq:1,2:team,verilator:30000 \
	enable_edges:1,2:team,verilator:20000 \
	reset_mid_traffic:1,2:team,verilator:30000 \
	framing_order:1,2:team,verilator:20000 \
	gate_edges:1,2:team,verilator:20000 \
	multiplicity_255:1,2:team,verilator:50000 \
	rossi_truncation:1,2:team,verilator:20000 \
	m1_time_range:1,2:team,verilator:30000 \
	m2_equal_times:1,2:team,verilator:30000 \
	m4_histogram_reads:1,2:team,verilator:90000 \
	m5_after_loss:1,2:team,verilator:20000 \
	history_full:1,2:team,verilator:250000 \
	long_stretch:1,2:team,verilator:80000 \
	release_after_loss:1,2:team,verilator:60000 \
	drain_long_walk:1,2:team,verilator:20000 \
	gate_reads_backlog:1,2:team,verilator:20000

# Directed cases on a build with narrow histogram bins: case, seeds, simulators,
# cycle limit, bin width. The coverage build and the netlist keep 32-bit bins, so
# these cases run only here.
ANALYZER_NARROW := \
	saturation:1,2:team,verilator:20000:4

# Measurement cases in make measure, on the team simulator: case, cycle limit.
# The histogram reads and the full history of make test are measured as well.
ANALYZER_MEASURED := \
	rate:4000000 \
	gate_rate:800000 \
	physics_uncorrelated:700000 \
	physics_correlated:2000000

# Register one case
# $(1) case, $(2) seeds, $(3) simulators, $(4) cycle limit
define analyzer_test
TESTS += analyzer_$(1)
ANALYZER_TESTS += analyzer_$(1)
analyzer_$(1)_CASE := $(1)
analyzer_$(1)_TOP := slk_tb_analyzer_top
analyzer_$(1)_FILES := $(ANALYZER_LIST) dv/analyzer/slk_tb_analyzer_top.f
analyzer_$(1)_CHECKS := $(ANALYZER_CHECK_LIST) dv/analyzer/slk_tb_analyzer_monitors.f
analyzer_$(1)_CHECKERS := slk_model.analyzer.check
analyzer_$(1)_SEEDS := $(2)
analyzer_$(1)_SIMS := $(3)
analyzer_$(1)_DUT := slk_analyzer_top
analyzer_$(1)_PRE := $(ANALYZER_CASES)/$(1)/cmds.txt
analyzer_$(1)_ARGS := +case=$(ANALYZER_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(4)

# The same case on Icarus through the netlist, outside make test
TESTS += analyzer_$(1)_netlist
ANALYZER_TESTS += analyzer_$(1)_netlist
analyzer_$(1)_netlist_CASE := $(1)
analyzer_$(1)_netlist_TOP := slk_tb_analyzer_top
analyzer_$(1)_netlist_FILES := dv/analyzer/slk_tb_analyzer_netlist.f dv/analyzer/slk_tb_analyzer_top.f
analyzer_$(1)_netlist_CHECKS :=
analyzer_$(1)_netlist_CHECKERS := slk_model.analyzer.check
analyzer_$(1)_netlist_SEEDS := 1
analyzer_$(1)_netlist_SIMS :=
analyzer_$(1)_netlist_PRE := $(ANALYZER_CASES)/$(1)/cmds.txt
analyzer_$(1)_netlist_ARGS := +case=$(ANALYZER_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(4)
endef

# Register one case on a narrow-bin build
# $(1) case, $(2) seeds, $(3) simulators, $(4) cycle limit, $(5) bin width
define analyzer_narrow_test
TESTS += analyzer_$(1)
ANALYZER_TESTS += analyzer_$(1)
analyzer_$(1)_CASE := $(1)
analyzer_$(1)_TOP := slk_tb_analyzer_top
analyzer_$(1)_FILES := $(ANALYZER_LIST) dv/analyzer/slk_tb_analyzer_top.f
analyzer_$(1)_CHECKS := $(ANALYZER_CHECK_LIST) dv/analyzer/slk_tb_analyzer_monitors.f
analyzer_$(1)_CHECKERS := slk_model.analyzer.check
analyzer_$(1)_SEEDS := $(2)
analyzer_$(1)_SIMS := $(3)
analyzer_$(1)_DUT := slk_analyzer_top
analyzer_$(1)_DEFINES := SLK_TB_BIN_WIDTH=$(5)
analyzer_$(1)_BIN_WIDTH := $(5)
analyzer_$(1)_PRE := $(ANALYZER_CASES)/$(1)/cmds.txt
analyzer_$(1)_ARGS := +case=$(ANALYZER_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(4)
endef

$(foreach entry,$(ANALYZER_DIRECTED),$(eval $(call analyzer_test,$(call top_field,$(entry),1),$(call top_list,$(call top_field,$(entry),2)),$(call top_list,$(call top_field,$(entry),3)),$(call top_field,$(entry),4))))
$(foreach entry,$(ANALYZER_MEASURED),$(eval $(call analyzer_test,$(call top_field,$(entry),1),1,,$(call top_field,$(entry),2))))
$(foreach entry,$(ANALYZER_NARROW),$(eval $(call analyzer_narrow_test,$(call top_field,$(entry),1),$(call top_list,$(call top_field,$(entry),2)),$(call top_list,$(call top_field,$(entry),3)),$(call top_field,$(entry),4),$(call top_field,$(entry),5))))

# Discriminator and analyzer joined by the broadcast connection. The two file
# lists share packages, so they are passed as one list without repeats.
SYSTEM_CASE := system_correlated
TESTS += system_correlated
ANALYZER_TESTS += system_correlated
system_correlated_CASE := $(SYSTEM_CASE)
system_correlated_TOP := slk_tb_system
system_correlated_FILES = $(call uniq,$(call list_sources,$(DESIGN_LIST) $(ANALYZER_LIST))) dv/analyzer/slk_tb_system.f
system_correlated_CHECKS := $(CHECK_LIST) $(ANALYZER_CHECK_LIST) dv/analyzer/slk_tb_system_monitors.f
system_correlated_CHECKERS := slk_model.check slk_model.analyzer.check
system_correlated_SEEDS := 1 2
system_correlated_SIMS := team verilator
system_correlated_DUT := slk_top slk_analyzer_top
system_correlated_PRE := $(ANALYZER_CASES)/$(SYSTEM_CASE)/cmds.txt
system_correlated_ARGS := +case=$(ANALYZER_CASES)/$(SYSTEM_CASE) +out=$$$$dir +max_clocks=100000

# Case files from the Python model
$(ANALYZER_CASES)/%/cmds.txt: $(ANALYZER_MODEL_FILES) | $(TOP_VENV_READY)
	@echo "case: analyzer $*"
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd dv/model && $(TOP_PYTHON) -m slk_model.analyzer.cases $* $(CURDIR)/$(@D) \
	  $(if $(analyzer_$*_BIN_WIDTH),--bin-width $(analyzer_$*_BIN_WIDTH)) 2>&1 | tee $(CURDIR)/$(@D)/cases.log

.PRECIOUS: $(ANALYZER_CASES)/%/cmds.txt

# Flat netlist of the analyzer for Icarus; the macros stay as black boxes
$(ANALYZER_NETLIST): $(ANALYZER_FILES) $(MODEL_FILES)
	@echo "netlist: slk_analyzer_top for Icarus"
	@mkdir -p $(@D)
	@yosys -q -l $(@D)/yosys.log -p "read_slang $(call file_args,$(MODEL_LIST) $(ANALYZER_LIST)) --top slk_analyzer_top \
	  $(addprefix --blackboxed-module ,$(ANALYZER_MACROS)); setparam -unset DEPTH $(addprefix t:,$(ANALYZER_MACROS)); \
	  proc; opt; wreduce; opt_clean; bwmuxmap; bmuxmap; demuxmap; rename slk_analyzer_top slk_analyzer_top_netlist; \
	  write_verilog -noattr $@.tmp" > /dev/null || { tail -20 $(@D)/yosys.log; exit 1; }
	@mv $@.tmp $@

# Run every checker of a test on its run folder
# $(1) test, $(2) simulator, $(3) seed
define analyzer_check
check-$(1)-$(2)-$(3): run-$(1)-$(2)-$(3)
	@dir=$(BUILD)/test/$(1)/$(2)/$(3); status=0; \
	for file in cmds.txt analyzer_cmds.txt beats.txt stim.hex truth.json case.json; do \
	  if [ -e $(ANALYZER_CASES)/$($(1)_CASE)/$$$$file ]; then ln -sf $(CURDIR)/$(ANALYZER_CASES)/$($(1)_CASE)/$$$$file $$$$dir/; fi; \
	done; \
	for checker in $($(1)_CHECKERS); do \
	  echo "check: $(1) $(2) seed $(3) with $$$$checker"; log=$$$$dir/$$$$checker.log; \
	  (cd dv/model && $(TOP_PYTHON) -m $$$$checker $(CURDIR)/$$$$dir) > $$$$log 2>&1 || status=$$$$?; \
	  grep -v '^model:' $$$$log | head -100 || true; \
	  if ! grep -q '^PASS' $$$$log || grep -Eq '^(FAIL|ERROR)' $$$$log; then status=1; fi; \
	done; \
	if [ $$$$status -eq 0 ] && [ "$$$$(cat $$$$dir/result 2>/dev/null)" = PASS ]; then \
	  echo "PASS $(1) $(2) seed $(3) with the model check"; \
	else \
	  echo FAIL > $$$$dir/result; echo "FAIL $(1) $(2) seed $(3) (check exit $$$$status, logs in $$$$dir)"; \
	fi

.PHONY: check-$(1)-$(2)-$(3)
endef

$(foreach name,$(ANALYZER_TESTS),$(foreach sim,$(SIMULATORS),$(foreach seed,$($(name)_SEEDS),$(eval $(call analyzer_check,$(name),$(sim),$(seed))))))

# A run passes only when every model check passes as well
test: $(addprefix check-,$(foreach name,$(filter $(ANALYZER_TESTS),$(if $(T),$(T),$(TESTS))),$(call top_runs,$(name))))
$(foreach name,$(ANALYZER_TESTS),$(eval test-$(name): $(addprefix check-,$(call top_runs,$(name)))))
$(foreach name,$(ANALYZER_TESTS),$(foreach sim,$(SIMULATORS),$(eval test-$(name)-$(sim): $(addprefix check-,$(call top_runs,$(name),$(sim))))))

# Every analyzer case on Icarus through the netlist
ANALYZER_NETLIST_TESTS := $(filter %_netlist,$(ANALYZER_TESTS))

test-analyzer-icarus: $(foreach name,$(ANALYZER_NETLIST_TESTS),check-$(name)-icarus-1)
	$(call summarize,$(foreach name,$(ANALYZER_NETLIST_TESTS),$(BUILD)/test/$(name)/icarus/1/result),test-analyzer-icarus)

.PHONY: test-analyzer-icarus

# Figures of the analyzer's plan
define analyzer_measure
measure-analyzer_$(1): check-analyzer_$(1)-team-1
	@dir=$(BUILD)/test/analyzer_$(1)/team/1; status=0; \
	echo "measure: analyzer $(1)"; \
	(cd dv/model && $(TOP_PYTHON) -m slk_model.analyzer.measure $(1) $(CURDIR)/$$$$dir) > $$$$dir/measure.log 2>&1 || status=$$$$?; \
	cat $$$$dir/measure.log; \
	if [ $$$$status -eq 0 ] && [ "$$$$(cat $$$$dir/result 2>/dev/null)" = PASS ] \
	    && grep -q PASS $$$$dir/measure.log && ! grep -Eq '(^|[^A-Z])(MISS|FAIL|ERROR)' $$$$dir/measure.log; then \
	  echo PASS > $$$$dir/measure; echo "PASS measure analyzer $(1)"; \
	else \
	  echo FAIL > $$$$dir/measure; echo "FAIL measure analyzer $(1) (exit $$$$status, log $$$$dir/measure.log)"; \
	fi

.PHONY: measure-analyzer_$(1)
endef

ANALYZER_MEASURE_CASES := $(foreach entry,$(ANALYZER_MEASURED),$(call top_field,$(entry),1)) m4_histogram_reads history_full
$(foreach case,$(ANALYZER_MEASURE_CASES),$(eval $(call analyzer_measure,$(case))))

measure-analyzer: $(addprefix measure-analyzer_,$(ANALYZER_MEASURE_CASES))
	$(call summarize,$(foreach case,$(ANALYZER_MEASURE_CASES),$(BUILD)/test/analyzer_$(case)/team/1/measure),measure-analyzer)

measure: measure-analyzer

.PHONY: measure-analyzer
