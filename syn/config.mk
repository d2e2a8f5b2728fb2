# OpenROAD-flow-scripts design configuration, used by make pnr with
# MBST_SRC set to a snapshot of the repository and UNIT to one unit folder.

export PLATFORM = asap7
export DESIGN_NICKNAME = mbst_$(UNIT)
export DESIGN_NAME = mbst_$(UNIT)

UNIT_FILES = $(shell cat $(MBST_SRC)/rtl/common/common.f $(MBST_SRC)/rtl/$(UNIT)/$(UNIT).f)
export VERILOG_FILES = $(addprefix $(MBST_SRC)/,$(UNIT_FILES))
export VERILOG_DEFINES = -D MBST_ASAP7_MACROS
export SDC_FILE = $(MBST_SRC)/syn/constraint.sdc

# Units past 40,000 cells are laid out at reduced sizes.
PARAMS_resp = NUM_PARTITIONS 2
PARAMS_prpg = NUM_PARTITIONS 8
PARAMS_march = NUM_GROUPS 2 NUM_ENGINES 2 MEM_DATA_WIDTH 72
PARAMS_bira = NUM_GROUPS 1 NUM_ENGINES 1 MEM_DATA_WIDTH 72
export VERILOG_TOP_PARAMS = $(PARAMS_$(UNIT))

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export ABC_CLOCK_PERIOD_IN_PS = 2500

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the wrappers
MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram_256x64 fakeram_256x128 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# floorplan
# mbst_prpg at 8 partitions has 3,110 ports, close to the pin positions of a
# 40% core. A 20% core left a clock tree so long that hold repair on its input
# paths ran out of buffers, so it is placed at 30%.
UTILIZATION_prpg = 30
# mbst_march and mbst_bira left thousands of detailed routing violations at
# 40%, so they are placed on a sparser core.
UTILIZATION_march = 25
UTILIZATION_bira = 25
# At 40% the hold buffers on the input paths of mbst_sched could not be legalized.
UTILIZATION_sched = 30
export CORE_UTILIZATION = $(or $(UTILIZATION_$(UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# timing repair
# The write pins of the result queue's register file in mbst_regs have a 50 ps
# hold time, and the macro is clocked later than the unit's flops. Routing
# takes back the last few picoseconds that hold repair leaves at the fast
# corner (-5.3 ps from i_push_record into the write data without a margin), so
# the repair of this unit aims higher.
HOLD_MARGIN_regs = 20
# mbst_resp missed fast-corner hold by 5.7 ps after routing without a margin,
# so its repair aims higher in the same way.
HOLD_MARGIN_resp = 20
# mbst_prpg with the dump hold missed fast-corner hold by 6.6 ps after routing
# without a margin, and by 1.1 ps with a 20 ps margin. There the repair after
# global routing left 22.2 ps on its estimated parasitics, so extraction took
# 23.3 ps back, at the write data of the seed RAM macro (50 ps hold time, clocked
# later than the unit's flops). Its repair aims at twice that.
HOLD_MARGIN_prpg = 50
# mbst_sched with the dump waits missed fast-corner hold by 8.1 ps after routing
# with no hold buffer inserted, and a 20 ps margin had left mbst_prpg 1.1 ps
# short, so its repair aims 30 ps higher.
HOLD_MARGIN_sched = 30
ifneq ($(HOLD_MARGIN_$(UNIT)),)
export HOLD_SLACK_MARGIN = $(HOLD_MARGIN_$(UNIT))
endif
