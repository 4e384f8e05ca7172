# OpenROAD flow settings for Whistler-CPU on ASAP7 (DESIGN_CONFIG of the flow's Makefile).
#
#   SYN_CONFIG  vision_host (default) or bringup_min: the configuration of rtl/cfg/
#   SYN_TOP     wh_core (default), or one unit (wh_issue, wh_rename, ...) for the
#               unit-by-unit flow; a unit is synthesized from rtl/wh_core.f and its own
#               rtl/<unit>/wh_<unit>.f (SYN_FLIST), with the signals of its interface
#               ports as ports
#
# The Makefile's synth and pnr targets set both and run the flow in build/synth/.
# Units take their configuration record as the CFG parameter (a structure) and their
# interfaces' widths from the interfaces' defaults, which are vision-host's; a unit itself
# is therefore vision-host. A unit at bringup-min is synthesized through its wrapper
# syn/wh_syn_<unit>.sv, which takes CONFIG as wh_core does, selects the record with
# wh_cfg_pkg::cfg_select and instantiates its interfaces of configuration-dependent width.

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
WH_ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))

SYN_CONFIG ?= vision_host
SYN_TOP ?= wh_core
# A unit whose interface ports need parameters other than the interfaces' defaults is
# synthesized through its wrapper syn/wh_syn_<unit>.sv (SYN_TOP = wh_syn_<unit>)
SYN_UNIT = $(patsubst wh_syn_%,wh_%,$(SYN_TOP))
# File list of a unit top, after rtl/wh_core.f
SYN_FLIST ?= rtl/$(patsubst wh_%,%,$(SYN_UNIT))/$(SYN_UNIT).f
# Unit tops without a configuration parameter, the same in both configurations: the AXI
# bridge (no CFG record, its FIFO depths fixed), synthesized from the bus interface's list
WH_CONFIG_FREE_TOPS := wh_axi_async_bridge
ifeq ($(SYN_TOP),wh_axi_async_bridge)
  SYN_FLIST := rtl/biu/wh_biu.f
endif

# $(call wh_flist,FILE): the source files of a file list (comments and -G lines dropped,
# -f lines expanded), as absolute paths
wh_flist = $(foreach l,$(shell sed -e 's|//.*||' -e '/^ *-G/d' -e 's/^ *-f  */-f:/' $(1)),\
  $(if $(filter -f:%,$(l)),$(call wh_flist,$(WH_ROOT)/$(patsubst -f:%,%,$(l))),$(WH_ROOT)/$(l)))

export PLATFORM = asap7
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_TOP)_$(SYN_CONFIG)

ifeq ($(SYN_TOP),wh_core)
  export VERILOG_FILES = $(call wh_flist,$(WH_ROOT)/rtl/cfg/$(SYN_CONFIG).f)
  export VERILOG_TOP_PARAMS = CONFIG $(if $(filter bringup_min,$(SYN_CONFIG)),1,0)
else
  ifeq ($(filter $(SYN_TOP),$(WH_CONFIG_FREE_TOPS)),)
  ifneq ($(SYN_CONFIG),vision_host)
    ifeq ($(wildcard $(SYN_DIR)/$(SYN_TOP).sv),)
      $(error a unit top at $(SYN_CONFIG) needs its wrapper syn/wh_syn_<unit>.sv)
    endif
    ifeq ($(shell grep -c 'parameter int unsigned CONFIG' $(SYN_DIR)/$(SYN_TOP).sv),0)
      $(error syn/$(SYN_TOP).sv has no CONFIG parameter: vision_host only)
    endif
    export VERILOG_TOP_PARAMS = CONFIG $(if $(filter bringup_min,$(SYN_CONFIG)),1,0)
  endif
  endif
  export VERILOG_FILES = $(call wh_flist,$(WH_ROOT)/rtl/wh_core.f) \
    $(call wh_flist,$(WH_ROOT)/$(SYN_FLIST)) $(wildcard $(SYN_DIR)/$(SYN_TOP).sv)
endif

# Front end and its arguments: the ASAP7 RAM macros behind the RAM wrappers; interface
# ports of a unit top become one port per interface signal
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES = -DWH_ASAP7
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
# Without -noabc, the synthesis script's own ABC pass turns adders into ripple chains
export SYNTH_ARGS = -noabc
# The platform's adder cells map wide adds to slow ripple chains: keep Yosys' own adders
export ADDER_MAP_FILE =

# Hierarchical synthesis: modules above SYNTH_MINIMUM_KEEP_SIZE gate equivalents are
# mapped by ABC one at a time (a flat vision-host unit of several hundred thousand gates
# did not finish mapping in 30 minutes), and the netlist keeps their instance paths, so
# a path's cells name the RTL instance they come from
export SYNTH_HIERARCHICAL ?= 1

export SDC_FILE = $(SYN_DIR)/wh_core.sdc
export ABC_CLOCK_PERIOD_IN_PS = 2500

# RAM macros: every shape that wh_ram_macro_pkg can choose. Each has one Liberty corner,
# read at both corners.
WH_RAM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(WH_RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(WH_RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Corners: WC (SS, 0.63 V, 100 C) is the slow one, for synthesis and sign-off; BC (FF,
# 0.77 V, 25 C) the fast one, for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 0
