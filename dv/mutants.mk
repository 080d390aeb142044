# MUTANTS
# One-line faults from dv/mutants.tsv, each applied to its own copy of the tree under
# $(BUILD)/mutants and run against the test of its row. Rows listed in MUTANTS_HELD stay out of
# the mutants target until the tests of their unit pass. The mutants target of CI runs the rows of
# the first draw, and mutants-full adds the rows that each feature drew, outside CI.
MUTANTS_JOBS ?= $(shell nproc)
MUTANTS_WALL_LIMIT ?= 600
MUTANTS_HELD :=
MUTANT_IDS := $(shell sed -n '2,$$p' dv/mutants.tsv | cut -f1)
# A cocotb test stops at its first failed case, which already kills the row. A test that passes
# still runs every case, so the baselines are unchanged.
MUTANTS_STOP := COCOTB_MAX_FAILURES=1
MUTANTS_RUN = $(MUTANTS_STOP) $(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --wall-limit $(MUTANTS_WALL_LIMIT) \
  --known dv/known_issues.txt

# tests added for rows that survived their first test
$(eval $(call sv_unit,mutants.ram_tiling,tb_ram_tiling,dv/unit/ram_tiling/files.f,1,+define+PMD_MACROS))
$(eval $(call top_test,mutants.third_load,default,test_mutants_extra,test_third_load_under_traffic,))
$(eval $(call top_test,mutants.read_only_writes,default,test_mutants_extra,test_read_only_writes,))

MUTANTS_FULL_DIR := $(BUILD)/mutants-full

.PHONY: mutants mutants-full $(addprefix mutant-,$(MUTANT_IDS))
mutants:
	@$(MUTANTS_RUN) --jobs $(MUTANTS_JOBS) --first-draw $(if $(strip $(MUTANTS_HELD)),--hold $(MUTANTS_HELD))

mutants-full:
	@$(MUTANTS_STOP) $(PYTHON) scripts/mutants.py run --build $(MUTANTS_FULL_DIR) --wall-limit $(MUTANTS_WALL_LIMIT) \
	  --known dv/known_issues.txt --jobs $(MUTANTS_JOBS) $(if $(strip $(MUTANTS_HELD)),--hold $(MUTANTS_HELD))

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@$(MUTANTS_RUN) --jobs 2 $*
