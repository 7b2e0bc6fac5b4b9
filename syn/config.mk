export PLATFORM = asap7

UNIT ?= lgs_top
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# file list per unit
FILELIST = $(strip \
  $(if $(filter lgs_top,$(UNIT)),lgs_top.f, \
  $(if $(filter lgs_parse%,$(UNIT)),lgs_parse.f, \
  $(if $(filter lgs_deparse%,$(UNIT)),lgs_deparse.f, \
  $(if $(filter lgs_port_in%,$(UNIT)),lgs_port_in.f, \
  $(if $(filter lgs_ctrl%,$(UNIT)),lgs_ctrl.f, \
  lgs_stage.f))))))

export VERILOG_FILES := $(shell cd $(REPO) && python3 dv/sim.py $(FILELIST))
export VERILOG_INCLUDE_DIRS = $(REPO)/rtl/include
# the RAM wrappers map onto the platform macros only in the flow
export VERILOG_DEFINES = -D LGS_MACROS
export SDC_FILE = $(REPO)/syn/constraint.sdc

# default build; each unit is run with the parameters its parent gives it
PARAMS_lgs_top = NUM_STAGES 8 EXACT_DEPTH 1024 TCAM_ENTRIES 128 SALU_DEPTH 4096
PARAMS_lgs_ctrl = NUM_STAGES 8 EXACT_DEPTH 1024 TCAM_ENTRIES 128 SALU_DEPTH 4096
PARAMS_lgs_ctrl_host = NUM_STAGES 8 EXACT_DEPTH 1024 TCAM_ENTRIES 128 SALU_DEPTH 4096
PARAMS_lgs_ctrl_engine = NUM_STAGES 8 TCAM_ENTRIES 128 SALU_DEPTH 4096
PARAMS_lgs_stage = EXACT_DEPTH 1024 TCAM_ENTRIES 128 SALU_DEPTH 4096
PARAMS_lgs_salu = DEPTH 4096
PARAMS_lgs_exact = DEPTH 1024
PARAMS_lgs_tcam = ENTRIES 128
PARAMS_lgs_action = SALU_DEPTH 4096

# Layout takes leaves alone. The arrays whose size is a parameter are laid out
# at the bottom of their range, which keeps their structure.
LAYOUT ?= 0
LAYOUT_PARAMS_lgs_salu = DEPTH 256
LAYOUT_PARAMS_lgs_tcam = ENTRIES 16
LAYOUT_PARAMS_lgs_exact = DEPTH 256
ifeq ($(LAYOUT),1)
PARAMS ?= $(or $(LAYOUT_PARAMS_$(UNIT)),$(PARAMS_$(UNIT)))
endif
PARAMS ?= $(PARAMS_$(UNIT))
export VERILOG_TOP_PARAMS = $(PARAMS)

# units below a unit stay black boxes, timed through their boundary models
CHILDREN_lgs_top = lgs_port_in lgs_parse lgs_stage lgs_deparse lgs_ctrl
CHILDREN_lgs_parse = lgs_parse_engine lgs_parse_tcam lgs_parse_dispatch lgs_parse_fetch \
  lgs_parse_order lgs_parse_reorder lgs_parse_arbiter lgs_parse_csum
CHILDREN_lgs_parse_tcam = lgs_parse_store lgs_parse_policy
CHILDREN_lgs_parse_csum = lgs_parse_region lgs_parse_csum_sent lgs_parse_csum_meta \
  lgs_parse_csum_slice
CHILDREN_lgs_parse_engine = lgs_parse_ctx lgs_parse_key lgs_parse_hit lgs_parse_step \
  lgs_parse_window lgs_parse_run lgs_parse_extract lgs_parse_place lgs_parse_finish
CHILDREN_lgs_parse_ctx = lgs_parse_ctx_ctrl lgs_parse_ctx_window lgs_parse_ctx_phv
CHILDREN_lgs_parse_finish = lgs_parse_finish_offer lgs_parse_finish_slice
CHILDREN_lgs_parse_reorder = lgs_parse_reorder_slice
CHILDREN_lgs_parse_arbiter = lgs_parse_arbiter_meta lgs_parse_arbiter_slice
CHILDREN_lgs_xbar_hash = lgs_xbar_slice lgs_xbar_crc
CHILDREN_lgs_stage = lgs_xbar_hash lgs_exact lgs_tcam lgs_action lgs_salu lgs_cntmtr lgs_stage_out
CHILDREN_lgs_stage_out = lgs_stage_out_slice
CHILDREN_lgs_action = lgs_action_group lgs_action_mem
CHILDREN_lgs_deparse = lgs_deparse_cfg lgs_deparse_emit lgs_deparse_build lgs_deparse_ipv4 \
  lgs_deparse_ipsum lgs_deparse_l4 lgs_deparse_region lgs_deparse_csum \
  lgs_deparse_gap lgs_deparse_pack_low lgs_deparse_pack_high lgs_deparse_lane
CHILDREN_lgs_deparse_lane = lgs_deparse_beat
CHILDREN_lgs_ctrl = lgs_ctrl_host lgs_ctrl_engine
CHILDREN_lgs_action_mem = lgs_action_copy
export UNIT_CHILDREN = $(CHILDREN_$(UNIT))
export SYNTH_BLACKBOXES = $(UNIT_CHILDREN)
MODEL_DIR ?= $(WORK_HOME)/models
export MODEL_DIR

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# macros the RAM wrappers map onto
MACROS = \
  fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 fakeram7_2048x39 \
  fakeram_512x8 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
MACRO_LIBS = $(foreach m,$(MACROS),$(LIB_DIR)/$(m).lib)
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef) \
  $(foreach c,$(UNIT_CHILDREN),$(MODEL_DIR)/$(c).lef)
export ADDITIONAL_LIBS = $(MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(MACRO_LIBS) \
  $(foreach c,$(UNIT_CHILDREN),$(MODEL_DIR)/$(c)_WC.lib)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(MACRO_LIBS) \
  $(foreach c,$(UNIT_CHILDREN),$(MODEL_DIR)/$(c)_BC.lib)

# Pins go on M4 and M5, and on the leaves with the most pins also on M6 and
# M7, which holds 1.75 times as many pins on the same perimeter. The router's
# memory grows with the die area, so a large die is a poor way to gain pin
# positions. The parse context window slice has 1,284 pins against 2,824
# positions on M4 to M7 at 40%, about 1,610 of them on M4 and M5, the PHV
# slice 547 pins against about 1,630 and 930, the stage output slice 2,021
# pins against 3,296 positions on M4 to M7, and the run placer 4,895 pins
# against 4,764 positions on M4 and M5. The checksum unit's PHV slice has 1,026
# pins against about 2,500 positions on M4 to M7 at 40% and 1,430 on M4 and
# M5, and its metadata leaf 958 against about 1,900 and 1,090.
FOUR_PIN_LAYER_LEAVES = lgs_xbar_slice lgs_parse_ctx_window lgs_parse_ctx_phv \
  lgs_deparse_build lgs_deparse_csum lgs_deparse_ipsum lgs_deparse_pack_low \
  lgs_deparse_pack_high lgs_deparse_beat lgs_stage_out_slice lgs_parse_fetch
FOUR_PIN_LAYER_LEAVES += lgs_parse_finish_slice lgs_parse_reorder_slice lgs_parse_arbiter_meta \
  lgs_parse_arbiter_slice lgs_parse_place lgs_deparse_ipv4 lgs_parse_csum_meta \
  lgs_parse_csum_slice
export IO_PLACER_H = $(strip M4 $(if $(filter $(UNIT),$(FOUR_PIN_LAYER_LEAVES)),M6))
export IO_PLACER_V = $(strip M5 $(if $(filter $(UNIT),$(FOUR_PIN_LAYER_LEAVES)),M7))

# Utilization by leaf. Leaves whose pins need a longer perimeter than 40%
# leaves them, from the perimeter that pin placement asks for, with some
# margin. The crossbar slice at 40% with pins on M4 to M7 left global-route
# overflow after 29 extra iterations. The high byte packer asked 615 um of
# perimeter at 40% with its 6,408 pins, against 330 um. The egress beat leaf
# has 4,660 pins against 2,932 positions on M4 and M5 at 40%, the window fetch
# 4,246 against 4,004. The IPv4 checksum leaf, with the sent-byte rule, has
# 2,943 pins against 2,804 positions on M4 and M5 even at 25%, so its pins go
# on M4 to M7 at 40%.
UTILIZATION_lgs_deparse_build = 16
UTILIZATION_lgs_deparse_pack_low = 30
UTILIZATION_lgs_deparse_pack_high = 30
UTILIZATION_lgs_xbar_slice = 25
# The input port is mostly macro area. At 40% the router, which keeps every
# worker of one checkerboard colour in memory until the colour ends, reached
# 10.2 GB on the empty core, and at 60% it peaked at 8.8 GB.
UTILIZATION_lgs_port_in = 60
export CORE_UTILIZATION = $(or $(UTILIZATION_$(UNIT)),40)

# Detailed placement of the counter and meter left three tie cells of RAM macro
# inputs at their pins under the macros' halo, beyond its default search
# distance of about 27 um.
WIDE_DISPLACEMENT_LEAVES = lgs_cntmtr
export DETAIL_PLACEMENT_ARGS = $(if $(filter $(UNIT),$(WIDE_DISPLACEMENT_LEAVES)),-max_displacement {200 200})

# Hold is repaired with a margin on the leaves where the routed parasitics
# left less hold slack than the global-route estimate did. In the input port
# every bit of the buffer RAM's write data needs hold buffers, because the
# RAM's hold time is 50 ps and its clock pins are reached about 100 ps after
# the flops' at BC, so the buffer cap of the repair is raised there.
HOLD_MARGIN_lgs_port_in = 15
# The IPv4 checksum leaf missed hold by 0.1 ps at an output after routing,
# because its launching flop is clocked 1.2 ps before the flop that the port
# delays are taken from.
HOLD_MARGIN_lgs_deparse_ipv4 = 5
HOLD_CAP_LEAVES = lgs_port_in
ifeq ($(LAYOUT),1)
export HOLD_SLACK_MARGIN = $(or $(HOLD_MARGIN_$(UNIT)),0)
ifneq ($(filter $(UNIT),$(HOLD_CAP_LEAVES)),)
export PRE_CTS_TCL = $(REPO)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(REPO)/syn/hold_repair.tcl
endif
endif
export PLACE_DENSITY = 0.60
