# Cross-talk and veto filter tests

FILTER_CASES := $(BUILD)/filter/cases
FILTER_MODEL_FILES := $(wildcard dv/model/slk_model/*.py dv/model/slk_model/analyzer/*.py \
	dv/model/slk_model/gain/*.py dv/model/slk_model/filter/*.py)
FILTER_NETLIST := $(BUILD)/filter/icarus/slk_filter_top_netlist.v
FILTER_NETLIST_IMAGE := $(BUILD)/filter/icarus/sim.vvp
FILTER_NETLIST_TB_LIST := dv/filter/slk_tb_filter_netlist.f
FILTER_TB_LIST := dv/filter/slk_tb_filter_top.f
FILTER_MONITOR_LIST := dv/filter/slk_tb_filter_monitors.f
FILTER_TESTS :=

# Directed cases in make test: case, cycle limit. Each runs seeds 1 and 2 on
# both simulators, and seed 1 on Icarus through the netlist.
FILTER_DIRECTED := \
	registers:8000 \
	first_clock:3000 \
	window_ends:3000 \
	window_zero:2000 \
	key_split:2000 \
	equal_keys:2000 \
	self_neighbor:2000 \
	two_clocks:3000 \
	chain_three:2000 \
	both_rules:4000 \
	veto_flags:4000 \
	veto_forward:2000 \
	order_errors:3000 \
	framing:3000 \
	enable_offsets:5000 \
	refused_settings:3000 \
	count_timing:4000 \
	output_hold:110000 \
	reset_mid_traffic:2000 \
	all_masks:5000 \
	random:30000

# Directed cases on a build with narrow per-channel counts: case, cycle limit,
# count width. The netlist keeps 32-bit counts, so these run only here.
FILTER_NARROW := \
	saturation:3000:4

# Register one case
# $(1) case, $(2) cycle limit
define filter_test
TESTS += filter_$(1)
FILTER_TESTS += filter_$(1)
filter_$(1)_CASE := $(1)
filter_$(1)_TOP := slk_tb_filter_top
filter_$(1)_FILES := $(FILTER_LIST) $(FILTER_TB_LIST)
filter_$(1)_CHECKS := $(FILTER_CHECK_LIST) $(FILTER_MONITOR_LIST)
filter_$(1)_CHECKERS := slk_model.filter.check
filter_$(1)_SEEDS := 1 2
filter_$(1)_SIMS := team verilator
filter_$(1)_DUT := slk_filter_top
filter_$(1)_PRE := $(FILTER_CASES)/$(1)/cmds.txt
filter_$(1)_ARGS := +case=$(FILTER_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(2)

# The same case on Icarus through the netlist, outside make test
TESTS += filter_$(1)_netlist
FILTER_TESTS += filter_$(1)_netlist
filter_$(1)_netlist_CASE := $(1)
filter_$(1)_netlist_TOP := slk_tb_filter_top
filter_$(1)_netlist_FILES := $(FILTER_NETLIST_TB_LIST) $(FILTER_TB_LIST)
filter_$(1)_netlist_VVP := $(FILTER_NETLIST_IMAGE)
filter_$(1)_netlist_CHECKS :=
filter_$(1)_netlist_CHECKERS := slk_model.filter.check
filter_$(1)_netlist_SEEDS := 1
filter_$(1)_netlist_SIMS :=
filter_$(1)_netlist_PRE := $(FILTER_CASES)/$(1)/cmds.txt
filter_$(1)_netlist_ARGS := +case=$(FILTER_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(2)
endef

# Register one case on a narrow-count build
# $(1) case, $(2) cycle limit, $(3) count width
define filter_narrow_test
TESTS += filter_$(1)
FILTER_TESTS += filter_$(1)
filter_$(1)_CASE := $(1)
filter_$(1)_TOP := slk_tb_filter_top
filter_$(1)_FILES := $(FILTER_LIST) $(FILTER_TB_LIST)
filter_$(1)_CHECKS := $(FILTER_CHECK_LIST) $(FILTER_MONITOR_LIST)
filter_$(1)_CHECKERS := slk_model.filter.check
filter_$(1)_SEEDS := 1 2
filter_$(1)_SIMS := team verilator
filter_$(1)_DUT := slk_filter_top
filter_$(1)_DEFINES := SLK_TB_CHANNEL_COUNT_W=$(3)
filter_$(1)_CHANNEL_COUNT_W := $(3)
filter_$(1)_PRE := $(FILTER_CASES)/$(1)/cmds.txt
filter_$(1)_ARGS := +case=$(FILTER_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(2)
endef

$(foreach entry,$(FILTER_DIRECTED),$(eval $(call filter_test,$(call top_field,$(entry),1),$(call top_field,$(entry),2))))
$(foreach entry,$(FILTER_NARROW),$(eval $(call filter_narrow_test,$(call top_field,$(entry),1),$(call top_field,$(entry),2),$(call top_field,$(entry),3))))

# Case files from the Python model
$(FILTER_CASES)/%/cmds.txt: $(FILTER_MODEL_FILES) | $(TOP_VENV_READY)
	@echo "case: filter $*"
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd dv/model && $(TOP_PYTHON) -m slk_model.filter.cases $* $(CURDIR)/$(@D) \
	  $(if $(filter_$*_CHANNEL_COUNT_W),--channel-count-bits $(filter_$*_CHANNEL_COUNT_W)) \
	  > $(CURDIR)/$(@D)/cases.log 2>&1 || { cat $(CURDIR)/$(@D)/cases.log; rm -f $@; exit 1; }
	@cat $(@D)/cases.log

.PRECIOUS: $(FILTER_CASES)/%/cmds.txt

# Flat netlist of the filter for Icarus, which cannot read interface ports
$(FILTER_NETLIST): $(FILTER_FILES)
	@echo "netlist: slk_filter_top for Icarus"
	@mkdir -p $(@D)
	@yosys -q -l $(@D)/yosys.log -p "read_slang $(call file_args,$(FILTER_LIST)) --top slk_filter_top; \
	  proc; opt; wreduce; opt_clean; bwmuxmap; bmuxmap; demuxmap; rename slk_filter_top slk_filter_top_netlist; \
	  write_verilog -noattr $@.tmp" > /dev/null || { tail -20 $(@D)/yosys.log; exit 1; }
	@mv $@.tmp $@

# One Icarus image serves every netlist case
$(FILTER_NETLIST_IMAGE): $(FILTER_NETLIST) $(FILTER_NETLIST_TB_LIST) $(FILTER_TB_LIST) \
    $(call list_sources,$(FILTER_NETLIST_TB_LIST) $(FILTER_TB_LIST))
	@echo "build: filter netlist testbench icarus"
	@$(ICARUS) -o $@ -s slk_tb_filter_top $(FILTER_NETLIST) -f $(FILTER_NETLIST_TB_LIST) -f $(FILTER_TB_LIST) \
	  2>&1 | tee $(@D)/build.log
	@! grep -q -i error $(@D)/build.log

# Run the model check on one run folder
# $(1) test, $(2) simulator, $(3) seed
define filter_check
check-$(1)-$(2)-$(3): run-$(1)-$(2)-$(3)
	@dir=$(BUILD)/test/$(1)/$(2)/$(3); status=0; \
	for file in cmds.txt beats.txt case.json source.txt; do \
	  if [ -e $(FILTER_CASES)/$($(1)_CASE)/$$$$file ]; then ln -sf $(CURDIR)/$(FILTER_CASES)/$($(1)_CASE)/$$$$file $$$$dir/; fi; \
	done; \
	for checker in $($(1)_CHECKERS); do \
	  echo "check: $(1) $(2) seed $(3) with $$$$checker"; log=$$$$dir/$$$$checker.log; \
	  (cd dv/model && $(TOP_PYTHON) -m $$$$checker $(CURDIR)/$$$$dir) > $$$$log 2>&1 || status=$$$$?; \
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

$(foreach name,$(FILTER_TESTS),$(foreach sim,$(SIMULATORS),$(foreach seed,$($(name)_SEEDS),$(eval $(call filter_check,$(name),$(sim),$(seed))))))

# A run passes only when the model check passes as well
test: $(addprefix check-,$(foreach name,$(filter $(FILTER_TESTS),$(if $(T),$(T),$(TESTS))),$(call top_runs,$(name))))
$(foreach name,$(FILTER_TESTS),$(eval test-$(name): $(addprefix check-,$(call top_runs,$(name)))))
$(foreach name,$(FILTER_TESTS),$(foreach sim,$(SIMULATORS),$(eval test-$(name)-$(sim): $(addprefix check-,$(call top_runs,$(name),$(sim))))))

# Every directed case on both simulators, and every one on Icarus through the netlist
FILTER_RTL_TESTS := $(filter-out %_netlist,$(FILTER_TESTS))
FILTER_NETLIST_TESTS := $(filter %_netlist,$(FILTER_TESTS))

test-filter: $(addprefix check-,$(foreach name,$(FILTER_RTL_TESTS),$(call top_runs,$(name))))
	$(call summarize,$(foreach name,$(FILTER_RTL_TESTS),$(foreach sim,$(filter $(SIMULATORS),$($(name)_SIMS)),$(foreach seed,$($(name)_SEEDS),$(BUILD)/test/$(name)/$(sim)/$(seed)/result))),test-filter)

test-filter-icarus: $(foreach name,$(FILTER_NETLIST_TESTS),check-$(name)-icarus-1)
	$(call summarize,$(foreach name,$(FILTER_NETLIST_TESTS),$(BUILD)/test/$(name)/icarus/1/result),test-filter-icarus)

.PHONY: test-filter test-filter-icarus

include $(wildcard dv/filter/filter_measure.mk)
