# SIMULATOR
SIM ?= poppy
SIM_TIMESCALE ?= 1ns/1ps
SIM_WALL_LIMIT ?= 1800

# The unit testbenches include the payload types of rtl, which their file lists do not name.
SIM_INCLUDES = +incdir+rtl

COCOTB_CONFIG = $(PYTHON) -m cocotb_tools.config
COCOTB_VPI = $(shell $(COCOTB_CONFIG) --lib-name-path vpi icarus)
COCOTB_GPI_USERS = $(shell $(COCOTB_CONFIG) --libpython);$(shell $(COCOTB_CONFIG) --pygpi-entry-point)
PYTHON_BIN = $(shell $(PYTHON) -c 'import sys; print(sys.executable)')

# random start state of every flop in the named module, seeded
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# A cocotb run. Every run leaves RUN_DIR/exit_status and RUN_DIR/results.xml, and the recipe itself
# never fails, so that one failed run does not stop the others under make -j.
define sim_cocotb_recipe
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR)
	@echo "  SIM   $(RUN_NAME)"
	@COCOTB_TEST_MODULES=$(RUN_MODULE) \
	 COCOTB_TOPLEVEL=$(RUN_TOP) \
	 COCOTB_TEST_FILTER='$(RUN_FILTER)' \
	 COCOTB_RANDOM_SEED=$(RUN_SEED) \
	 COCOTB_RESULTS_FILE=$(CURDIR)/$(RUN_DIR)/results.xml \
	 COCOTB_ANSI_OUTPUT=0 \
	 PYGPI_PYTHON_BIN=$(PYTHON_BIN) \
	 GPI_USERS="$(COCOTB_GPI_USERS)" \
	 PYTHONPATH=$(RUN_PYTHONPATH) \
	 PMD_RUN_DIR=$(CURDIR)/$(RUN_DIR) \
	 timeout --kill-after=30 $(SIM_WALL_LIMIT) \
	 $(SIM) sim $(SIM_INCLUDES) $(RUN_SOURCES) --top $(RUN_TOP) --timescale $(SIM_TIMESCALE) \
	   -vpi $(COCOTB_VPI) $(RUN_OPTIONS) > $(RUN_DIR)/sim.log 2>&1; \
	 echo $$? > $(RUN_DIR)/exit_status
endef

# A self-checking SystemVerilog testbench, judged by its exit status.
define sim_sv_recipe
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR)
	@echo "  SIM   $(RUN_NAME)"
	@timeout --kill-after=30 $(SIM_WALL_LIMIT) \
	 $(SIM) sim $(SIM_INCLUDES) $(RUN_SOURCES) --top $(RUN_TOP) --timescale $(SIM_TIMESCALE) \
	   --seed $(RUN_SEED) $(RUN_OPTIONS) > $(RUN_DIR)/sim.log 2>&1; \
	 echo $$? > $(RUN_DIR)/exit_status
endef

# SYNTHESIS LINT
SYNTH ?= gatesyn
SYNTH_LINT_OPTIONS = --rules chip --no-latches

# $(1) log file, $(2) sources
define synth_lint_recipe
	@mkdir -p $(dir $(1))
	@echo "  ELAB  $(2)"
	@$(SYNTH) lint --top pmd_top $(SYNTH_LINT_OPTIONS) $(2) > $(1) 2>&1 \
	  || { tail -n 40 $(1); echo "synthesis lint failed: $(1)"; exit 1; }
endef

# SYNTHESIS
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_CELL_LIBS = $(wildcard $(SYNTH_PLATFORM)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
SYNTH_MACRO_LIBS = $(wildcard $(SYNTH_PLATFORM)/lib/NLDM/fakeram*.lib $(SYNTH_PLATFORM)/lib/NLDM/fakeregfile*.lib)
SYNTH_THREADS ?= 8

# $(1) output folder, $(2) sources, $(3) constraints, $(4) macro libraries, $(5) modules built apart
define synth_recipe
	@mkdir -p $(1)
	$(SYNTH) tools/synth.tcl $(1) $(3) "$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) $(4)" $(SYNTH_THREADS) \
	  "$(5)" $(2) > $(1)/synth.log 2>&1 || { tail -n 40 $(1)/synth.log; exit 1; }
	@grep -h "^Note: \[FLOW-04[0-4]\]" $(1)/synth.log
endef

# SYNTHESIS BY UNIT
# The default build again, with the units built apart so that each reports its own latest path
# and area. The flat build of make synth gives the figures of the whole block.
SYNTH_UNITS = pmd_ingress pmd_rate_corr pmd_neighbour pmd_binning pmd_log_norm pmd_air_drift pmd_badpix \
  pmd_distrib pmd_coef_store pmd_horner_array pmd_out_pack pmd_compress pmd_cal_loader pmd_view_seq pmd_stats \
  pmd_regs

.PHONY: synth-units
synth-units:
	@test -f $(SYNTH_CONSTRAINTS) || { echo "$(SYNTH_CONSTRAINTS) is missing"; exit 1; }
	$(call synth_recipe,$(BUILD)/synth/units,-f rtl/pmd.f,$(SYNTH_CONSTRAINTS),,$(SYNTH_UNITS))

# MULTIPLIERS
# Yosys counts the multiplier cells of the default build after prep, and the run fails when there
# are more than the specification allows.
MULTIPLIER_LIMIT = 10
MULTIPLIER_SCRIPT = read_slang --ignore-assertions -f rtl/pmd.f --top pmd_top; \
  prep -flatten -top pmd_top; \
  tee -q -o $(BUILD)/synth/multipliers.txt select -count t:$$mul; \
  select -assert-max $(MULTIPLIER_LIMIT) t:$$mul

.PHONY: multipliers
multipliers:
	@mkdir -p $(BUILD)/synth
	@yosys -q -l $(BUILD)/synth/multipliers.log -p '$(MULTIPLIER_SCRIPT)' > /dev/null \
	  || { tail -n 20 $(BUILD)/synth/multipliers.log; echo "multiplier count failed"; exit 1; }
	@echo "  MULT  $$(grep -o "^[0-9]*" $(BUILD)/synth/multipliers.txt) multipliers, limit $(MULTIPLIER_LIMIT)"

# GATE-LEVEL SIMULATION
# The netlist of make synth runs with the platform's cell models, their timing left out, and the
# macro models of rtl/macros, in four states from X.
GATE_DIR = $(BUILD)/gate
GATE_NETLIST = $(BUILD)/synth/pmd_top.v
GATE_CELL_MODELS = $(wildcard $(SYNTH_PLATFORM)/verilog/stdcell/*RVT*.v) \
  $(SYNTH_PLATFORM)/verilog/stdcell/empty.v
GATE_MACRO_MODELS = $(wildcard rtl/macros/*.sv)
GATE_SOURCES = $(GATE_NETLIST) $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS)
GATE_OPTIONS = -nospecify
GATE_WALL_LIMIT ?= 5400

# One top-level test a run, named by its module in dv/top without test_ and its function without
# test_. The second has every mode on, so that blocks and drift updates run at gate level.
GATE_TESTS ?= top:first_load_back_to_back drift:all_modes

# Each test runs in a simulation of its own and is judged as in make test. The netlist runs 50 to
# 200 times slower than the RTL, so its wall-clock limit is longer than that of the test runs.
# $(1) module, $(2) function
define gate_test
GATE_RUNS += cocotb:gate.$(1).$(2):$(GATE_DIR)/$(1).$(2)
GATE_TARGETS += gate-$(1).$(2)
.PHONY: gate-$(1).$(2)
gate-$(1).$(2): RUN_NAME := gate.$(1).$(2)
gate-$(1).$(2): RUN_DIR := $(GATE_DIR)/$(1).$(2)
gate-$(1).$(2): RUN_TOP := pmd_top
gate-$(1).$(2): RUN_SOURCES = $$(GATE_SOURCES)
gate-$(1).$(2): RUN_MODULE := test_$(1)
gate-$(1).$(2): RUN_PYTHONPATH = $$(DV_PYTHONPATH)
gate-$(1).$(2): RUN_FILTER := \.test_$(2)$$$$
gate-$(1).$(2): RUN_SEED := 1
gate-$(1).$(2): RUN_OPTIONS := $(GATE_OPTIONS)
gate-$(1).$(2): SIM_WALL_LIMIT := $(GATE_WALL_LIMIT)
gate-$(1).$(2): synth
	$$(sim_cocotb_recipe)
endef

GATE_RUNS :=
GATE_TARGETS :=
$(foreach test,$(GATE_TESTS),$(eval $(call gate_test,$(firstword $(subst :, ,$(test))),$(lastword $(subst :, ,$(test))))))

.PHONY: gatesim
gatesim: $(GATE_TARGETS)
	@$(PYTHON) dv/top/results.py --known dv/known_issues.txt --summary $(GATE_DIR)/summary.txt $(GATE_RUNS)

# Reset from X: the testbench of dv/gate fails on any unknown control output after the reset.
.PHONY: xreset
xreset: RUN_NAME := gate.xreset
xreset: RUN_DIR := $(GATE_DIR)/xreset
xreset: RUN_TOP := tb_xreset
xreset: RUN_SOURCES = rtl/pmd_pkg.sv $(GATE_SOURCES) dv/gate/tb_xreset.sv
xreset: RUN_SEED := 1
xreset: RUN_OPTIONS := $(GATE_OPTIONS)
xreset: synth
	$(sim_sv_recipe)
	@tail -n 5 $(RUN_DIR)/sim.log
	@$(PYTHON) dv/top/results.py sv:$(RUN_NAME):$(RUN_DIR)

# EQUIVALENCE
# The netlist of make synth against the RTL, with the synthesis stages as hints and the macros
# compared at their pins. The checker refuses inputs in its working folder, so they go one
# folder below it. Only exit status 0 is a proof.
# The reference holds x where a read can pass the end of the bad-pixel map's macro data
# (SV-276), so an x of the reference may take any value (golden_x: dont_care). Registers are
# free and both designs start from four clocks of reset. With the control rule on, the checker
# finds no partner for the second flop of the reset synchronizer and gives no answer (exit 2),
# so the rule is off and glitches on the internal reset are not looked for.
EQCHECK ?= eqcheck
EQCHECK_BUDGET ?= 1800
EQCHECK_GOLDEN_X ?= dont_care
EQCHECK_CONTROLS ?= control_rule: off
EQCHECK_DIR = $(BUILD)/eqcheck/synth
EQCHECK_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

define eqcheck_job
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: 'pmd_top'"; \
	   echo "verilog_design2_top: 'pmd_top'"; \
	   printf "liberty_files: [%s]\n" "$$(printf "'%s', " $(EQCHECK_LIBS) | sed -e 's/, $$//')"; \
	   echo "mode: replace"; \
	   echo "reset: {rst_ni: 0}"; \
	   echo "reset_cycles: 4"; \
	   echo "golden_x: $(EQCHECK_GOLDEN_X)"; \
	   echo "$(EQCHECK_CONTROLS)"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk_i']"; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(EQCHECK_BUDGET)"; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eqcheck.log'"; } > $(1)
endef

.PHONY: equivalence
equivalence: synth
	@rm -rf $(EQCHECK_DIR) && mkdir -p $(EQCHECK_DIR)/in
	@cp $(BUILD)/synth/pmd_top.v $(EQCHECK_DIR)/in/netlist.v
	@cp -r $(BUILD)/synth/stages $(EQCHECK_DIR)/in/stages
	@echo "  REF   pmd_top"
	@$(SYNTH) ref --top pmd_top $(addprefix --lib ,$(EQCHECK_LIBS)) -D PMD_MACROS=1 -f rtl/pmd.f \
	  -o $(EQCHECK_DIR)/in/ref.v --findings $(EQCHECK_DIR)/in/findings.txt > $(EQCHECK_DIR)/ref.log 2>&1 \
	  || { tail -n 20 $(EQCHECK_DIR)/ref.log; exit 1; }
	$(call eqcheck_job,$(EQCHECK_DIR)/job.yaml)
	@echo "  EQ    pmd_top, budget $(EQCHECK_BUDGET) s"
	@cd $(EQCHECK_DIR) && $(EQCHECK) --config job.yaml > run.log 2>&1; status=$$?; \
	  grep -h "Verdict" run.log; echo "eqcheck exit status $$status"; exit $$status

# LAYOUT
# The netlist of make synth through the flow of FLOW_HOME with the router, on PNR_CONFIG and the
# constraints of make synth, up to the final reports at both corners. The routed netlist is then
# checked against the RTL as in make equivalence. scripts/pnr_report.py reads the figures in
# every case, also when the flow stops, and the target fails on a failed sign-off or anything
# but a proof.
PNR ?= laypnr
PNR_CORES ?= 4
PNR_DIR = $(BUILD)/pnr
PNR_RUN = asap7/pmd_top/base
PNR_REPORT = $(PYTHON) scripts/pnr_report.py $(PNR_DIR)/reports/$(PNR_RUN) $(PNR_DIR)/logs/$(PNR_RUN)
PNR_EQCHECK_DIR = $(BUILD)/eqcheck/pnr
PNR_FLOW = make --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_DIR) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(BUILD)/synth/pmd_top.v \
  OPENROAD_EXE=$(shell command -v $(PNR)) NUM_CORES=$(PNR_CORES)

.PHONY: pnr
pnr: synth
	@test -f $(PNR_CONFIG) || { echo "$(PNR_CONFIG) is missing"; exit 1; }
	@command -v $(PNR) > /dev/null || { echo "$(PNR) is missing"; exit 1; }
	@rm -rf $(PNR_DIR) $(PNR_EQCHECK_DIR) && mkdir -p $(PNR_DIR) $(PNR_EQCHECK_DIR)/in
	@echo "  PNR   pmd_top, $(PNR_CORES) cores"
	@MAKEFLAGS= $(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 \
	  || { grep -h -A3 "ERROR\|Error\|DRT-99[18][04]" $(PNR_DIR)/flow.log | tail -n 20; \
	       echo "the flow stopped: $(PNR_DIR)/flow.log"; $(PNR_REPORT); exit 1; }
	@tac $(PNR_DIR)/flow.log | sed '/^Log .*Elapsed/q' | tac
	@cp $(PNR_DIR)/results/$(PNR_RUN)/6_final.v $(PNR_EQCHECK_DIR)/in/netlist.v
	@cp -r $(BUILD)/synth/stages $(PNR_EQCHECK_DIR)/in/stages
	@echo "  REF   pmd_top"
	@$(SYNTH) ref --top pmd_top $(addprefix --lib ,$(EQCHECK_LIBS)) -D PMD_MACROS=1 -f rtl/pmd.f \
	  -o $(PNR_EQCHECK_DIR)/in/ref.v --findings $(PNR_EQCHECK_DIR)/in/findings.txt \
	  > $(PNR_EQCHECK_DIR)/ref.log 2>&1 || { tail -n 20 $(PNR_EQCHECK_DIR)/ref.log; exit 1; }
	$(call eqcheck_job,$(PNR_EQCHECK_DIR)/job.yaml)
	@echo "  EQ    routed pmd_top, budget $(EQCHECK_BUDGET) s"
	@cd $(PNR_EQCHECK_DIR) && $(EQCHECK) --config job.yaml > run.log 2>&1; echo $$? > status
	@grep -h "Verdict" $(PNR_EQCHECK_DIR)/run.log; echo "eqcheck exit status $$(cat $(PNR_EQCHECK_DIR)/status)"
	@$(PNR_REPORT); report=$$?; test "$$(cat $(PNR_EQCHECK_DIR)/status)" = 0 && test $$report = 0
