# Trigger unit test

TESTS += trigger
trigger_TOP := tb_slk_trigger
trigger_FILES := dv/unit/trigger/trigger.f
trigger_CHECKS := rtl/checkers/slk_trigger_checker.sv
trigger_SEEDS := 1 2 3
trigger_DUT := slk_trigger
# The trigger's interface ports are beyond the Icarus parser
trigger_SIMS := team verilator

TRIGGER_VECTORS := $(BUILD)/test/trigger/vectors
TRIGGER_PYTHON := $(if $(wildcard $(BUILD)/venv/bin/python),$(BUILD)/venv/bin/python,python3)

# The vector model arms nothing before sample 600, so the testbench holds warm-up that long
trigger_ARGS := +vectors=$(TRIGGER_VECTORS) +warmup=600
trigger_PRE := $(TRIGGER_VECTORS)/cases.txt

# Write the vectors and list their cases
$(TRIGGER_VECTORS)/cases.txt: dv/unit/trigger/make_vectors.py $(wildcard dv/model/slk_model/*.py)
	@echo "vectors: trigger"
	@rm -rf $(TRIGGER_VECTORS) && mkdir -p $(TRIGGER_VECTORS)
	@$(TRIGGER_PYTHON) dv/unit/trigger/make_vectors.py $(TRIGGER_VECTORS)
	@for stimulus in $(TRIGGER_VECTORS)/*/stim.txt; do \
	  basename $$(dirname $$stimulus); \
	done > $@.partial && mv $@.partial $@
