UNIT ?= lgs_top
WORK ?= $(abspath ../build/syn)
NUM_CORES ?= $(shell nproc)

ifndef FLOW_HOME
$(error FLOW_HOME must name the flow directory of OpenROAD-flow-scripts)
endif

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK) UNIT=$(UNIT) NUM_CORES=$(NUM_CORES)

RESULTS = $(WORK)/results/asap7/$(UNIT)/base
REPORTS = $(WORK)/reports/asap7/$(UNIT)/base

# every distinct unit once, each after the units it contains
UNITS = lgs_port_in lgs_ctrl lgs_deparse lgs_parse_ctx lgs_parse_engine lgs_parse_tcam \
  lgs_parse lgs_xbar_slice lgs_xbar_crc lgs_xbar_hash lgs_exact lgs_tcam \
  lgs_action_slot lgs_action_mem lgs_action lgs_salu lgs_cntmtr lgs_stage lgs_top

.PHONY: all synth timing report clean

all:
	@set -e; for unit in $(UNITS); do $(MAKE) --no-print-directory synth UNIT=$$unit; done
	@$(MAKE) --no-print-directory report

# the netlist alone: a parent's black boxes have no LEF view for the database
synth:
	@mkdir -p $(WORK)/models $(REPORTS)
	/usr/bin/time -f "%e %M" -o $(REPORTS)/synth_usage.txt $(ORFS) $(RESULTS)/1_2_yosys.v
	$(MAKE) --no-print-directory timing

timing:
	/usr/bin/time -f "%e %M" -o $(REPORTS)/timing_usage.txt \
	  $(ORFS) run RUN_SCRIPT=$(CURDIR)/timing.tcl RUN_LOG_NAME_STEM=timing
	@cat $(REPORTS)/timing_summary.txt

report:
	@for unit in $(UNITS); do \
	  reports=$(WORK)/reports/asap7/$$unit/base; \
	  if [ -f $$reports/timing_summary.txt ]; then \
	    printf '%s, synthesis %s s %s KB, timing %s s %s KB\n' \
	      "$$(cat $$reports/timing_summary.txt)" $$(cat $$reports/synth_usage.txt) \
	      $$(cat $$reports/timing_usage.txt); \
	  else \
	    echo "$$unit not run"; \
	  fi; \
	done

clean:
	rm -rf $(WORK)/logs/asap7/$(UNIT) $(WORK)/objects/asap7/$(UNIT) \
	  $(WORK)/reports/asap7/$(UNIT) $(WORK)/results/asap7/$(UNIT)
