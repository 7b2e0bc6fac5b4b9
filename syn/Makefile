UNIT ?= lgs_top
WORK ?= $(abspath ../build/syn)
NUM_CORES ?= $(shell nproc)

ifndef FLOW_HOME
$(error FLOW_HOME must name the flow directory of OpenROAD-flow-scripts)
endif

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK) UNIT=$(UNIT) NUM_CORES=$(NUM_CORES)

REPORTS = $(WORK)/reports/asap7/$(UNIT)/base

.PHONY: synth timing clean

synth:
	$(ORFS) synth
	$(MAKE) timing

timing:
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/timing.tcl RUN_LOG_NAME_STEM=timing
	@cat $(REPORTS)/timing_summary.txt

clean:
	rm -rf $(WORK)/logs/asap7/$(UNIT) $(WORK)/objects/asap7/$(UNIT) \
	  $(WORK)/reports/asap7/$(UNIT) $(WORK)/results/asap7/$(UNIT)
