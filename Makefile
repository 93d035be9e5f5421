# Top-level targets. The tool bindings live in tools/tools.mk, and the
# recipes of each block in its own fragment, dv/<block>/<block>.mk.

PYTHON ?= python3
JOBS ?=
TEST ?=
SEED ?=
BUILD ?= build

# BLOCKS
# BLOCK=NAME runs the checks on one block, and with no BLOCK they run on
# every block of BLOCKS. A test named without a block is a test of the CPR
# slice, so make test TEST=wiener_p16 SEED=7 runs one CPR test. A new block
# adds its name here and its fragment dv/<block>/<block>.mk.
BLOCKS := bcpr bceq
BLOCK ?=
ifneq ($(filter-out $(BLOCKS),$(BLOCK)),)
$(error BLOCK=$(BLOCK) is not one of $(BLOCKS))
endif
CHECK_BLOCKS := $(if $(BLOCK),$(BLOCK),$(BLOCKS))
TEST_BLOCKS := $(if $(BLOCK),$(BLOCK),$(if $(TEST),bcpr,$(BLOCKS)))

-include tools/tools.mk
include $(foreach block,$(BLOCKS),dv/$(block)/$(block).mk)
include formal/formal.mk

.PHONY: test test-units test-top lint coverage mutants

# TESTS
# make test runs each block's unit testbenches and top-level list; TEST=NAME
# and SEED=N pick one top-level test. The number of simulations at a time
# follows the machine unless JOBS is given.
ifeq ($(TEST),)
test: test-units test-top
else
test: test-top
endif

test-units: $(addprefix test-units-,$(TEST_BLOCKS))

test-top: $(addprefix test-top-,$(TEST_BLOCKS))

# MUTANTS, LINT AND COVERAGE
mutants: $(addprefix mutants-,$(CHECK_BLOCKS))

lint: $(addprefix lint-,$(CHECK_BLOCKS))

# Line and branch coverage under Verilator, for both blocks
COVERAGE_BLOCKS := bcpr bceq
coverage: $(addprefix coverage-,$(filter $(COVERAGE_BLOCKS),$(TEST_BLOCKS)))
