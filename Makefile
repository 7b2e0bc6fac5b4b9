# Langouste-MAP build targets

PYTHON    ?= python3
BUILD     ?= $(or $(LGS_BUILD),build)
YOSYS     ?= yosys

TOP_FILES = $(shell $(PYTHON) dv/sim.py lgs_top.f)
INCLUDES  = -Irtl/include

# Verilator lints each unit of the rtl/*.f lists on its own at the parameter sets of the
# shipped builds that reach it, and lgs_top over port stubs of its units; slang reads the
# whole top at each shipped build
LINT_JOBS ?=

.PHONY: all lint test test-units test-top coverage targets elab mutants formal synth pnr clean

all: lint test elab

lint:
	$(PYTHON) rtl/lint/run.py $(if $(LINT_JOBS),--jobs $(LINT_JOBS))

JOBS ?= 4
PYTEST = $(PYTHON) -m pytest -q -p no:cacheprovider

# The per-landing top-level tests run on the two-stage build, which is built
# while the unit tests run, so no test process waits on a build.
TOP_BUILDS = top_s2

# With COVERAGE=1 the builds carry coverage and every run writes its data for
# make coverage.
COVERAGE ?= 1
TEST_ENV = LGS_BUILD=$(BUILD) LGS_COVERAGE=$(COVERAGE)

test:
	@rm -rf $(BUILD)/coverage/data
	@$(MAKE) --no-print-directory test-top & top=$$!; \
	$(MAKE) --no-print-directory test-units; units=$$?; \
	wait $$top; tops=$$?; \
	[ $$units -eq 0 ] && [ $$tops -eq 0 ]

# the two halves of make test, which add to the coverage data of the last make test
test-units:
	$(TEST_ENV) $(PYTEST) -n $(JOBS) -m "not long" --ignore=dv/tests dv

test-top:
	$(TEST_ENV) $(PYTHON) dv/tests/common.py $(TOP_BUILDS); \
	$(TEST_ENV) $(PYTEST) -n $(JOBS) -m "not long" dv/tests

# merges the data of the last make test and checks it against the targets
coverage:
	$(PYTHON) dv/coverage/check.py --dir $(BUILD)/coverage

# eight-stage top-level runs and the target measurements, outside the
# per-landing checks because of their simulation time
targets:
	$(PYTEST) -n $(JOBS) -m long dv/tests

# every unit once, at the smallest sizes; the default build takes Yosys about
# half an hour and 10 GB, so it runs outside the per-landing checks
ELAB_BUILDS = "NUM_STAGES=1 EXACT_DEPTH=256 TCAM_ENTRIES=16 SALU_DEPTH=256"

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(ELAB_BUILDS); do \
	  echo "yosys elab lgs_top $$b"; \
	  $(YOSYS) -q -l $(BUILD)/elab/yosys.log -p "$$(sed "s/@PARAMS@/$$(for p in $$b; do printf -- '-G%s ' $$p; done)/; s|@FILES@|$(TOP_FILES)|" syn/elab.ys)"; \
	done

# the proofs need none of the mutant runs and go beside them, so that they do
# not hold the end of the target on one core
mutants:
	@mkdir -p $(BUILD)
	@$(PYTHON) dv/mutants/prove.py >$(BUILD)/proofs.log 2>&1 & proofs=$$!; \
	$(PYTHON) dv/mutants/run_mutants.py; runs=$$?; \
	wait $$proofs; proved=$$?; \
	cat $(BUILD)/proofs.log; \
	[ $$runs -eq 0 ] && [ $$proved -eq 0 ]

formal:
	$(PYTHON) dv/formal/run.py

synth:
	$(MAKE) -C syn all

# layout of the leaves and the gate-level checks, outside the per-landing checks
pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf $(BUILD)
