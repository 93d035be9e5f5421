# Equalizer slice
.PHONY: test-units-bceq test-top-bceq lint-bceq mutants-bceq coverage-bceq

# TESTS
# The model self-checks and the unit testbenches of the slice, then the
# top-level list in dv/bceq/tests/tests.txt. TEST=NAME and SEED=N pick one
# top-level test, at every LANES it is listed for.
test-units-bceq:
	BUILD=$(BUILD) bash dv/bceq/scripts/run_units.sh

test-top-bceq:
	$(PYTHON) dv/bceq/scripts/run_tests.py --build $(BUILD)/bceq_tb $(if $(JOBS),--jobs $(JOBS)) \
	  $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED))

# ELABORATION AND SYNTHESIS
# make elab BLOCK=bceq reads the whole block at both builds, and
# make synth-unit BLOCK=bceq UNIT=bceq_mimo synthesizes one unit at LANES 4
# with the constraints of syn/bceq/.
ELAB_TOP_bceq := bceq_top
ELAB_LIST_bceq := rtl/bceq/bceq.f
ELAB_BUILDS_bceq := LANES=4 LANES=1

# LINT OF THE RTL FILE LIST, BOTH BUILDS
lint-bceq:
	BUILD=$(BUILD) bash dv/shared/scripts/lint.sh bceq

# MUTANTS
# Every row of dv/bceq/mutants/mutants.tsv whose unit is listed in
# dv/bceq/mutants/units.txt is applied to a copy of the tree and run against
# its test.
mutants-bceq:
	$(PYTHON) dv/shared/mutants/run.py --block bceq --build $(BUILD)/mutants_bceq

# LINE AND BRANCH COVERAGE WITH VERILATOR
# The top-level list at LANES 1 and 4 and the DSP and equalizer unit
# testbenches. It fails under 90 percent of lines or branches, on a missed
# cover point of the test plan or on a failing test that is not a known issue.
# TEST=NAME runs one top-level test and only prints.
coverage-bceq:
	BUILD=$(BUILD) bash dv/bceq/verilator/coverage.sh $(TEST)
