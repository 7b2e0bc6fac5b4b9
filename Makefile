# Langouste-MAP build targets

PYTHON    ?= python3
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

TOP_FILES = $(shell $(PYTHON) dv/sim.py lgs_top.f)
INCLUDES  = -Irtl/include

# shipped builds: the ends of every parameter range, and the default
BUILDS = \
  "NUM_STAGES=1 EXACT_DEPTH=256 TCAM_ENTRIES=16 SALU_DEPTH=256" \
  "NUM_STAGES=8 EXACT_DEPTH=1024 TCAM_ENTRIES=128 SALU_DEPTH=4096" \
  "NUM_STAGES=12 EXACT_DEPTH=4096 TCAM_ENTRIES=256 SALU_DEPTH=16384"

.PHONY: all lint test targets elab mutants formal synth clean

all: lint test elab

lint:
	@set -e; for b in $(BUILDS); do \
	  sparams=$$(for p in $$b; do printf -- '-G %s ' $$p; done); \
	  echo "slang lgs_top $$b"; \
	  $(SLANG) -q --error-limit 20 $(INCLUDES) --top lgs_top $$sparams $(TOP_FILES); \
	done
	@set -e; for b in $(BUILDS); do \
	  params=$$(for p in $$b; do printf -- '-G%s ' $$p; done); \
	  echo "verilator -Wall lgs_top $$b"; \
	  $(VERILATOR) --lint-only -Wall $(INCLUDES) rtl/lint/lgs.vlt $(TOP_FILES) --top-module lgs_top $$params; \
	done

JOBS ?= 4
PYTEST = $(PYTHON) -m pytest -q -p no:cacheprovider

# top-level models of the per-landing tests
TOP_BUILDS = top_s1 top_s2 top_small

# The top-level models build side by side while the unit tests run, and their
# tests start once all of them are built, so no test process waits on a build.
test:
	@( $(PYTHON) dv/tests/common.py $(TOP_BUILDS); \
	   $(PYTEST) -n $(JOBS) -m "not long" dv/tests ) & top=$$!; \
	$(PYTEST) -n $(JOBS) -m "not long" --ignore=dv/tests dv; units=$$?; \
	wait $$top; tops=$$?; \
	[ $$units -eq 0 ] && [ $$tops -eq 0 ]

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

mutants:
	$(PYTHON) dv/mutants/run_mutants.py
	$(PYTHON) dv/mutants/prove.py

formal:
	$(PYTHON) dv/formal/run.py

synth:
	$(MAKE) -C syn all

clean:
	rm -rf $(BUILD)
