# Filter figures and the filter and analyzer system test

FILTER_MEASURE_CASES := $(BUILD)/filter/measure
FILTER_FIGURE_DIR := $(BUILD)/filter/figures
FILTER_MEASURE_TESTS :=

# Measured runs on the team simulator, outside make test: run, cycle limit
FILTER_MEASURED := \
	line:400000 \
	pace4:20000 \
	random:40000 \
	stall:110000

# The line-rate run streams about 330,000 beats, past the source's usual depth
FILTER_MEASURE_BEATS := 524288

# Figures, each from the runs that measure it
FILTER_FIGURES := \
	rate:line,pace4,random,stall \
	crosstalk:line \
	veto:line \
	host:line

# Register one measured run
# $(1) run, $(2) cycle limit
define filter_measure_test
TESTS += filter_measure_$(1)
FILTER_MEASURE_TESTS += filter_measure_$(1)
filter_measure_$(1)_CASE := $(FILTER_MEASURE_CASES)/$(1)
filter_measure_$(1)_TOP := slk_tb_filter_top
filter_measure_$(1)_FILES := $(FILTER_LIST) $(FILTER_TB_LIST)
filter_measure_$(1)_CHECKS := $(FILTER_CHECK_LIST) $(FILTER_MONITOR_LIST)
filter_measure_$(1)_CHECKERS := slk_model.filter.check
filter_measure_$(1)_SEEDS := 1
filter_measure_$(1)_SIMS :=
filter_measure_$(1)_DUT := slk_filter_top
filter_measure_$(1)_DEFINES := SLK_TB_FILTER_BEATS=$(FILTER_MEASURE_BEATS)
filter_measure_$(1)_PRE := $(FILTER_MEASURE_CASES)/$(1)/cmds.txt
filter_measure_$(1)_ARGS := +case=$(FILTER_MEASURE_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(2)
endef

$(foreach entry,$(FILTER_MEASURED),$(eval $(call filter_measure_test,$(call top_field,$(entry),1),$(call top_field,$(entry),2))))

# Filter and analyzer joined by the broadcast connection beside a readout. The two
# file lists share packages, so they are passed as one list without repeats.
FILTER_SYSTEM_CASE := $(FILTER_MEASURE_CASES)/system
TESTS += system_filter
FILTER_MEASURE_TESTS += system_filter
system_filter_CASE := $(FILTER_SYSTEM_CASE)
system_filter_TOP := slk_tb_filter_system
system_filter_FILES = $(call uniq,$(call list_sources,$(FILTER_LIST) $(ANALYZER_LIST))) dv/filter/slk_tb_filter_system.f
system_filter_CHECKS := $(FILTER_CHECK_LIST) $(ANALYZER_CHECK_LIST) dv/filter/slk_tb_filter_system_monitors.f
system_filter_CHECKERS := slk_model.filter.check
system_filter_ANALYZER_CHECK := yes
system_filter_SEEDS := 1
system_filter_SIMS := team verilator
system_filter_DUT := slk_filter_top slk_analyzer_top
# The system stream holds about 40,000 beats, past the source's usual depth
system_filter_DEFINES := SLK_TB_FILTER_BEATS=65536
system_filter_PRE := $(FILTER_SYSTEM_CASE)/cmds.txt
system_filter_ARGS := +case=$(FILTER_SYSTEM_CASE) +out=$$$$dir +max_clocks=300000

# Case files of the measured runs and of the system test
$(FILTER_MEASURE_CASES)/%/cmds.txt: $(FILTER_MODEL_FILES) | $(TOP_VENV_READY)
	@echo "case: filter measure $*"
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd dv/model && $(TOP_PYTHON) -m slk_model.filter.measure case $* $(CURDIR)/$(@D) \
	  > $(CURDIR)/$(@D)/cases.log 2>&1 || { cat $(CURDIR)/$(@D)/cases.log; rm -f $@; exit 1; }
	@cat $(@D)/cases.log

$(FILTER_SYSTEM_CASE)/cmds.txt: $(FILTER_MODEL_FILES) | $(TOP_VENV_READY)
	@echo "case: filter system"
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd dv/model && $(TOP_PYTHON) -m slk_model.filter.system case $(CURDIR)/$(@D) \
	  > $(CURDIR)/$(@D)/cases.log 2>&1 || { cat $(CURDIR)/$(@D)/cases.log; rm -f $@; exit 1; }
	@cat $(@D)/cases.log

.PRECIOUS: $(FILTER_MEASURE_CASES)/%/cmds.txt

# Run the model checks on one run folder, and the analyzer's on a system run
# $(1) test, $(2) simulator, $(3) seed
define filter_measure_check
check-$(1)-$(2)-$(3): run-$(1)-$(2)-$(3)
	@dir=$(BUILD)/test/$(1)/$(2)/$(3); status=0; \
	for file in cmds.txt analyzer_cmds.txt beats.txt case.json source.txt origins.txt; do \
	  if [ -e $($(1)_CASE)/$$$$file ]; then ln -sf $(CURDIR)/$($(1)_CASE)/$$$$file $$$$dir/; fi; \
	done; \
	checks="$(foreach checker,$($(1)_CHECKERS),$(checker):) $(if $($(1)_ANALYZER_CHECK),slk_model.filter.system:check)"; \
	for entry in $$$$checks; do \
	  module=$$$${entry%%:*}; action=$$$${entry#*:}; log=$$$$dir/$$$$module$$$${action:+.$$$$action}.log; \
	  echo "check: $(1) $(2) seed $(3) with $$$$module $$$$action"; \
	  (cd dv/model && $(TOP_PYTHON) -m $$$$module $$$$action $(CURDIR)/$$$$dir) > $$$$log 2>&1 || status=$$$$?; \
	  grep -v '^check: \(segment\|cover\)' $$$$log | head -60 || true; \
	  if [ "$$$$(grep -E '^(PASS|FAIL)' $$$$log | tail -1 | cut -c1-4)" != PASS ] || grep -Eq '^(FAIL|ERROR)' $$$$log; then \
	    status=1; \
	  fi; \
	done; \
	if [ $$$$status -eq 0 ] && [ "$$$$(cat $$$$dir/result 2>/dev/null)" = PASS ]; then \
	  echo "PASS $(1) $(2) seed $(3) with the model check"; \
	else \
	  echo FAIL > $$$$dir/result; echo "FAIL $(1) $(2) seed $(3) (check exit $$$$status, logs in $$$$dir)"; \
	fi

.PHONY: check-$(1)-$(2)-$(3)
endef

$(foreach name,$(FILTER_MEASURE_TESTS),$(foreach sim,$(SIMULATORS),$(foreach seed,$($(name)_SEEDS),$(eval $(call filter_measure_check,$(name),$(sim),$(seed))))))

# A run passes only when its model checks pass as well
test: $(addprefix check-,$(foreach name,$(filter $(FILTER_MEASURE_TESTS),$(if $(T),$(T),$(TESTS))),$(call top_runs,$(name))))
$(foreach name,$(FILTER_MEASURE_TESTS),$(eval test-$(name): $(addprefix check-,$(call top_runs,$(name)))))
$(foreach name,$(FILTER_MEASURE_TESTS),$(foreach sim,$(SIMULATORS),$(eval test-$(name)-$(sim): $(addprefix check-,$(call top_runs,$(name),$(sim))))))

# One figure from its checked runs on the team simulator
# $(1) figure, $(2) runs, $(3) module and its action
define filter_figure
measure-filter_$(1): $(foreach run,$(2),check-$(run)-team-1)
	@dir=$(FILTER_FIGURE_DIR); mkdir -p $$$$dir; status=0; \
	echo "measure: filter $(1)"; \
	(cd dv/model && $(TOP_PYTHON) -m $(3) $(foreach run,$(2),$(CURDIR)/$(BUILD)/test/$(run)/team/1)) \
	  > $$$$dir/$(1).log 2>&1 || status=$$$$?; \
	cat $$$$dir/$(1).log; \
	for run in $(2); do \
	  [ "$$$$(cat $(BUILD)/test/$$$$run/team/1/result 2>/dev/null)" = PASS ] || { status=1; echo "failed: run $$$$run"; }; \
	done; \
	if [ $$$$status -eq 0 ] && grep -q '^PASS' $$$$dir/$(1).log \
	    && ! grep -Eq '(^|[^A-Z])(MISS|FAIL|ERROR)' $$$$dir/$(1).log; then \
	  echo PASS > $$$$dir/$(1).result; echo "PASS measure filter $(1)"; \
	else \
	  echo FAIL > $$$$dir/$(1).result; echo "FAIL measure filter $(1) (exit $$$$status, log $$$$dir/$(1).log)"; \
	fi

.PHONY: measure-filter_$(1)
endef

FILTER_FIGURE_NAMES := $(foreach entry,$(FILTER_FIGURES),$(call top_field,$(entry),1)) system
$(foreach entry,$(FILTER_FIGURES),$(eval $(call filter_figure,$(call top_field,$(entry),1),$(addprefix filter_measure_,$(call top_list,$(call top_field,$(entry),2))),slk_model.filter.measure $(call top_field,$(entry),1))))
$(eval $(call filter_figure,system,system_filter,slk_model.filter.system measure))

measure-filter: $(addprefix measure-filter_,$(FILTER_FIGURE_NAMES))
	$(call summarize,$(foreach name,$(FILTER_FIGURE_NAMES),$(FILTER_FIGURE_DIR)/$(name).result),measure-filter)

measure: measure-filter

.PHONY: measure-filter
