# Gain engine cases written for coverage

# Case, cycle limit. They join the directed cases, so make test runs them with
# the same seeds and simulators.
GAIN_COVER_DIRECTED := \
	deadband_edges:40000 \
	run_saturation:80000

GAIN_DIRECTED += $(GAIN_COVER_DIRECTED)

# Case files from the coverage cases' generator
GAIN_COVER_CASE_FILES := $(foreach entry,$(GAIN_COVER_DIRECTED),$(GAIN_CASES)/$(firstword $(subst :, ,$(entry)))/cmds.txt)

$(GAIN_COVER_CASE_FILES): $(GAIN_CASES)/%/cmds.txt: $(GAIN_MODEL_FILES) | $(TOP_VENV_READY)
	@echo "case: gain $*"
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd dv/model && $(TOP_PYTHON) -m slk_model.gain.cases_cover $* $(CURDIR)/$(@D) > $(CURDIR)/$(@D)/cases.log 2>&1 \
	  || { cat $(CURDIR)/$(@D)/cases.log; rm -f $@; exit 1; }
	@cat $(@D)/cases.log
