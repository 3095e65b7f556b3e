# Gain engine figures and the closed-loop system test

GAIN_MEASURE_CASES := $(BUILD)/gain/measure
GAIN_FIGURE_DIR := $(BUILD)/gain/figures
GAIN_MEASURE_TESTS :=

# Measured cases on the team simulator, outside make test: case, cycle limit
GAIN_MEASURED := \
	rate:400000 \
	host:300000 \
	conservation:400000

# Closed-loop cases, one run a seed on the team simulator: case, cycle limit
GAIN_SEEDED := \
	loop:4000000 \
	lost:4000000 \
	drift:3500000
GAIN_SEEDS := 1 2 3

# The drift case streams about two million beats, past the source's usual depth
GAIN_SEEDED_BEATS := 4194304

# Register one measured case on the team simulator
# $(1) case folder and test suffix, $(2) cycle limit, $(3) seed, $(4) defines
define gain_measure_test
TESTS += gain_measure_$(1)
GAIN_MEASURE_TESTS += gain_measure_$(1)
gain_measure_$(1)_CASE := $(GAIN_MEASURE_CASES)/$(1)
gain_measure_$(1)_TOP := slk_tb_gain_top
gain_measure_$(1)_FILES := $(GAIN_LIST) $(GAIN_TB_LIST)
gain_measure_$(1)_CHECKS := $(GAIN_CHECK_LIST) $(GAIN_MONITOR_LIST)
gain_measure_$(1)_CHECKERS := slk_model.gain.check
gain_measure_$(1)_SEEDS := $(3)
gain_measure_$(1)_SIMS :=
gain_measure_$(1)_DUT := slk_gain_top
gain_measure_$(1)_DEFINES := $(4)
gain_measure_$(1)_PRE := $(GAIN_MEASURE_CASES)/$(1)/cmds.txt
gain_measure_$(1)_ARGS := +case=$(GAIN_MEASURE_CASES)/$(1) +out=$$$$$$$$dir +max_clocks=$(2)
endef

$(foreach entry,$(GAIN_MEASURED),$(eval $(call gain_measure_test,$(call top_field,$(entry),1),$(call top_field,$(entry),2),1)))

# Register one seed of a closed-loop case with its own case files. The generator
# and the simulator's random start take the same seed.
# $(1) case, $(2) cycle limit, $(3) seed
define gain_seeded_test
$(call gain_measure_test,$(1)_$(3),$(2),$(3),SLK_TB_AXIS_BEATS=$(GAIN_SEEDED_BEATS))

$(GAIN_MEASURE_CASES)/$(1)_$(3)/cmds.txt: $(GAIN_MODEL_FILES) | $(TOP_VENV_READY)
	@echo "case: gain measure $(1) seed $(3)"
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@cd dv/model && $(TOP_PYTHON) -m slk_model.gain.generator $(1) $(CURDIR)/$$(@D) --seed $(3) 2>&1 \
	  | tee $(CURDIR)/$$(@D)/cases.log
endef

$(foreach entry,$(GAIN_SEEDED),$(foreach seed,$(GAIN_SEEDS),$(eval $(call gain_seeded_test,$(call top_field,$(entry),1),$(call top_field,$(entry),2),$(seed)))))

# Figures of one seed of a closed-loop case from its checked run, kept for the worst
# $(1) case, $(2) seed
define gain_measure_seed
measure-gain_$(1)_$(2): check-gain_measure_$(1)_$(2)-team-$(2)
	@dir=$(BUILD)/test/gain_measure_$(1)_$(2)/team/$(2); status=0; \
	echo "measure: gain $(1) seed $(2)"; rm -f $$$$dir/figures.json; \
	(cd dv/model && $(TOP_PYTHON) -m slk_model.gain.measure $(1) $(CURDIR)/$$$$dir \
	  --keep $(CURDIR)/$$$$dir/figures.json) > $$$$dir/measure.log 2>&1 || status=$$$$?; \
	cat $$$$dir/measure.log; \
	if [ $$$$status -eq 0 ] && [ "$$$$(cat $$$$dir/result 2>/dev/null)" = PASS ] \
	    && grep -q '^PASS' $$$$dir/measure.log && ! grep -Eq '(^|[^A-Z])(MISS|FAIL|ERROR)' $$$$dir/measure.log; then \
	  echo PASS > $$$$dir/measure; echo "PASS measure gain $(1) seed $(2)"; \
	else \
	  echo FAIL > $$$$dir/measure; echo "FAIL measure gain $(1) seed $(2) (exit $$$$status, log $$$$dir/measure.log)"; \
	fi

.PHONY: measure-gain_$(1)_$(2)
endef

# Worst figures of a closed-loop case over its seeds, with the value of each seed
# $(1) case
define gain_measure_seeded
measure-gain_$(1): $(foreach seed,$(GAIN_SEEDS),measure-gain_$(1)_$(seed))
	@dir=$(GAIN_FIGURE_DIR); mkdir -p $$$$dir; status=0; \
	runs="$(foreach seed,$(GAIN_SEEDS),$(BUILD)/test/gain_measure_$(1)_$(seed)/team/$(seed))"; \
	echo "measure: gain $(1) over seeds $(GAIN_SEEDS)"; kept=""; \
	for run in $$$$runs; do \
	  [ "$$$$(cat $$$$run/measure 2>/dev/null)" = PASS ] || status=1; kept="$$$$kept $(CURDIR)/$$$$run/figures.json"; \
	done; \
	(cd dv/model && $(TOP_PYTHON) -m slk_model.gain.measure $(1) --worst $$$$kept) > $$$$dir/$(1).log 2>&1 \
	  || status=$$$$?; \
	cat $$$$dir/$(1).log; \
	if [ $$$$status -eq 0 ] && grep -q '^PASS' $$$$dir/$(1).log \
	    && ! grep -Eq '(^|[^A-Z])(MISS|FAIL|ERROR)' $$$$dir/$(1).log; then \
	  echo PASS > $$$$dir/$(1).result; echo "PASS measure gain $(1)"; \
	else \
	  echo FAIL > $$$$dir/$(1).result; echo "FAIL measure gain $(1) (exit $$$$status, log $$$$dir/$(1).log)"; \
	fi

.PHONY: measure-gain_$(1)
endef

GAIN_SEEDED_FIGURES := $(foreach entry,$(GAIN_SEEDED),$(call top_field,$(entry),1))
$(foreach case,$(GAIN_SEEDED_FIGURES),$(foreach seed,$(GAIN_SEEDS),$(eval $(call gain_measure_seed,$(case),$(seed)))))
$(foreach case,$(GAIN_SEEDED_FIGURES),$(eval $(call gain_measure_seeded,$(case))))

# The closed-loop figures join make measure-gain with a count of their own
measure-gain: measure-gain-closed-loop
measure-gain-closed-loop: $(addprefix measure-gain_,$(GAIN_SEEDED_FIGURES))
	$(call summarize,$(foreach case,$(GAIN_SEEDED_FIGURES),$(GAIN_FIGURE_DIR)/$(case).result),measure-gain-closed-loop)

.PHONY: measure-gain-closed-loop

# Discriminator and gain engine joined by the broadcast connection, the loop
# closed through the ADC lanes. The two file lists share packages, so they are
# passed as one list without repeats.
GAIN_SYSTEM_CASE := $(GAIN_MEASURE_CASES)/system
TESTS += system_gain
GAIN_MEASURE_TESTS += system_gain
system_gain_CASE := $(GAIN_SYSTEM_CASE)
system_gain_TOP := slk_tb_gain_system
system_gain_FILES = $(call uniq,$(call list_sources,$(DESIGN_LIST) $(GAIN_LIST))) dv/gain/slk_tb_gain_system.f
system_gain_CHECKS := $(CHECK_LIST) $(GAIN_CHECK_LIST) dv/gain/slk_tb_gain_system_monitors.f
system_gain_CHECKERS := slk_model.gain.check slk_model.gain.system_check
system_gain_SEEDS := 1
system_gain_SIMS := team verilator
system_gain_DUT := slk_top slk_gain_top
system_gain_PRE := $(GAIN_SYSTEM_CASE)/cmds.txt
system_gain_ARGS := +case=$(GAIN_SYSTEM_CASE) +out=$$$$dir +max_clocks=400000

# Case files from the closed-loop generator
$(GAIN_MEASURE_CASES)/%/cmds.txt: $(GAIN_MODEL_FILES) | $(TOP_VENV_READY)
	@echo "case: gain measure $*"
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd dv/model && $(TOP_PYTHON) -m slk_model.gain.generator $* $(CURDIR)/$(@D) 2>&1 | tee $(CURDIR)/$(@D)/cases.log

$(GAIN_SYSTEM_CASE)/cmds.txt: $(GAIN_MODEL_FILES) $(TOP_MODEL_FILES) | $(TOP_VENV_READY)
	@echo "case: gain system"
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd dv/model && $(TOP_PYTHON) -m slk_model.gain.system case $(CURDIR)/$(@D) 2>&1 | tee $(CURDIR)/$(@D)/cases.log

.PRECIOUS: $(GAIN_MEASURE_CASES)/%/cmds.txt

# Run the model check on one run folder
# $(1) test, $(2) simulator, $(3) seed
define gain_measure_check
check-$(1)-$(2)-$(3): run-$(1)-$(2)-$(3)
	@dir=$(BUILD)/test/$(1)/$(2)/$(3); status=0; \
	for file in cmds.txt top_cmds.txt beats.txt stim.hex pulse.hex case.json; do \
	  if [ -e $($(1)_CASE)/$$$$file ]; then ln -sf $(CURDIR)/$($(1)_CASE)/$$$$file $$$$dir/; fi; \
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

$(foreach name,$(GAIN_MEASURE_TESTS),$(foreach sim,$(SIMULATORS),$(foreach seed,$($(name)_SEEDS),$(eval $(call gain_measure_check,$(name),$(sim),$(seed))))))

# A run passes only when the model check passes as well
test: $(addprefix check-,$(foreach name,$(filter $(GAIN_MEASURE_TESTS),$(if $(T),$(T),$(TESTS))),$(call top_runs,$(name))))
$(foreach name,$(GAIN_MEASURE_TESTS),$(eval test-$(name): $(addprefix check-,$(call top_runs,$(name)))))

# Figures of the engine, each from a checked run on the team simulator
# $(1) figure, $(2) test, $(3) module and its arguments
define gain_measure
measure-gain_$(1): check-$(2)-team-1
	@dir=$(BUILD)/test/$(2)/team/1; status=0; \
	echo "measure: gain $(1)"; \
	(cd dv/model && $(TOP_PYTHON) -m $(3) $(CURDIR)/$$$$dir) > $$$$dir/measure.log 2>&1 || status=$$$$?; \
	cat $$$$dir/measure.log; \
	if [ $$$$status -eq 0 ] && [ "$$$$(cat $$$$dir/result 2>/dev/null)" = PASS ] \
	    && grep -q '^PASS' $$$$dir/measure.log && ! grep -Eq '(^|[^A-Z])(MISS|FAIL|ERROR)' $$$$dir/measure.log; then \
	  echo PASS > $$$$dir/measure; echo "PASS measure gain $(1)"; \
	else \
	  echo FAIL > $$$$dir/measure; echo "FAIL measure gain $(1) (exit $$$$status, log $$$$dir/measure.log)"; \
	fi

.PHONY: measure-gain_$(1)
endef

GAIN_FIGURES := $(foreach entry,$(GAIN_MEASURED),$(call top_field,$(entry),1))
$(foreach case,$(GAIN_FIGURES),$(eval $(call gain_measure,$(case),gain_measure_$(case),slk_model.gain.measure $(case))))
$(eval $(call gain_measure,system,system_gain,slk_model.gain.system measure))

measure-gain: $(addprefix measure-gain_,$(GAIN_FIGURES) system)
	$(call summarize,$(foreach case,$(GAIN_FIGURES),$(BUILD)/test/gain_measure_$(case)/team/1/measure) \
	  $(BUILD)/test/system_gain/team/1/measure,measure-gain)

measure: measure-gain

.PHONY: measure-gain
