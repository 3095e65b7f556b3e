# Gain-stabilization engine tests

GAIN_CASES := $(BUILD)/gain/cases
GAIN_MODEL_FILES := $(wildcard dv/model/slk_model/*.py dv/model/slk_model/gain/*.py)
GAIN_NETLIST := build/gain/icarus/slk_gain_top_netlist.v
GAIN_NETLIST_IMAGE := build/gain/icarus/sim.vvp
GAIN_NETLIST_TB_LIST := dv/gain/slk_tb_gain_netlist.f
GAIN_TB_LIST := dv/gain/slk_tb_gain_top.f
GAIN_MONITOR_LIST := dv/gain/slk_tb_gain_monitors.f
GAIN_TESTS :=

# Directed cases in make test: case, cycle limit. Each runs seeds 1 and 2 on
# both simulators, and seed 1 on Icarus through the netlist.
GAIN_DIRECTED := \
	registers:20000 \
	first_clock:20000 \
	window_edges:60000 \
	window_extremes:60000 \
	peak_outside:120000 \
	limits_slew:120000 \
	code_outside_limits:80000 \
	polarity:80000 \
	negative_rounding:80000 \
	settle_edges:80000 \
	same_channel_spacing:60000 \
	readout_stall:120000 \
	run_guard:120000 \
	writes_while_running:80000 \
	track_at_batch_end:60000 \
	code_after_track_clear:60000 \
	consecutive_batch_ends:60000 \
	tracking_edges:60000 \
	timeout_at_batch_end:300000 \
	framing:40000 \
	refused_writes:40000 \
	reset_mid_traffic:80000 \
	refused_writes_in_update:20000 \
	uncapped_steps:400000 \
	full_batch_imbalance:150000 \
	run_guard_release:20000 \
	readout_stall_spacing:60000 \
	reset_mid_access:20000

# Cases that close the engine's coverage
include $(wildcard dv/gain/gain_cover.mk)

# Register one case
# $(1) case, $(2) cycle limit
define gain_test
TESTS += gain_$(1)
GAIN_TESTS += gain_$(1)
gain_$(1)_CASE := $(1)
gain_$(1)_TOP := slk_tb_gain_top
gain_$(1)_FILES := $(GAIN_LIST) $(GAIN_TB_LIST)
gain_$(1)_CHECKS := $(GAIN_CHECK_LIST) $(GAIN_MONITOR_LIST)
gain_$(1)_CHECKERS := slk_model.gain.check
gain_$(1)_SEEDS := 1 2
gain_$(1)_SIMS := team verilator
gain_$(1)_DUT := slk_gain_top
gain_$(1)_PRE := $(GAIN_CASES)/$(1)/cmds.txt
gain_$(1)_ARGS := +case=$(GAIN_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(2)

# The same case on Icarus through the netlist, outside make test
TESTS += gain_$(1)_netlist
GAIN_TESTS += gain_$(1)_netlist
gain_$(1)_netlist_CASE := $(1)
gain_$(1)_netlist_TOP := slk_tb_gain_top
gain_$(1)_netlist_FILES := $(GAIN_NETLIST_TB_LIST) $(GAIN_TB_LIST)
gain_$(1)_netlist_VVP := $(GAIN_NETLIST_IMAGE)
gain_$(1)_netlist_CHECKS :=
gain_$(1)_netlist_CHECKERS := slk_model.gain.check
gain_$(1)_netlist_SEEDS := 1
gain_$(1)_netlist_SIMS :=
gain_$(1)_netlist_PRE := $(GAIN_CASES)/$(1)/cmds.txt
gain_$(1)_netlist_ARGS := +case=$(GAIN_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(2)
endef

$(foreach entry,$(GAIN_DIRECTED),$(eval $(call gain_test,$(call top_field,$(entry),1),$(call top_field,$(entry),2))))

# Case files from the Python model
$(GAIN_CASES)/%/cmds.txt: $(GAIN_MODEL_FILES) | $(TOP_VENV_READY)
	@echo "case: gain $*"
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd dv/model && $(TOP_PYTHON) -m slk_model.gain.cases $* $(CURDIR)/$(@D) 2>&1 | tee $(CURDIR)/$(@D)/cases.log

.PRECIOUS: $(GAIN_CASES)/%/cmds.txt

# Flat netlist of the engine for Icarus
$(GAIN_NETLIST): $(GAIN_FILES) $(MODEL_FILES)
	@echo "netlist: slk_gain_top for Icarus"
	@mkdir -p $(@D)
	@yosys -q -l $(@D)/yosys.log -p "read_slang $(call file_args,$(MODEL_LIST) $(GAIN_LIST)) --top slk_gain_top; \
	  proc; opt; wreduce; opt_clean; bwmuxmap; bmuxmap; demuxmap; rename slk_gain_top slk_gain_top_netlist; \
	  write_verilog -noattr $@.tmp" > /dev/null || { tail -20 $(@D)/yosys.log; exit 1; }
	@mv $@.tmp $@

# One Icarus image serves every netlist case
$(GAIN_NETLIST_IMAGE): $(GAIN_NETLIST) $(MODEL_LIST) $(GAIN_NETLIST_TB_LIST) $(GAIN_TB_LIST) \
    $(call list_sources,$(GAIN_NETLIST_TB_LIST) $(GAIN_TB_LIST))
	@echo "build: gain netlist testbench icarus"
	@$(ICARUS) -o $@ -s slk_tb_gain_top -f $(MODEL_LIST) -f $(GAIN_NETLIST_TB_LIST) -f $(GAIN_TB_LIST) \
	  2>&1 | tee $(@D)/build.log
	@! grep -q -i error $(@D)/build.log

# Run the model check on one run folder
# $(1) test, $(2) simulator, $(3) seed
define gain_check
check-$(1)-$(2)-$(3): run-$(1)-$(2)-$(3)
	@dir=$(BUILD)/test/$(1)/$(2)/$(3); status=0; \
	for file in cmds.txt beats.txt case.json; do \
	  if [ -e $(GAIN_CASES)/$($(1)_CASE)/$$$$file ]; then ln -sf $(CURDIR)/$(GAIN_CASES)/$($(1)_CASE)/$$$$file $$$$dir/; fi; \
	done; \
	for checker in $($(1)_CHECKERS); do \
	  echo "check: $(1) $(2) seed $(3) with $$$$checker"; log=$$$$dir/$$$$checker.log; \
	  (cd dv/model && $(TOP_PYTHON) -m $$$$checker $(CURDIR)/$$$$dir) > $$$$log 2>&1 || status=$$$$?; \
	  grep -v '^model:' $$$$log | head -100 || true; \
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

$(foreach name,$(GAIN_TESTS),$(foreach sim,$(SIMULATORS),$(foreach seed,$($(name)_SEEDS),$(eval $(call gain_check,$(name),$(sim),$(seed))))))

# A run passes only when the model check passes as well
test: $(addprefix check-,$(foreach name,$(filter $(GAIN_TESTS),$(if $(T),$(T),$(TESTS))),$(call top_runs,$(name))))
$(foreach name,$(GAIN_TESTS),$(eval test-$(name): $(addprefix check-,$(call top_runs,$(name)))))
$(foreach name,$(GAIN_TESTS),$(foreach sim,$(SIMULATORS),$(eval test-$(name)-$(sim): $(addprefix check-,$(call top_runs,$(name),$(sim))))))

# Every directed case on both simulators, and every one on Icarus through the netlist
GAIN_RTL_TESTS := $(filter-out %_netlist,$(GAIN_TESTS))
GAIN_NETLIST_TESTS := $(filter %_netlist,$(GAIN_TESTS))

test-gain: $(addprefix check-,$(foreach name,$(GAIN_RTL_TESTS),$(call top_runs,$(name))))
	$(call summarize,$(foreach name,$(GAIN_RTL_TESTS),$(foreach sim,$(filter $(SIMULATORS),$($(name)_SIMS)),$(foreach seed,$($(name)_SEEDS),$(BUILD)/test/$(name)/$(sim)/$(seed)/result))),test-gain)

test-gain-icarus: $(foreach name,$(GAIN_NETLIST_TESTS),check-$(name)-icarus-1)
	$(call summarize,$(foreach name,$(GAIN_NETLIST_TESTS),$(BUILD)/test/$(name)/icarus/1/result),test-gain-icarus)

.PHONY: test-gain test-gain-icarus

include $(wildcard dv/gain/gain_measure.mk)
