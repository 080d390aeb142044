PYTHON ?= python3
BUILD ?= build

.DEFAULT_GOAL := all
.PHONY: all lint test elab formal model synth logcheck clean

all: lint test elab

include tools/flow.mk

# BUILDS
# The default build uses the shipped file list, each swept build a list of its own.
SWEPT_BUILDS := bins2 bins6 lanes4 lanes16
BUILDS := default $(SWEPT_BUILDS)
build_sources = $(if $(filter default,$(1)),-f rtl/pmd.f,-f rtl/build_$(1).f)

# LINT
LINT_WAIVERS := dv/lint/waivers.vlt
SLANG_OPTIONS := $(shell sed -e 's/\#.*//' dv/lint/slang_waivers.txt 2>/dev/null)

.PHONY: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@echo "  LINT  verilator $*"
	@verilator --lint-only -Wall -Irtl $(LINT_WAIVERS) $(call build_sources,$*) --top-module pmd_top

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	@echo "  LINT  slang $*"
	@slang --quiet --lint-only $(SLANG_OPTIONS) $(call build_sources,$*) --top pmd_top

# SYNTHESIS LINT
.PHONY: $(addprefix elab-,$(BUILDS))
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call synth_lint_recipe,$(BUILD)/elab/$*.log,$(call build_sources,$*))

# TESTS
# A run is one simulation with its own results file. Every run goes into RUNS as KIND:NAME:FOLDER.
RUNS :=
RUN_TARGETS :=
TEST_DIR := $(BUILD)/test
DV_PYTHONPATH := $(CURDIR)/dv/top:$(CURDIR)/dv/model:$(CURDIR)/dv/cal

# $(1) name, $(2) toplevel, $(3) sources, $(4) python module, $(5) python path, $(6) test filter,
# $(7) seed, $(8) simulator options
define cocotb_run
RUNS += cocotb:$(1):$(TEST_DIR)/$(1)
RUN_TARGETS += run-$(1)
.PHONY: run-$(1)
run-$(1): RUN_NAME := $(1)
run-$(1): RUN_DIR := $(TEST_DIR)/$(1)
run-$(1): RUN_TOP := $(2)
run-$(1): RUN_SOURCES := $(3)
run-$(1): RUN_MODULE := $(4)
run-$(1): RUN_PYTHONPATH := $(5)
run-$(1): RUN_FILTER := $(6)
run-$(1): RUN_SEED := $(7)
run-$(1): RUN_OPTIONS := $(8)
run-$(1):
	$$(sim_cocotb_recipe)
endef

# Unit test of a cocotb testbench in dv/unit/DIR: name, folder, toplevel, file list, python module,
# simulator options (defines and parameters).
cocotb_unit = $(call cocotb_run,$(1),$(3),-f $(4),$(5),$(CURDIR)/$(2):$(DV_PYTHONPATH),,1,$(6))

# Unit test of a self-checking SystemVerilog testbench: name, toplevel, file list, seed, options.
define sv_unit
RUNS += sv:$(1):$(TEST_DIR)/$(1)
RUN_TARGETS += run-$(1)
.PHONY: run-$(1)
run-$(1): RUN_NAME := $(1)
run-$(1): RUN_DIR := $(TEST_DIR)/$(1)
run-$(1): RUN_TOP := $(2)
run-$(1): RUN_SOURCES := -f $(3)
run-$(1): RUN_SEED := $(4)
run-$(1): RUN_OPTIONS := $(5)
run-$(1):
	$$(sim_sv_recipe)
endef

# Top-level test: name, build, python module in dv/top, test function, simulator options.
top_test = $(call cocotb_run,$(1),pmd_top,$(call build_sources,$(2)),$(3),$(DV_PYTHONPATH),\.$(4)$$$$,1,$(5))

# RUN LISTS
# make test runs the CI list, make regression the CI list and the full list. A run is in the CI
# list unless its name is in FULL_RUNS, which top_test_full adds to, and any other run can join
# with FULL_RUNS += NAME.
FULL_RUNS :=
define top_test_full
$(call top_test,$(1),$(2),$(3),$(4),$(5))
FULL_RUNS += $(1)
endef

# ORDER
# Runs start in order of their measured cost, longest first, so that make -j does not end on a
# long run started late. The costs are seconds of one run in dv/run_costs.txt, written by
# scripts/run_costs.py from the folders of a finished run. A run missing from the table starts
# ahead of the others, because its cost is unknown.
RUN_COSTS := dv/run_costs.txt
costly_first = $(shell sort -k$(1),$(1)nr -k2,2nr $(RUN_COSTS) | awk '!/^\#/ { print $$1 }')
TEST_ORDER := $(call costly_first,2)
by_cost = $(filter-out $(addprefix $(2),$(3)),$(1)) $(foreach run,$(3),$(filter $(2)$(run),$(1)))

.PHONY: run-costs
run-costs:
	@$(PYTHON) scripts/run_costs.py --table $(RUN_COSTS) --build $(BUILD)

# UNIT TESTS
# One line a unit test: name, folder, toplevel, file list, python module, simulator options.
$(eval $(call cocotb_unit,unit.ingress,dv/unit/ingress,tb_ingress,dv/unit/ingress/files_ingress.f,test_ingress,))
$(eval $(call cocotb_unit,unit.rate_corr,dv/unit/ingress,tb_rate_corr,dv/unit/ingress/files_rate_corr.f,test_rate_corr,))
$(eval $(call cocotb_unit,unit.log_unit,dv/unit/log,tb_log_unit,dv/unit/log/files.f,test_log,))
$(eval $(call cocotb_unit,unit.log_norm,dv/unit/log,tb_log_norm,dv/unit/log/files_log_norm.f,test_log_norm,))
$(eval $(call cocotb_unit,unit.coef_store,dv/unit/coef_store,tb_coef_store,dv/unit/coef_store/files.f,test_coef_store,))
$(eval $(call cocotb_unit,unit.horner_lane,dv/unit/horner_lane,tb_horner_lane,dv/unit/horner_lane/files.f,test_horner_lane,))
$(eval $(call cocotb_unit,unit.cal_loader,dv/unit/cal_loader,tb_cal_loader,dv/unit/cal_loader/files.f,test_cal_loader,))

# Swept builds of the units
$(eval $(call cocotb_unit,unit.coef_store.lanes4,dv/unit/coef_store,tb_coef_store,dv/unit/coef_store/files.f,test_coef_store,+define+PMD_LANES=4))
$(eval $(call cocotb_unit,unit.coef_store.lanes16,dv/unit/coef_store,tb_coef_store,dv/unit/coef_store/files.f,test_coef_store,+define+PMD_LANES=16))
$(eval $(call cocotb_unit,unit.rate_corr.bins2,dv/unit/ingress,tb_rate_corr,dv/unit/ingress/files_rate_corr.f,test_rate_corr,+define+PMD_BINS=2))
$(eval $(call cocotb_unit,unit.rate_corr.bins6,dv/unit/ingress,tb_rate_corr,dv/unit/ingress/files_rate_corr.f,test_rate_corr,+define+PMD_BINS=6))
$(eval $(call cocotb_unit,unit.cal_loader.bins3,dv/unit/cal_loader,tb_cal_loader,dv/unit/cal_loader/files.f,test_cal_loader,+define+PMD_BINS=3 +define+PMD_PIXELS_MAX=1024))
$(eval $(call cocotb_unit,unit.cal_loader.bins6,dv/unit/cal_loader,tb_cal_loader,dv/unit/cal_loader/files.f,test_cal_loader,+define+PMD_BINS=6 +define+PMD_LANES=16 +define+PMD_MAX_DEGREE=4 +define+PMD_PIXELS_MAX=2048))
$(eval $(call cocotb_unit,unit.cal_loader.small,dv/unit/cal_loader,tb_cal_loader,dv/unit/cal_loader/files.f,test_cal_loader,+define+PMD_PIXELS_MAX=256 +define+PMD_GROUPS=8))
$(eval $(call cocotb_unit,unit.log_norm.bins2,dv/unit/log,tb_log_norm,dv/unit/log/files_log_norm.f,test_log_norm,+define+PMD_BINS=2 +define+PMD_PIXELS_MAX=256 +define+PMD_LANES=4))
$(eval $(call cocotb_unit,unit.log_norm.bins6,dv/unit/log,tb_log_norm,dv/unit/log/files_log_norm.f,test_log_norm,+define+PMD_BINS=6))

# Air-drift unit at the default build, BINS 2 and BINS 6
$(eval $(call cocotb_unit,unit.air_drift,dv/unit/air_drift,tb_air_drift,dv/unit/air_drift/files.f,test_air_drift,))
$(eval $(call cocotb_unit,unit.air_drift.bins2,dv/unit/air_drift,tb_air_drift,dv/unit/air_drift/files.f,test_air_drift,+define+PMD_BINS=2 +define+PMD_PIXELS_MAX=256 +define+PMD_LANES=4))
$(eval $(call cocotb_unit,unit.air_drift.bins6,dv/unit/air_drift,tb_air_drift,dv/unit/air_drift/files.f,test_air_drift,+define+PMD_BINS=6))

# Compressor unit at the default build, MATERIALS 1 and MATERIALS 8
$(eval $(call cocotb_unit,unit.compress,dv/unit/compress,tb_compress,dv/unit/compress/files.f,test_compress,))
$(eval $(call cocotb_unit,unit.compress.m1,dv/unit/compress,tb_compress,dv/unit/compress/files.f,test_compress,+define+PMD_MATERIALS=1))
$(eval $(call cocotb_unit,unit.compress.m8,dv/unit/compress,tb_compress,dv/unit/compress/files.f,test_compress,+define+PMD_MATERIALS=8))

# Self-checking testbenches: name, toplevel, file list, seed, options.
$(eval $(call sv_unit,unit.ram_wrappers,tb_ram_wrappers,dv/unit/ingress/files_ram_wrappers.f,1,))
$(eval $(call sv_unit,unit.ram_wrappers.macros,tb_ram_wrappers,dv/unit/ingress/files_ram_wrappers.f,1,+define+PMD_MACROS))
$(eval $(call sv_unit,unit.ram_wrappers.read_x,tb_ram_wrappers,dv/unit/ingress/files_ram_wrappers.f,1,+define+PMD_MACROS +define+PMD_MACRO_READ_X))
$(foreach lanes,4 8 16,$(eval $(call sv_unit,unit.rotator.lanes$(lanes),tb_rotator_check,formal/rotator/files.f,1,+define+PMD_LANES=$(lanes))))

# Neighbour and binning units in series: default, a small ROW_MAX, BINS 2, and the reset tests from
# random state
$(eval $(call cocotb_unit,unit.neighbour,dv/unit/neighbour,tb_neighbour,dv/unit/neighbour/files.f,test_neighbour_unit,))
$(eval $(call cocotb_unit,unit.neighbour.row8,dv/unit/neighbour,tb_neighbour,dv/unit/neighbour/files.f,test_neighbour_unit,+define+PMD_ROW_MAX=8))
$(eval $(call cocotb_unit,unit.neighbour.bins2,dv/unit/neighbour,tb_neighbour,dv/unit/neighbour/files.f,test_neighbour_unit,+define+PMD_BINS=2 +define+PMD_LANES=4))
$(eval $(call cocotb_run,unit.neighbour.random_start,tb_neighbour,-f dv/unit/neighbour/files.f,test_neighbour_unit,$(CURDIR)/dv/unit/neighbour:$(DV_PYTHONPATH),reset_mid_traffic|binning_reset,1,$(call sim_random_state,7,pmd_neighbour) $(call sim_random_state,7,pmd_binning)))

# Block formation of binning: default, ROW_MAX 4, BINS 6, and macro models that read unknown data
# outside the cycle after a read
$(eval $(call sv_unit,unit.binning,tb_binning,dv/unit/binning/files.f,1,))
$(eval $(call sv_unit,unit.binning.row4,tb_binning,dv/unit/binning/files.f,2,+define+PMD_ROW_MAX=4 +define+PMD_PIXELS_MAX=256))
$(eval $(call sv_unit,unit.binning.bins6,tb_binning,dv/unit/binning/files.f,3,+define+PMD_BINS=6 +define+PMD_ROW_MAX=128))
$(eval $(call sv_unit,macros.unit.binning,tb_binning,dv/unit/binning/files.f,4,+define+PMD_MACROS +define+PMD_MACRO_READ_X $(sort $(wildcard rtl/macros/*.sv))))

# TOP-LEVEL TESTS
TOP_TEST_FILES := dv/top/tests.mk $(sort $(wildcard dv/top/tests_*.mk))
include $(TOP_TEST_FILES)

# A small build whose images start on 4 KB pages with fewer than 16 beats, where the loader once
# issued full 16-beat bursts. Its defines have no coverage form, so it stays out of dv/top/tests.mk.
$(eval $(call top_test,small.images,default,test_sweep,test_small_images,+define+PMD_PIXELS_MAX=256 +define+PMD_GROUPS=8))
include dv/mutants.mk
include dv/coverage.mk

# MODEL TESTS
# pytest cases of the reference model and the calibration generator
PYTEST_DIRS := $(wildcard dv/model dv/cal)
RUNS += pytest:pytest:$(TEST_DIR)/pytest
RUN_TARGETS += run-pytest
.PHONY: run-pytest
run-pytest:
	@rm -rf $(TEST_DIR)/pytest && mkdir -p $(TEST_DIR)/pytest
	@echo "  TEST  pytest $(PYTEST_DIRS)"
	@PYTHONPATH=$(DV_PYTHONPATH) $(PYTHON) -m pytest -q -p no:cacheprovider \
	  --junitxml=$(TEST_DIR)/pytest/results.xml $(PYTEST_DIRS) > $(TEST_DIR)/pytest/pytest.log 2>&1; \
	  echo $$? > $(TEST_DIR)/pytest/exit_status

run_name = $(word 2,$(subst :, ,$(1)))
CI_RUNS := $(foreach run,$(RUNS),$(if $(filter $(FULL_RUNS),$(call run_name,$(run))),,$(run)))
CI_RUN_TARGETS := $(filter-out $(addprefix run-,$(FULL_RUNS)),$(RUN_TARGETS))

.PHONY: regression
test: $(call by_cost,$(CI_RUN_TARGETS),run-,$(TEST_ORDER))
	@echo "  LIST  CI list, $(words $(CI_RUNS)) runs"
	@$(PYTHON) dv/top/results.py --known dv/known_issues.txt --summary $(TEST_DIR)/summary.txt $(CI_RUNS)

regression: $(call by_cost,$(RUN_TARGETS),run-,$(TEST_ORDER))
	@echo "  LIST  CI and full lists, $(words $(RUNS)) runs"
	@$(PYTHON) dv/top/results.py --known dv/known_issues.txt --summary $(TEST_DIR)/regression.txt $(RUNS)

# CI
# The CI targets run side by side, so that the tail of one fills the cores of the others. Each
# records its own result and time in $(BUILD)/ci, and ci fails if any failed. One recipe starts
# them all, because a make that runs each as a prerequisite holds a job slot for every target it
# has started, and on two cores make test would then run one simulation at a time. The mutants
# keep half the cores, because each of their jobs is a make of its own.
CI_TARGETS := coverage test formal mutants lint elab multipliers
CI_DIR := $(BUILD)/ci
.PHONY: ci $(addprefix ci-,$(CI_TARGETS))
ci:
	@mkdir -p $(CI_DIR) && rm -f $(addprefix $(CI_DIR)/,$(addsuffix .status,$(CI_TARGETS)))
	@for target in $(CI_TARGETS); do $(MAKE) --no-print-directory ci-$$target & done; wait
	@for target in $(CI_TARGETS); do \
	  echo "make $$target: $$(cat $(CI_DIR)/$$target.status 2>/dev/null || echo 'FAILED, no result')"; \
	done
	@! grep -L "^passed" $(addprefix $(CI_DIR)/,$(addsuffix .status,$(CI_TARGETS))) 2>&1 | grep -q .

$(addprefix ci-,$(CI_TARGETS)): ci-%:
	@mkdir -p $(CI_DIR) && rm -f $(CI_DIR)/$*.status
	@start=$$(date +%s); \
	 if $(MAKE) --no-print-directory $* $(if $(filter mutants,$*),MUTANTS_JOBS=$$(( ($$(nproc) + 1) / 2 ))); \
	 then result=passed; else result=FAILED; fi; \
	 echo "$$result in $$(( $$(date +%s) - start )) s" > $(CI_DIR)/$*.status

# FORMAL
# Each task of a proof file is a job of its own, so that make spreads the tasks of one file over
# the cores, and the jobs start longest first as the runs do. Each job has a work folder of its
# own, status database included, because tasks that share a folder prefix race on that database.
# Proofs under formal/*/long/ take longer than CI allows and run only by name or with formal-long.
FORMAL_FILES := $(wildcard formal/*.sby formal/*/*.sby)
FORMAL_LONG_FILES := $(wildcard formal/*/long/*.sby)
formal_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/{/^\[/d;s/[ \t:].*//;/^$$/d;p}' $(1))
formal_jobs = $(foreach file,$(1),$(or $(addprefix $(basename $(notdir $(file))).,\
  $(call formal_tasks,$(file))),$(basename $(notdir $(file)))))
FORMAL_JOBS := $(call formal_jobs,$(FORMAL_FILES))
FORMAL_LONG_JOBS := $(call formal_jobs,$(FORMAL_LONG_FILES))
formal_name = $(firstword $(subst ., ,$(1)))
formal_task = $(word 2,$(subst ., ,$(1)))
formal_file = $(filter %/$(call formal_name,$(1)).sby,$(FORMAL_FILES) $(FORMAL_LONG_FILES))
.PHONY: formal-long $(addprefix formal-,$(FORMAL_JOBS) $(FORMAL_LONG_JOBS))
FORMAL_ORDER := $(patsubst formal.%,%,$(filter formal.%,$(TEST_ORDER)))
formal: $(call by_cost,$(addprefix formal-,$(FORMAL_JOBS)),formal-,$(FORMAL_ORDER))
	@test -n "$(FORMAL_JOBS)" || { echo "no proof under formal/"; exit 1; }

formal-long: $(addprefix formal-,$(FORMAL_LONG_JOBS))

$(addprefix formal-,$(FORMAL_JOBS) $(FORMAL_LONG_JOBS)): formal-%:
	@mkdir -p $(BUILD)/formal
	@echo "  PROVE $*"
	@sby -f -d $(BUILD)/formal/$* $(call formal_file,$*) \
	  $(call formal_task,$*) > $(BUILD)/formal/$*.log 2>&1 \
	  || { tail -n 20 $(BUILD)/formal/$*.log; echo "proof failed: $*"; exit 1; }

# PROTOCOL MODEL (outside CI)
model:
	@test -x model/run.sh || { echo "model/run.sh is missing"; exit 1; }
	model/run.sh $(BUILD)/model

# EXHAUSTIVE LOG CHECK OF THE REFERENCE MODEL
logcheck:
	PYTHONPATH=$(DV_PYTHONPATH) $(PYTHON) -m pmd_model.logcheck

# SYNTHESIS (outside CI)
SYNTH_CONSTRAINTS ?= syn/pmd_top.sdc
PNR_CONFIG ?= syn/config.mk
synth:
	@test -f $(SYNTH_CONSTRAINTS) || { echo "$(SYNTH_CONSTRAINTS) is missing"; exit 1; }
	$(call synth_recipe,$(BUILD)/synth,-f rtl/pmd.f,$(SYNTH_CONSTRAINTS),)

clean:
	rm -rf $(BUILD)/test $(BUILD)/elab $(BUILD)/formal $(BUILD)/synth $(BUILD)/coverage
	rm -rf $(BUILD)/pnr $(BUILD)/eqcheck/pnr
