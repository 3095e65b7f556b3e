# Event processor and time base unit test

TESTS += processor
processor_TOP := slk_event_processor_tb
processor_FILES := dv/unit/processor/processor.f
processor_CHECKS := rtl/checkers/slk_event_processor_checker.sv rtl/checkers/slk_threshold_table_checker.sv \
	rtl/checkers/slk_timebase_checker.sv
processor_SEEDS := 1 2 3
processor_DUT := slk_event_processor slk_timebase
# The processor's interface array port is beyond the Icarus parser
processor_SIMS := team verilator

PROCESSOR_VECTORS := $(BUILD)/test/processor/vectors
PROCESSOR_PYTHON := $(if $(wildcard $(BUILD)/venv/bin/python),$(BUILD)/venv/bin/python,python3)

processor_ARGS := +vectors=$(PROCESSOR_VECTORS)
processor_PRE := $(PROCESSOR_VECTORS)/cases.txt

# Write the vectors and list their cases
$(PROCESSOR_VECTORS)/cases.txt: dv/unit/processor/make_vectors.py $(wildcard dv/model/slk_model/*.py)
	@echo "vectors: processor"
	@rm -rf $(PROCESSOR_VECTORS) && mkdir -p $(PROCESSOR_VECTORS)
	@$(PROCESSOR_PYTHON) dv/unit/processor/make_vectors.py $(PROCESSOR_VECTORS)
	@for events in $(PROCESSOR_VECTORS)/*/events.txt; do \
	  basename $$(dirname $$events); \
	done > $@.partial && mv $@.partial $@
