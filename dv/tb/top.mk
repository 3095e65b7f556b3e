# Top-level tests of the whole block

TOP_CASES := $(BUILD)/top/cases
TOP_VENV := $(CURDIR)/build/venv
TOP_PYTHON := $(TOP_VENV)/bin/python
TOP_VENV_READY := $(TOP_VENV)/ready
TOP_MODEL_FILES := $(wildcard dv/model/slk_model/*.py) $(wildcard dv/tests/cases/*)
TOP_NETLIST := $(BUILD)/top/icarus/slk_top_netlist.v
TOP_MACROS := fakeram7_256x32 fakeregfile_128x64
TOP_TESTS :=

# Directed cases in make test: case, seeds, simulators, cycle limit
TOP_DIRECTED := \
	registers:1,2:team,verilator:20000 \
	apply_edge:1:team:30000 \
	basic:1,2:team:60000 \
	same_clock:1:team:60000 \
	reset_mid_traffic:1,2:team,verilator:80000 \
	sync:1:team:140000 \
	apply_under_traffic:1:team:120000 \
	snapshot_clear:1:team:140000 \
	tables_under_traffic:1:team:140000 \
	gate_edges:1:team:100000 \
	undershoot:1:team:100000 \
	overrange_stuck:1:team:180000 \
	stall:1:team:160000 \
	loss_burst:1:team:60000 \
	local_level:1:team:60000 \
	sync_mid_run:1:team:100000 \
	sync_run_fall:1,2:team,verilator:60000 \
	pileup_shapes:1:team:60000 \
	polarity_live:1:team:60000 \
	slow_tail_rate:1:team:80000 \
	dc_step:1:team:80000 \
	apply_busy:1:team:40000 \
	short_gate_marks:1:team:40000 \
	disabled_channel:1,2:team,verilator:200000 \
	switch_off_sweep:1,2:team,verilator:20000 \
	short_reset:1,2,3,4,5,6:team,verilator:30000 \
	sync_back:1,2:team,verilator:40000 \
	sync_status:1,2:team,verilator:20000

# Measurement cases in make measure, on the team simulator. The stall case of
# make test is measured as well.
TOP_MEASURED := \
	rate:160000 \
	pileup_pairs:220000 \
	pileup_single:220000 \
	timing:260000 \
	class_agreement:260000

top_field = $(word $(2),$(subst :, ,$(1)))
top_list = $(subst $(comma), ,$(1))
comma := ,

# Register one case
# $(1) case, $(2) seeds, $(3) simulators, $(4) cycle limit
define top_test
TESTS += top_$(1)
TOP_TESTS += top_$(1)
top_$(1)_CASE := $(1)
top_$(1)_TOP := slk_tb_top
top_$(1)_FILES := $(DESIGN_LIST) dv/tb/slk_tb_top.f
top_$(1)_CHECKS := $(CHECK_LIST) dv/tb/slk_tb_monitors.f
top_$(1)_SEEDS := $(2)
top_$(1)_SIMS := $(3)
top_$(1)_DUT := slk_top
top_$(1)_PRE := $(TOP_CASES)/$(1)/cmds.txt
top_$(1)_ARGS := +case=$(TOP_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(4)
endef

$(foreach entry,$(TOP_DIRECTED),$(eval $(call top_test,$(call top_field,$(entry),1),$(call top_list,$(call top_field,$(entry),2)),$(call top_list,$(call top_field,$(entry),3)),$(call top_field,$(entry),4))))

# Measurement cases get no simulator, so make test leaves them out
$(foreach entry,$(TOP_MEASURED),$(eval $(call top_test,$(call top_field,$(entry),1),1,,$(call top_field,$(entry),2))))

# Every directed case on Icarus, through a netlist written out by Yosys,
# because Icarus cannot read interface ports. The runs take from minutes to
# an hour each, so they have no simulator here and make test leaves them out.
# make test-icarus runs them all; make test-top_<case>_netlist-icarus runs one.
# $(1) case, $(2) cycle limit
define top_netlist_test
TESTS += top_$(1)_netlist
TOP_TESTS += top_$(1)_netlist
ICARUS_TESTS += top_$(1)_netlist
top_$(1)_netlist_CASE := $(1)
top_$(1)_netlist_TOP := slk_tb_top
top_$(1)_netlist_FILES := dv/tb/slk_tb_netlist.f dv/tb/slk_tb_top.f
top_$(1)_netlist_VVP := $(TOP_NETLIST_IMAGE)
top_$(1)_netlist_SEEDS := 1
top_$(1)_netlist_SIMS :=
top_$(1)_netlist_PRE := $(TOP_CASES)/$(1)/cmds.txt
top_$(1)_netlist_ARGS := +case=$(TOP_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(2)
endef

ICARUS_TESTS :=
TOP_NETLIST_IMAGE := $(BUILD)/top/icarus/sim.vvp
$(foreach entry,$(TOP_DIRECTED),$(eval $(call top_netlist_test,$(call top_field,$(entry),1),$(call top_field,$(entry),4))))

# The model's Python environment, NumPy and SciPy at the versions of dv/model/requirements.txt
# in build/venv, made on first use; the install needs the package index. An environment that
# already imports both is kept as it is, and the stamp is written only once both import, so a
# failed install is tried again.
$(TOP_VENV_READY):
	@echo "venv: NumPy and SciPy in $(TOP_VENV)"
	@test -x $(TOP_PYTHON) || python3 -m venv $(TOP_VENV)
	@$(TOP_PYTHON) -c 'import numpy, scipy' 2>/dev/null \
	  || $(TOP_PYTHON) -m pip install -q -r dv/model/requirements.txt
	@$(TOP_PYTHON) -c 'import numpy, scipy'
	@touch $@

venv: $(TOP_VENV_READY)
.PHONY: venv

# Case files from the Python model
$(TOP_CASES)/%/cmds.txt: $(TOP_MODEL_FILES) | $(TOP_VENV_READY)
	@echo "case: $*"
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd dv/model && $(TOP_PYTHON) -m slk_model.cases $* $(CURDIR)/$(@D) 2>&1 | tee $(CURDIR)/$(@D)/cases.log

.PRECIOUS: $(TOP_CASES)/%/cmds.txt

# Flat netlist without interface ports; the macros stay as black boxes
$(TOP_NETLIST): $(DESIGN_FILES) $(MODEL_FILES)
	@echo "netlist: slk_top for Icarus"
	@mkdir -p $(@D)
	@yosys -q -l $(@D)/yosys.log -p "read_slang $(call file_args,$(MODEL_LIST) $(DESIGN_LIST)) --top slk_top \
	  $(addprefix --blackboxed-module ,$(TOP_MACROS)); setparam -unset DEPTH $(addprefix t:,$(TOP_MACROS)); \
	  proc; opt; wreduce; opt_clean; bwmuxmap; bmuxmap; demuxmap; rename slk_top slk_top_netlist; \
	  write_verilog -noattr $@.tmp" > /dev/null || { tail -20 $(@D)/yosys.log; exit 1; }
	@mv $@.tmp $@

# One Icarus image serves every netlist case
$(TOP_NETLIST_IMAGE): $(TOP_NETLIST) $(MODEL_LIST) dv/tb/slk_tb_netlist.f dv/tb/slk_tb_top.f \
    $(call list_sources,dv/tb/slk_tb_netlist.f dv/tb/slk_tb_top.f)
	@echo "build: netlist testbench icarus"
	@$(ICARUS) -o $@ -s slk_tb_top -f $(MODEL_LIST) -f dv/tb/slk_tb_netlist.f -f dv/tb/slk_tb_top.f \
	  2>&1 | tee $(@D)/build.log
	@! grep -q -i error $(@D)/build.log

# Compare the logs of a run with the model
# $(1) test, $(2) simulator, $(3) seed
define top_check
check-$(1)-$(2)-$(3): run-$(1)-$(2)-$(3)
	@dir=$(BUILD)/test/$(1)/$(2)/$(3); status=0; \
	for file in stim.hex cmds.txt truth.json case.json; do \
	  if [ -e $(TOP_CASES)/$($(1)_CASE)/$$$$file ]; then ln -sf $(CURDIR)/$(TOP_CASES)/$($(1)_CASE)/$$$$file $$$$dir/; fi; \
	done; \
	echo "check: $(1) $(2) seed $(3)"; \
	(cd dv/model && $(TOP_PYTHON) -m slk_model.check $(CURDIR)/$$$$dir) > $$$$dir/check.log 2>&1 || status=$$$$?; \
	grep -v '^model:' $$$$dir/check.log || true; \
	if [ $$$$status -eq 0 ] && grep -q '^PASS' $$$$dir/check.log && ! grep -Eq '^(FAIL|ERROR)' $$$$dir/check.log \
	    && [ "$$$$(cat $$$$dir/result 2>/dev/null)" = PASS ]; then \
	  echo "PASS $(1) $(2) seed $(3) with the model check"; \
	else \
	  echo FAIL > $$$$dir/result; echo "FAIL $(1) $(2) seed $(3) (check exit $$$$status, log $$$$dir/check.log)"; \
	fi

.PHONY: check-$(1)-$(2)-$(3)
endef

top_runs = $(foreach sim,$(filter $(SIMULATORS),$(if $(2),$(2),$($(1)_SIMS))),$(foreach seed,$($(1)_SEEDS),$(1)-$(sim)-$(seed)))

$(foreach name,$(TOP_TESTS),$(foreach sim,$(SIMULATORS),$(foreach seed,$($(name)_SEEDS),$(eval $(call top_check,$(name),$(sim),$(seed))))))

# A top-level run passes only when the model check passes as well
test: $(addprefix check-,$(foreach name,$(filter $(TOP_TESTS),$(if $(T),$(T),$(TESTS))),$(call top_runs,$(name))))
$(foreach name,$(TOP_TESTS),$(eval test-$(name): $(addprefix check-,$(call top_runs,$(name)))))
$(foreach name,$(TOP_TESTS),$(foreach sim,$(SIMULATORS),$(eval test-$(name)-$(sim): $(addprefix check-,$(call top_runs,$(name),$(sim))))))

# Every directed case on Icarus
test-icarus: $(addprefix check-,$(foreach name,$(ICARUS_TESTS),$(name)-icarus-1))
	$(call summarize,$(foreach name,$(ICARUS_TESTS),$(BUILD)/test/$(name)/icarus/1/result),test-icarus)

.PHONY: test-icarus

# Every top-level run of make test, without the unit tests
test-top: $(addprefix check-,$(foreach name,$(TOP_TESTS),$(call top_runs,$(name))))
	$(call summarize,$(foreach name,$(TOP_TESTS),$(foreach sim,$(filter $(SIMULATORS),$($(name)_SIMS)),$(foreach seed,$($(name)_SEEDS),$(BUILD)/test/$(name)/$(sim)/$(seed)/result))),test-top)

.PHONY: test-top

# Figures of merit
define top_measure
measure-$(1): check-top_$(1)-team-1
	@dir=$(BUILD)/test/top_$(1)/team/1; status=0; \
	echo "measure: $(1)"; \
	(cd dv/model && $(TOP_PYTHON) -m slk_model.measure $(1) $(CURDIR)/$$$$dir) > $$$$dir/measure.log 2>&1 || status=$$$$?; \
	cat $$$$dir/measure.log; \
	if [ $$$$status -eq 0 ] && [ "$$$$(cat $$$$dir/result 2>/dev/null)" = PASS ] \
	    && grep -q PASS $$$$dir/measure.log && ! grep -Eq '(^|[^A-Z])(MISS|FAIL|ERROR)' $$$$dir/measure.log; then \
	  echo PASS > $$$$dir/measure; echo "PASS measure $(1)"; \
	else \
	  echo FAIL > $$$$dir/measure; echo "FAIL measure $(1) (exit $$$$status, log $$$$dir/measure.log)"; \
	fi

.PHONY: measure-$(1)
endef

TOP_MEASURE_CASES := $(foreach entry,$(TOP_MEASURED),$(call top_field,$(entry),1)) stall
$(foreach case,$(TOP_MEASURE_CASES),$(eval $(call top_measure,$(case))))

measure: $(addprefix measure-,$(TOP_MEASURE_CASES))
	$(call summarize,$(foreach case,$(TOP_MEASURE_CASES),$(BUILD)/test/top_$(case)/team/1/measure),measure)

.PHONY: measure
