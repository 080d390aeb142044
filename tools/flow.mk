# SIMULATOR
SIM ?= poppy
SIM_TIMESCALE ?= 1ns/1ps
SIM_WALL_LIMIT ?= 1800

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
	 $(SIM) sim $(RUN_SOURCES) --top $(RUN_TOP) --timescale $(SIM_TIMESCALE) \
	   -vpi $(COCOTB_VPI) $(RUN_OPTIONS) > $(RUN_DIR)/sim.log 2>&1; \
	 echo $$? > $(RUN_DIR)/exit_status
endef

# A self-checking SystemVerilog testbench, judged by its exit status.
define sim_sv_recipe
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR)
	@echo "  SIM   $(RUN_NAME)"
	@timeout --kill-after=30 $(SIM_WALL_LIMIT) \
	 $(SIM) sim $(RUN_SOURCES) --top $(RUN_TOP) --timescale $(SIM_TIMESCALE) \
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

# $(1) output folder, $(2) sources, $(3) constraints, $(4) macro libraries
define synth_recipe
	@mkdir -p $(1)
	$(SYNTH) tools/synth.tcl $(1) $(3) "$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) $(4)" $(SYNTH_THREADS) $(2) \
	  > $(1)/synth.log 2>&1 || { tail -n 40 $(1)/synth.log; exit 1; }
endef
