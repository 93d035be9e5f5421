# Top-level targets. The tool bindings live in tools/tools.mk.

PYTHON ?= python3
JOBS ?=
TEST ?=
SEED ?=

-include tools/tools.mk
include formal/formal.mk

.PHONY: test test-units test-top lint coverage mutants

# TESTS
# make test runs the model self-checks, every unit testbench and the whole
# top-level list in dv/tests/tests.txt; TEST=NAME and SEED=N pick one
# top-level test. The number of simulations at a time follows the machine
# unless JOBS is given.
ifeq ($(TEST),)
test: test-units test-top
else
test: test-top
endif

test-units:
	bash dv/scripts/run_units.sh

test-top:
	$(PYTHON) dv/scripts/run_tests.py $(if $(JOBS),--jobs $(JOBS)) $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED))

# MUTANTS
# Every row of dv/mutants/mutants.tsv whose unit is listed in
# dv/mutants/units.txt is applied to a copy of the tree and run against its test.
mutants:
	$(PYTHON) dv/mutants/run.py

# LINT OF THE RTL FILE LIST, BOTH BUILDS
lint:
	bash dv/scripts/lint.sh

# LINE AND BRANCH COVERAGE WITH VERILATOR
# The top-level list at LANES 1 and the unit testbenches of the LANES 4
# units; fails under 90 percent of lines or branches or on a missed cover
# point of the test plan. TEST=NAME runs one top-level test and only prints.
coverage:
	bash dv/verilator/coverage.sh $(TEST)
