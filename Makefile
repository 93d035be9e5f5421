# Top-level targets. The tool bindings live in tools/tools.mk.

PYTHON ?= python3
JOBS ?= $(shell nproc)
TEST ?=
SEED ?=

-include tools/tools.mk
include formal/formal.mk

.PHONY: test test-units test-top lint tb-selftest coverage mutants

# TESTS
# make test runs the model self-checks, every unit testbench and the whole
# top-level list in dv/tests/tests.txt; TEST=NAME and SEED=N pick one
# top-level test.
ifeq ($(TEST),)
test: test-units test-top
else
test: test-top
endif

test-units:
	bash dv/scripts/run_units.sh

test-top:
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED))

# MUTANTS
# Every row of dv/mutants/mutants.tsv whose unit is listed in
# dv/mutants/units.txt is applied to a copy of the tree and run against its test.
mutants:
	$(PYTHON) dv/mutants/run.py

# LINT OF THE RTL FILE LIST, BOTH BUILDS
lint:
	bash dv/scripts/lint.sh

# TESTBENCH SELF-TEST AGAINST THE BYPASS STAND-IN
tb-selftest:
	bash dv/scripts/tb_selftest.sh

# LINE AND BRANCH COVERAGE WITH VERILATOR
coverage:
	bash dv/verilator/coverage.sh $(TEST)
