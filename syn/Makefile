UNIT ?= lgs_top
WORK ?= $(abspath ../build/syn)
NUM_CORES ?= $(shell nproc)
# the two model sessions of a unit may run side by side
MODEL_JOBS ?= 1

ifndef FLOW_HOME
$(error FLOW_HOME must name the flow directory of OpenROAD-flow-scripts)
endif

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK) UNIT=$(UNIT) NUM_CORES=$(NUM_CORES)

RESULTS = $(WORK)/results/asap7/$(UNIT)/base
REPORTS = $(WORK)/reports/asap7/$(UNIT)/base

# every distinct unit once, each after the units it contains
UNITS = lgs_port_in lgs_ctrl_host lgs_ctrl_engine lgs_ctrl \
  lgs_deparse_cfg lgs_deparse_emit lgs_deparse_build lgs_deparse_ipv4 lgs_deparse_ipsum \
  lgs_deparse_l4 lgs_deparse_region lgs_deparse_csum lgs_deparse_gap \
  lgs_deparse_pack_low lgs_deparse_pack_high lgs_deparse_beat lgs_deparse_lane lgs_deparse \
  lgs_parse_ctx_ctrl lgs_parse_ctx_window lgs_parse_ctx_phv \
  lgs_parse_ctx lgs_parse_key lgs_parse_hit lgs_parse_step lgs_parse_window lgs_parse_run \
  lgs_parse_finish_offer lgs_parse_finish_slice lgs_parse_reorder_slice lgs_parse_arbiter_meta \
  lgs_parse_arbiter_slice \
  lgs_parse_extract lgs_parse_place lgs_parse_finish \
  lgs_parse_engine lgs_parse_store lgs_parse_policy lgs_parse_tcam lgs_parse_dispatch \
  lgs_parse_fetch lgs_parse_order lgs_parse_reorder lgs_parse_arbiter lgs_parse_region \
  lgs_parse_csum_sent lgs_parse_csum_meta lgs_parse_csum_slice lgs_parse_csum lgs_parse \
  lgs_xbar_slice lgs_xbar_crc lgs_xbar_hash lgs_exact lgs_tcam lgs_action_group lgs_action_copy \
  lgs_action_mem lgs_action lgs_salu lgs_cntmtr lgs_stage_out_slice lgs_stage_out lgs_stage \
  lgs_top

# every leaf, laid out by make pnr
LEAVES ?= lgs_port_in lgs_ctrl_host lgs_ctrl_engine \
  lgs_deparse_cfg lgs_deparse_emit lgs_deparse_build lgs_deparse_ipv4 lgs_deparse_ipsum \
  lgs_deparse_l4 lgs_deparse_region lgs_deparse_csum lgs_deparse_gap \
  lgs_deparse_pack_low lgs_deparse_pack_high lgs_deparse_beat \
  lgs_parse_ctx_ctrl lgs_parse_ctx_window lgs_parse_ctx_phv \
  lgs_parse_key lgs_parse_hit lgs_parse_step lgs_parse_window lgs_parse_run \
  lgs_parse_extract lgs_parse_place lgs_parse_store lgs_parse_policy \
  lgs_parse_dispatch lgs_parse_fetch lgs_parse_order \
  lgs_parse_finish_offer lgs_parse_finish_slice lgs_parse_reorder_slice lgs_parse_arbiter_meta \
  lgs_parse_arbiter_slice \
  lgs_parse_region lgs_parse_csum_sent lgs_parse_csum_meta lgs_parse_csum_slice \
  lgs_xbar_slice lgs_xbar_crc lgs_exact lgs_tcam lgs_action_group lgs_action_copy \
  lgs_salu lgs_cntmtr lgs_stage_out_slice
LAYOUT_WORK ?= $(abspath ../build/pnr)

.PHONY: all synth netlist timing sessions model_WC model_BC report pnr layout clean

all:
	@set -e; for unit in $(UNITS); do $(MAKE) --no-print-directory synth UNIT=$$unit; done
	@$(MAKE) --no-print-directory report

synth: netlist
	$(MAKE) --no-print-directory timing

# The netlist alone, because a parent's black boxes have no LEF view for the
# database. A netlist that was already up to date keeps its recorded run time.
netlist:
	@mkdir -p $(WORK)/models $(REPORTS)
	@stamp=$$(stat -c %Y $(RESULTS)/1_2_yosys.v 2>/dev/null); \
	/usr/bin/time -f "%e %M" -o $(REPORTS)/synth_usage.new $(ORFS) $(RESULTS)/1_2_yosys.v; \
	status=$$?; \
	if [ "$$(stat -c %Y $(RESULTS)/1_2_yosys.v 2>/dev/null)" != "$$stamp" ]; then \
	  mv $(REPORTS)/synth_usage.new $(REPORTS)/synth_usage.txt; \
	else \
	  rm -f $(REPORTS)/synth_usage.new; \
	fi; \
	exit $$status

# the repair and the reports, then the boundary model of each corner
timing:
	/usr/bin/time -f "%e %M" -o $(REPORTS)/timing_usage.txt $(MAKE) --no-print-directory sessions
	@cat $(REPORTS)/timing_summary.txt

sessions:
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/timing.tcl RUN_LOG_NAME_STEM=timing
	$(MAKE) --no-print-directory -j$(MODEL_JOBS) model_WC model_BC

model_WC model_BC: model_%:
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/timing.tcl RUN_LOG_NAME_STEM=timing_$* MODEL_CORNER=$*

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

LAYOUT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
  WORK_HOME=$(LAYOUT_WORK) UNIT=$(UNIT) LAYOUT=1 NUM_CORES=$(NUM_CORES)
NETLIST = $(LAYOUT_WORK)/results/asap7/$(1)/base/6_final.v

# the top-level check takes every leaf and lists those its build does not hold at their size
GL_TOP_LEAVES ?= $(LEAVES)

# Every leaf is laid out and every check run before the result is given, so
# that one failure does not hide the others.
pnr:
	@for leaf in $(LEAVES); do $(MAKE) --no-print-directory layout UNIT=$$leaf || true; done
	@status=0; \
	python3 layout_report.py $(LAYOUT_WORK) $(LEAVES) || status=1; \
	python3 ../dv/gl/reset_check.py $(foreach leaf,$(LEAVES),$(call NETLIST,$(leaf))) || status=1; \
	python3 ../dv/gl/top_check.py $(foreach leaf,$(GL_TOP_LEAVES),$(call NETLIST,$(leaf))) || status=1; \
	exit $$status

layout:
	@mkdir -p $(LAYOUT_WORK)/logs
	/usr/bin/time -f "%e %M" -o $(LAYOUT_WORK)/logs/$(UNIT)_usage.txt \
	  $(LAYOUT_FLOW) > $(LAYOUT_WORK)/logs/$(UNIT).log 2>&1
	$(LAYOUT_FLOW) run RUN_SCRIPT=$(CURDIR)/layout_sta.tcl RUN_LOG_NAME_STEM=6_corners \
	  >> $(LAYOUT_WORK)/logs/$(UNIT).log 2>&1

clean:
	rm -rf $(WORK)/logs/asap7/$(UNIT) $(WORK)/objects/asap7/$(UNIT) \
	  $(WORK)/reports/asap7/$(UNIT) $(WORK)/results/asap7/$(UNIT)
