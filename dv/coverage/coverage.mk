# Line, branch and cover point coverage

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_MIN := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_REPORT := dv/coverage/coverage_report.py

# Unit tests on Verilator and every directed case of the four tops
COVERAGE_UNITS := $(foreach name,$(filter-out $(TOP_TESTS) $(ANALYZER_TESTS) $(GAIN_TESTS) $(GAIN_MEASURE_TESTS) $(FILTER_TESTS) $(FILTER_MEASURE_TESTS),$(filter $(T),$(TESTS))),$(if $(filter verilator,$($(name)_SIMS)),$(name)))
COVERAGE_CASES := $(foreach entry,$(TOP_DIRECTED),$(if $(filter $(T),top_$(call top_field,$(entry),1)),top_$(call top_field,$(entry),1)))
COVERAGE_ANALYZER_CASES := $(foreach entry,$(ANALYZER_DIRECTED),$(if $(filter $(T),analyzer_$(call top_field,$(entry),1)),analyzer_$(call top_field,$(entry),1)))
COVERAGE_GAIN_CASES := $(foreach entry,$(GAIN_DIRECTED),$(if $(filter $(T),gain_$(call top_field,$(entry),1)),gain_$(call top_field,$(entry),1)))
COVERAGE_FILTER_CASES := $(foreach entry,$(FILTER_DIRECTED) $(FILTER_NARROW),$(if $(filter $(T),filter_$(call top_field,$(entry),1)),filter_$(call top_field,$(entry),1)))
COVERAGE_TESTS := $(COVERAGE_UNITS) $(COVERAGE_CASES) $(COVERAGE_ANALYZER_CASES) $(COVERAGE_GAIN_CASES) $(COVERAGE_FILTER_CASES)

# A test that make test runs on Verilator gives its data from that run. A directed
# case that make test runs on the team simulator alone runs here once on Verilator.
coverage_shared = $(filter verilator,$($(1)_SIMS))
coverage_folder = $(if $(call coverage_shared,$(1)),$(BUILD)/test/$(1)/verilator/$(2),$(COVERAGE_DIR)/$(1)/$(2))
coverage_target = $(if $(call coverage_shared,$(1)),$(BUILD)/test/$(1)/verilator/$(2)/coverage.dat,coverage-run-$(1)-$(2))
COVERAGE_RUNS := $(foreach name,$(COVERAGE_TESTS),$(foreach seed,$($(name)_SEEDS),$(name)/$(seed)))
COVERAGE_FOLDERS := $(foreach run,$(COVERAGE_RUNS),$(call coverage_folder,$(patsubst %/,%,$(dir $(run))),$(notdir $(run))))

# Run one seed of a directed case on Verilator alone
# $(1) test, $(2) seed
define coverage_run
coverage-run-$(1)-$(2): $(call verilator_binary,$(1)) $($(1)_PRE)
	@dir=$(COVERAGE_DIR)/$(1)/$(2); rm -rf $$$$dir; mkdir -p $$$$dir; status=0; \
	echo "run: $(1)/$(2) verilator coverage"; \
	$(call verilator_binary,$(1)) +verilator+rand+reset+2 +verilator+seed+$(2) \
	  +verilator+error+limit+$(ERROR_LIMIT) +verilator+coverage+file+$$$$dir/coverage.dat \
	  +seed=$(2) $($(1)_ARGS) +progress=0 > $$$$dir/run.log 2>&1 || status=$$$$?; \
	$$(call judge,$$$$dir,$(1)/$(2) verilator coverage)

.PHONY: coverage-run-$(1)-$(2)
endef

# Take the data of a make test run, and run it again only when its binary or case is newer
# $(1) test, $(2) seed
define coverage_reuse
$(BUILD)/test/$(1)/verilator/$(2)/coverage.dat: $(call verilator_binary,$(1)) $($(1)_PRE)
	@$(MAKE) --no-print-directory run-$(1)-verilator-$(2)
endef

$(foreach name,$(COVERAGE_TESTS),$(foreach seed,$($(name)_SEEDS),$(eval $(call $(if $(call coverage_shared,$(name)),coverage_reuse,coverage_run),$(name),$(seed)))))

# Check one companion block alone when T selects only its tests
COVERAGE_SCOPE := $(if $(filter-out analyzer_%,$(COVERAGE_RUNS)),$(if $(filter-out gain_%,$(COVERAGE_RUNS)),$(if $(filter-out filter_%,$(COVERAGE_RUNS)),,--only filter --chapter "Cross-talk and veto filter"),--only gain --chapter "Gain-stabilization engine"),--only analyzer --chapter "Multiplicity analyzer")

# Merge, report per file and in total, and check the floor and the cover points
coverage: $(foreach run,$(COVERAGE_RUNS),$(call coverage_target,$(patsubst %/,%,$(dir $(run))),$(notdir $(run))))
	@data=""; for folder in $(COVERAGE_FOLDERS); do \
	  if [ -f $$folder/coverage.dat ]; then data="$$data $$folder/coverage.dat"; \
	  else echo "FAIL coverage: no data in $$folder"; exit 1; fi; \
	done; \
	[ -n "$$data" ] || { echo "FAIL coverage: no coverage data"; exit 1; }; \
	mkdir -p $(COVERAGE_DIR); verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$data
	@verilator_coverage --write-info $(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/merged.dat
	@python3 $(COVERAGE_REPORT) --data $(COVERAGE_DIR)/merged.dat --exclusions $(COVERAGE_EXCLUSIONS) \
	  --plan doc/verification.rst --minimum $(COVERAGE_MIN) --uncovered $(COVERAGE_DIR)/uncovered.txt \
	  --part analyzer=rtl/slk_analyzer_ --part gain=rtl/slk_gain_ --part filter=rtl/slk_filter_ $(COVERAGE_SCOPE) \
	  $(addprefix --result ,$(addsuffix /result,$(COVERAGE_FOLDERS)))

.PHONY: coverage
