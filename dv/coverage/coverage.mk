# Line, branch and cover point coverage

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_MIN := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_REPORT := dv/coverage/coverage_report.py
# The coverage counters keep the integrator's bank write block whole, so the
# simulator reports a loop through the gate sums' read issue that the plain
# build splits apart. The loop settles in one more evaluation pass, so it is
# waived here only.
COVERAGE_VERILATOR := $(VERILATOR_SIM) --coverage-line --coverage-user -Wno-UNOPTFLAT

# Unit tests on Verilator and every directed case of both top levels
COVERAGE_UNITS := $(foreach name,$(filter-out $(TOP_TESTS) $(ANALYZER_TESTS),$(filter $(T),$(TESTS))),$(if $(filter verilator,$($(name)_SIMS)),$(name)))
COVERAGE_CASES := $(foreach entry,$(TOP_DIRECTED),$(if $(filter $(T),top_$(call top_field,$(entry),1)),$(call top_field,$(entry),1)))
COVERAGE_ANALYZER_CASES := $(foreach entry,$(ANALYZER_DIRECTED),$(if $(filter $(T),analyzer_$(call top_field,$(entry),1)),$(call top_field,$(entry),1)))
coverage_limit = $(call top_field,$(filter $(1):%,$(TOP_DIRECTED)),4)
coverage_analyzer_limit = $(call top_field,$(filter $(1):%,$(ANALYZER_DIRECTED)),4)

# The directed cases of each top level share one build of its testbench
COVERAGE_TOP_TEST := $(firstword $(addprefix top_,$(COVERAGE_CASES)))
COVERAGE_ANALYZER_TEST := $(firstword $(addprefix analyzer_,$(COVERAGE_ANALYZER_CASES)))

COVERAGE_RUNS := $(foreach name,$(COVERAGE_UNITS),$(foreach seed,$($(name)_SEEDS),$(name)/$(seed))) \
	$(foreach case,$(COVERAGE_CASES),$(foreach seed,$(top_$(case)_SEEDS),top_$(case)/$(seed))) \
	$(foreach case,$(COVERAGE_ANALYZER_CASES),$(foreach seed,$(analyzer_$(case)_SEEDS),analyzer_$(case)/$(seed)))

# Build one testbench with coverage
# $(1) test whose sources are used, $(2) folder
define coverage_build
$(COVERAGE_DIR)/$(2)/obj/sim: $(call verilator_deps,$(1))
	@echo "build: $(2) verilator coverage"
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@$(COVERAGE_VERILATOR) --top-module $($(1)_TOP) -Mdir $$(@D) -o sim \
	  $(addprefix -D,$(call test_defines,$(1))) -f $(MODEL_LIST) $(call file_args,$($(1)_FILES)) \
	  $(call check_sources,$(1)) > $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }
endef

# Run one seed of a test with coverage
# $(1) run folder, $(2) binary, $(3) prerequisites, $(4) seed, $(5) arguments
define coverage_run
coverage-run-$(subst /,-,$(1)): $(2) $(3)
	@dir=$(COVERAGE_DIR)/$(1); rm -rf $$$$dir; mkdir -p $$$$dir; status=0; \
	echo "run: $(1) verilator coverage"; \
	$(2) +verilator+rand+reset+2 +verilator+seed+$(4) +verilator+coverage+file+$$$$dir/coverage.dat \
	  +seed=$(4) $(5) > $$$$dir/run.log 2>&1 || status=$$$$?; \
	$$(call judge,$$$$dir,$(1) verilator coverage)

.PHONY: coverage-run-$(subst /,-,$(1))
endef

$(foreach name,$(COVERAGE_UNITS),$(eval $(call coverage_build,$(name),$(name))))
$(if $(COVERAGE_TOP_TEST),$(eval $(call coverage_build,$(COVERAGE_TOP_TEST),top)))
$(if $(COVERAGE_ANALYZER_TEST),$(eval $(call coverage_build,$(COVERAGE_ANALYZER_TEST),analyzer)))

$(foreach name,$(COVERAGE_UNITS),$(foreach seed,$($(name)_SEEDS),$(eval $(call coverage_run,$(name)/$(seed),$(COVERAGE_DIR)/$(name)/obj/sim,$($(name)_PRE),$(seed),$($(name)_ARGS)))))
$(foreach case,$(COVERAGE_CASES),$(foreach seed,$(top_$(case)_SEEDS),$(eval $(call coverage_run,top_$(case)/$(seed),$(COVERAGE_DIR)/top/obj/sim,$(top_$(case)_PRE),$(seed),+case=$(TOP_CASES)/$(case) +out=$$$$dir +max_clocks=$(call coverage_limit,$(case)) +progress=0))))
$(foreach case,$(COVERAGE_ANALYZER_CASES),$(foreach seed,$(analyzer_$(case)_SEEDS),$(eval $(call coverage_run,analyzer_$(case)/$(seed),$(COVERAGE_DIR)/analyzer/obj/sim,$(analyzer_$(case)_PRE),$(seed),+case=$(ANALYZER_CASES)/$(case) +out=$$$$dir +max_clocks=$(call coverage_analyzer_limit,$(case)) +progress=0))))

# Check the analyzer alone when T selects only its tests (T='analyzer_%')
COVERAGE_SCOPE := $(if $(filter-out analyzer_%,$(COVERAGE_RUNS)),,--only analyzer --chapter "Multiplicity analyzer")

# Merge, report per file and in total, and check the floor and the cover points
coverage: $(addprefix coverage-run-,$(subst /,-,$(COVERAGE_RUNS)))
	@data=""; for run in $(COVERAGE_RUNS); do \
	  if [ -f $(COVERAGE_DIR)/$$run/coverage.dat ]; then data="$$data $(COVERAGE_DIR)/$$run/coverage.dat"; fi; \
	done; \
	[ -n "$$data" ] || { echo "FAIL coverage: no coverage data"; exit 1; }; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$data
	@verilator_coverage --write-info $(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/merged.dat
	@python3 $(COVERAGE_REPORT) --data $(COVERAGE_DIR)/merged.dat --exclusions $(COVERAGE_EXCLUSIONS) \
	  --plan doc/verification.rst --minimum $(COVERAGE_MIN) --uncovered $(COVERAGE_DIR)/uncovered.txt \
	  --part analyzer=rtl/slk_analyzer_ $(COVERAGE_SCOPE) \
	  $(addprefix --result ,$(addsuffix /result,$(addprefix $(COVERAGE_DIR)/,$(COVERAGE_RUNS))))

.PHONY: coverage
