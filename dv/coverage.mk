# COVERAGE
# Every top-level test runs again on a Verilator build of its configuration with line, branch and
# user coverage on. The report merges the counts of all runs and holds them against the target.
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_TARGET := 90
COVERAGE_BIND := dv/top/pmd_cover.sv
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_POINTS := dv/cover_points.txt
COVERAGE_WALL_LIMIT ?= 1800

# Unique initial values let a run start from random flop state on request, as the simulator's
# random-state option does. UNOPTFLAT is waived because the rotator levels and the register
# write merge are vectors whose bits feed later bits of the same vector, which is no loop.
COVERAGE_VERILATOR_OPTIONS := --cc --exe --vpi --public-flat-rw --prefix Vtop -o Vtop \
  --timescale $(SIM_TIMESCALE) --assert --coverage-line --coverage-user \
  --x-initial unique -Wno-UNOPTFLAT -Irtl
# The models build with -O1 in place of Verilator's -Os, which takes a quarter longer to compile
# and gives no faster run.
COVERAGE_OPT := -O1
COCOTB_LIB_DIR = $(shell $(COCOTB_CONFIG) --lib-dir)
COCOTB_VERILATOR_MAIN = $(shell $(COCOTB_CONFIG) --share)/lib/verilator/verilator.cpp

COVERAGE_RUN_NAMES :=
COVERAGE_BUILDS :=

# MODELS
# One Verilator model for each build that a top-level test uses, with the cover points bound in.
define coverage_model
COVERAGE_BUILDS += $(1)
$(COVERAGE_DIR)/model/$(1)/Vtop: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f) $(COVERAGE_BIND)
	@rm -rf $(COVERAGE_DIR)/model/$(1) && mkdir -p $(COVERAGE_DIR)/model/$(1)
	@echo "  VLT   $(1)"
	@$(VERILATOR) $(COVERAGE_VERILATOR_OPTIONS) -Mdir $(COVERAGE_DIR)/model/$(1) --top-module pmd_top \
	  -LDFLAGS "-Wl,-rpath,$$(COCOTB_LIB_DIR) -L$$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  $(call build_sources,$(1)) $(COVERAGE_BIND) $$(COCOTB_VERILATOR_MAIN) \
	  > $(COVERAGE_DIR)/model/$(1).log 2>&1 \
	  || { tail -n 40 $(COVERAGE_DIR)/model/$(1).log; exit 1; }
	@$(MAKE) --no-print-directory -s -C $(COVERAGE_DIR)/model/$(1) -f Vtop.mk OPT_FAST=$(COVERAGE_OPT) \
	  >> $(COVERAGE_DIR)/model/$(1).log 2>&1 \
	  || { tail -n 40 $(COVERAGE_DIR)/model/$(1).log; exit 1; }
endef
$(foreach build,$(BUILDS),$(eval $(call coverage_model,$(build))))

# RUNS
# A run mirrors one top-level test: name, build, python module, test filter, simulator options.
# Like the test runs, the recipe never fails, and the report judges the results files.
define coverage_run
COVERAGE_RUN_NAMES += $(1)
.PHONY: coverage-run-$(1)
coverage-run-$(1): RUN_NAME := $(1)
coverage-run-$(1): RUN_DIR := $(COVERAGE_DIR)/runs/$(1)
coverage-run-$(1): RUN_MODEL := $(COVERAGE_DIR)/model/$(2)/Vtop
coverage-run-$(1): RUN_MODULE := $(3)
coverage-run-$(1): RUN_FILTER := $(4)
coverage-run-$(1): RUN_OPTIONS := $(5)
coverage-run-$(1): $(COVERAGE_DIR)/model/$(2)/Vtop
	@rm -rf $$(RUN_DIR) && mkdir -p $$(RUN_DIR)
	@echo "  COV   $$(RUN_NAME)"
	@cd $$(RUN_DIR) && \
	 COCOTB_TEST_MODULES=$$(RUN_MODULE) \
	 COCOTB_TOPLEVEL=pmd_top \
	 COCOTB_TEST_FILTER='$$(RUN_FILTER)' \
	 COCOTB_RANDOM_SEED=1 \
	 COCOTB_RESULTS_FILE=$(CURDIR)/$$(RUN_DIR)/results.xml \
	 COCOTB_ANSI_OUTPUT=0 \
	 PYGPI_PYTHON_BIN=$$(PYTHON_BIN) \
	 GPI_USERS="$$(COCOTB_GPI_USERS)" \
	 PYTHONPATH=$(DV_PYTHONPATH) \
	 PMD_RUN_DIR=$(CURDIR)/$$(RUN_DIR) \
	 timeout --kill-after=30 $(COVERAGE_WALL_LIMIT) \
	 $(CURDIR)/$$(RUN_MODEL) --coverage-per-instance +verilator+coverage+file+coverage.dat \
	   $$(RUN_OPTIONS) \
	 > sim.log 2>&1; \
	 echo $$$$? > exit_status
endef

# The top-level test list is read again with its hooks pointed at coverage runs, so every test
# added there runs here too. Random start state maps to Verilator's seeded random reset values.
# Any other simulator option has no Verilator counterpart here and stops the build.
coverage_saved_top_test := $(value top_test)
coverage_saved_random_state := $(value sim_random_state)
top_test = $(if $(strip $(5:+verilator+%=)),$(error coverage: no Verilator form of "$(5)" in $(1)))$(call coverage_run,$(1),$(2),$(3),\.$(4)$$$$,$(5))
sim_random_state = +verilator+rand+reset+2 +verilator+seed+$(1)
# The macro runs take extra source files and are left out.
include $(filter-out dv/top/tests_macros.mk,$(TOP_TEST_FILES))
$(eval top_test = $(value coverage_saved_top_test))
$(eval sim_random_state = $(value coverage_saved_random_state))

# LIST
# By default the short list is measured: the CI list less the runs of dv/coverage_skip.txt, whose
# lines, branches and cover points the other runs hit too. COVERAGE_LIST=ci measures the whole CI
# list, and COVERAGE_LIST=full the CI and full lists together.
COVERAGE_SKIP_FILE := dv/coverage_skip.txt
COVERAGE_SKIP := $(shell sed -e 's/\#.*//' $(COVERAGE_SKIP_FILE))
COVERAGE_CI_RUNS := $(filter-out $(FULL_RUNS),$(COVERAGE_RUN_NAMES))
$(if $(filter-out $(COVERAGE_CI_RUNS),$(COVERAGE_SKIP)),\
  $(error $(COVERAGE_SKIP_FILE) names runs outside the CI list: $(filter-out $(COVERAGE_CI_RUNS),$(COVERAGE_SKIP))))
COVERAGE_LIST ?= short
ifeq ($(COVERAGE_LIST),full)
COVERAGE_RUNS := $(COVERAGE_RUN_NAMES)
COVERAGE_TITLE := coverage of the CI and full lists
else ifeq ($(COVERAGE_LIST),ci)
COVERAGE_RUNS := $(COVERAGE_CI_RUNS)
COVERAGE_TITLE := coverage of the CI list
else ifeq ($(COVERAGE_LIST),short)
COVERAGE_RUNS := $(filter-out $(COVERAGE_SKIP),$(COVERAGE_CI_RUNS))
COVERAGE_TITLE := coverage of the short list
else
$(error COVERAGE_LIST is short, ci or full, not "$(COVERAGE_LIST)")
endif
COVERAGE_ORDER := $(call costly_first,3)

# REPORT
.PHONY: coverage
coverage: $(call by_cost,$(addprefix coverage-run-,$(COVERAGE_RUNS)),coverage-run-,$(COVERAGE_ORDER))
	@$(PYTHON) dv/top/results.py --known dv/known_issues.txt --summary $(COVERAGE_DIR)/tests.txt \
	  $(foreach run,$(COVERAGE_RUNS),cocotb:$(run):$(COVERAGE_DIR)/runs/$(run)) \
	  > /dev/null; echo $$? > $(COVERAGE_DIR)/tests_status
	@$(PYTHON) scripts/coverage_report.py --tool $(VERILATOR_COVERAGE) --target $(COVERAGE_TARGET) \
	  --title "$(COVERAGE_TITLE), $(words $(COVERAGE_RUNS)) runs" \
	  --sources rtl --exclusions $(COVERAGE_EXCLUSIONS) --cover-points $(COVERAGE_POINTS) \
	  --tests $(COVERAGE_DIR)/tests.txt --tests-status $(COVERAGE_DIR)/tests_status \
	  --output $(COVERAGE_DIR)/report \
	  $(foreach run,$(COVERAGE_RUNS),$(COVERAGE_DIR)/runs/$(run))

# The runs of the CI list that the others make redundant, from the folders of a finished
# make coverage COVERAGE_LIST=ci.
.PHONY: coverage-select
coverage-select:
	@$(PYTHON) scripts/coverage_report.py --select $(COVERAGE_SKIP_FILE) --costs $(RUN_COSTS) \
	  $(foreach run,$(COVERAGE_CI_RUNS),$(COVERAGE_DIR)/runs/$(run))
