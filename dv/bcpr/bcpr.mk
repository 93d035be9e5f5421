# CPR slice
.PHONY: test-units-bcpr test-top-bcpr mutants-bcpr lint-bcpr coverage-bcpr

# TESTS
# The model self-checks, every unit testbench of the slice and of the shared
# blocks it uses, and the top-level list in dv/bcpr/tests/tests.txt
test-units-bcpr:
	BUILD=$(BUILD) bash dv/bcpr/scripts/run_units.sh

test-top-bcpr:
	$(PYTHON) dv/bcpr/scripts/run_tests.py --build $(BUILD)/tests $(if $(JOBS),--jobs $(JOBS)) \
	  $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED))

# MUTANTS
# Every row of dv/bcpr/mutants/mutants.tsv whose unit is listed in
# dv/bcpr/mutants/units.txt is applied to a copy of the tree and run against
# its test.
mutants-bcpr:
	$(PYTHON) dv/shared/mutants/run.py --block bcpr --build $(BUILD)/mutants $(if $(JOBS),--jobs $(JOBS))

# LINT OF THE RTL FILE LIST, BOTH BUILDS
lint-bcpr:
	BUILD=$(BUILD) bash dv/shared/scripts/lint.sh bcpr

# LINE AND BRANCH COVERAGE WITH VERILATOR
# The top-level list at LANES 1 and the unit testbenches of the LANES 4
# units; fails under 90 percent of lines or branches or on a missed cover
# point of the test plan. TEST=NAME runs one top-level test and only prints.
coverage-bcpr:
	BUILD=$(BUILD) bash dv/bcpr/verilator/coverage.sh $(TEST)

# ELABORATION, BOTH BUILDS
ELAB_TOP_bcpr := bcpr_top
ELAB_LIST_bcpr := rtl/bcpr/bcpr.f
ELAB_BUILDS_bcpr := LANES=4 LANES=1
