# DESIGN
# PNA_UNIT names one unit (accum, ctx, ...) or top for the whole engine. PNA_SIZE picks one of the
# regression builds (small, medium, full) for the size parameters that the unit has. PNA_BLOCK names a
# module inside the unit to lay out alone, with the sizes that the unit passes it (BLOCK SIZES).
PNA_UNIT  ?= top
PNA_SIZE  ?= full
PNA_BLOCK ?=
PNA_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM    = asap7
export DESIGN_NAME = pna_$(if $(PNA_BLOCK),$(PNA_BLOCK),$(PNA_UNIT))
export SDC_FILE    = $(PNA_ROOT)/syn/constraints.sdc
ifneq ($(PNA_SIZE),full)
  export FLOW_VARIANT = $(PNA_SIZE)
endif

# SIZES
# NumQueues PoolLines MaxFanin, as in the regression builds
PNA_SIZE_small  := 16 256 2
PNA_SIZE_medium := 64 1024 16
PNA_SIZE_full   := 256 4096 64
ifeq ($(PNA_SIZE_$(PNA_SIZE)),)
  $(error unknown PNA_SIZE $(PNA_SIZE))
endif
PNA_TOP_FILE := $(PNA_ROOT)/rtl/pna_$(PNA_UNIT).sv
PNA_HAS      = $(if $(PNA_BLOCK),,$(shell grep -qs 'parameter int unsigned $(1) ' $(PNA_TOP_FILE) && echo y))
PNA_UNIT_PARAMS = $(if $(call PNA_HAS,NumQueues),NumQueues $(word 1,$(PNA_SIZE_$(PNA_SIZE)))) \
                  $(if $(call PNA_HAS,PoolLines),PoolLines $(word 2,$(PNA_SIZE_$(PNA_SIZE)))) \
                  $(if $(call PNA_HAS,MaxFanin),MaxFanin $(word 3,$(PNA_SIZE_$(PNA_SIZE))))

# BLOCK SIZES
# A block laid out alone gets the sizes that its unit passes it, each one that the block declares, so
# that it holds the same logic as in the engine. For pna_sid_lpm these are the trie's sizes at the
# unit's parameters (64-bit key, 4,096 prefixes), with the widths that the trie derives from them.
PNA_BLOCK_SIZES_sid_lpm := KeyW=64 RootBits=9 Stride=5 Levels=11 DataW=2 MinLen=16 MaxPrefixes=4096 \
                           NodeDepth='{32,64,64,64,128,704,448,704,256,128,64,32} LeafDepth=5760 \
                           DeferDepth=256 JournalDepth=64 NPtrW=10 LPtrW=13 NodeW=94 LeafW=64 RtW=16 \
                           AccW=94 BankW=4 AddrW=13
PNA_BLOCK_FILE   = $(PNA_ROOT)/rtl/$(PNA_UNIT)/pna_$(PNA_BLOCK).sv
PNA_BLOCK_HAS    = $(shell grep -Eqs 'parameter +int unsigned +$(1)\b' $(PNA_BLOCK_FILE) && echo y)
PNA_BLOCK_PARAMS = $(foreach size,$(PNA_BLOCK_SIZES_$(PNA_UNIT)),$(if $(call PNA_BLOCK_HAS,$(firstword $(subst =, ,$(size)))),$(subst =, ,$(size))))
ifneq ($(PNA_BLOCK),)
  ifeq ($(wildcard $(PNA_BLOCK_FILE)),)
    $(error no file rtl/$(PNA_UNIT)/pna_$(PNA_BLOCK).sv for block $(PNA_BLOCK))
  endif
endif
export VERILOG_TOP_PARAMS = $(if $(PNA_BLOCK),$(PNA_BLOCK_PARAMS),$(PNA_UNIT_PARAMS))

# PORT BUDGETS
# A port leaves 30 % of the period to the logic on the other side, so that every unit is timed alone.
# Hold across a boundary is one budget, spent once. The driving unit keeps its outputs stable for
# PNA_IO_HOLD ps after the reference flop's clock, and the receiving unit counts on no more.
# 25 ps is below the 32 ps fast-corner clock to output of DFFHQNx1, the library's fastest flop.
export PNA_IO_MAX  = 0.30
export PNA_IO_HOLD = 25

# BLOCK PORT BUDGETS
# Each entry is a port pattern and the fraction of the period given to the other side, where it is not
# the 30 % of every other port.
# The update block takes the walk's results from the walk's flops and hands the rebuild a command that
# the rebuild loads into flops at its start, so those ports leave 15 %.
PNA_WALK_RESULTS     := wk_bottom wk_bucket wk_bucket_n wk_intw wk_path wk_path_priv wk_rt
PNA_REBUILD_COMMANDS := cur leaf level new_hi new_lo old_hi old_lo start tgt tgt_leaf tgt_node tgt_v \
                        wmode wnew wnew_v
PNA_PORT_BUDGETS_sid_lpm_update := $(foreach port,$(PNA_WALK_RESULTS),$(port)_i*=0.15) \
                                   $(foreach port,$(PNA_REBUILD_COMMANDS),rebuild_$(port)_o*=0.15)
export PNA_PORT_BUDGETS = $(PNA_PORT_BUDGETS_$(PNA_BLOCK))

ifeq ($(wildcard $(PNA_ROOT)/rtl/pna_$(PNA_UNIT).f)$(filter top,$(PNA_UNIT)),)
  $(error no file list rtl/pna_$(PNA_UNIT).f for unit $(PNA_UNIT))
endif

# FILE LISTS
# The ASAP7 list names the whole design. For a unit, its own list and the shared primitives take the
# place of the whole design, so that a unit builds even while another one does not.
PNA_DESIGN_LISTS = $(if $(filter top,$(PNA_UNIT)),rtl/pna.f,rtl/common.f rtl/pna_$(PNA_UNIT).f)
pna_sublist = $(if $(filter rtl/pna.f,$(1)),$(PNA_DESIGN_LISTS),$(1))
pna_expand = $(if $(1),$(foreach item,$(shell sed -e '/^[[:space:]]*\(\/\/\|\#\)/d' -e 's/^-f[[:space:]]*/@/' $(PNA_ROOT)/$(1)),$(if $(filter @%,$(item)),$(foreach flist,$(call pna_sublist,$(item:@%=%)),$(call pna_expand,$(flist))),$(item))))
PNA_ITEMS := $(call pna_expand,syn/asap7.f)

export VERILOG_FILES        = $(addprefix $(PNA_ROOT)/,$(filter-out +%,$(PNA_ITEMS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(PNA_ROOT)/,$(sort $(patsubst +incdir+%,%,$(filter +incdir+%,$(PNA_ITEMS)))))
export VERILOG_DEFINES      = $(addprefix -D ,$(patsubst +define+%,%,$(filter +define+%,$(PNA_ITEMS))))

# WHOLE ENGINE
# Each unit is synthesized once. pna_top is synthesized with every unit as a black box, and its joined
# variant reads that netlist together with the units' own netlists (PNA_UNIT_NETLISTS).
# PNA_WHOLE=1 instead maps pna_top with every unit inside it, as one flat netlist for gate-level
# simulation.
PNA_UNITS := $(sort $(patsubst $(PNA_ROOT)/rtl/pna_%.f,%,$(wildcard $(PNA_ROOT)/rtl/pna_*.f)))
PNA_WHOLE ?= 0
ifeq ($(PNA_WHOLE),1)
  ifneq ($(PNA_UNIT),top)
    $(error PNA_WHOLE=1 needs PNA_UNIT=top)
  endif
  export FLOW_VARIANT = $(PNA_SIZE)_whole
else ifeq ($(PNA_UNIT),top)
  export SYNTH_BLACKBOXES       = $(addprefix pna_,$(PNA_UNITS))
  export SYNTH_CANONICALIZE_TCL = $(PNA_ROOT)/syn/glue.tcl
  ifneq ($(PNA_UNIT_NETLISTS),)
    export FLOW_VARIANT        = joined
    export SYNTH_NETLIST_FILES = $(PNA_UNIT_NETLISTS)
  endif
endif

# SYNTHESIS
# Hierarchical synthesis maps each module of a unit on its own. Flat, abc took 26 minutes on pna_emit
# against 4 minutes this way, and the kept module names show where a path runs. The black boxes of
# pna_top have no size, which hierarchical synthesis needs, so pna_top is flat.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = $(if $(filter top,$(PNA_UNIT)),0,1)
export ADDER_MAP_FILE    :=

# MACROS
# Every macro that the RAM wrappers can map an array onto, whichever unit uses it.
PNA_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x34 fakeram7_256x32 \
             fakeram7_128x64 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach macro,$(PNA_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNA_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# MACRO ORDER
# The banks of the search block of pna_sid_lpm go around its core in lookup order, placed by a script
# after the macro placer (syn/macros_sid_lpm_search.tcl).
ifeq ($(PNA_BLOCK),sid_lpm_search)
  export POST_MACRO_PLACE_TCL = $(PNA_ROOT)/syn/macros_sid_lpm_search.tcl
endif

# HOLD MARGIN
# pna_repl writes its child table straight from flops whose clock leads the macros' by up to 31 ps at BC,
# against the macros' hold time of 50 ps. Repaired to zero slack before routing, those paths ended 14 ps
# short after it, so the repair of that unit keeps a margin.
ifeq ($(PNA_UNIT)$(PNA_BLOCK),repl)
  export HOLD_SLACK_MARGIN = 20
endif

# MACRO HALOS AND CLOCK TREE
# Wider halos and padded cells leave the hold buffers room at the macro pins (82 hold endpoints on pna_repl
# against 218 with 2 um halos).
export MACRO_PLACE_HALO                   = 6 6
export MACRO_BLOCKAGE_HALO                = 6
export PLACE_DENSITY                      = 0.50
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
# Ports follow the built tree, whose 600 ps at WC failed hold at every input against the SDC's 200 ps.
export PRE_CTS_TCL = $(PNA_ROOT)/syn/cts_ports.tcl

# CORNERS
# Synthesis maps to the slow corner. The memories have one Liberty view, used at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# 40 % at most, less where the macros' halos need the room (syn/floorplan_area.tcl)
export CORE_UTILIZATION  = 40
export PRE_FLOORPLAN_TCL = $(PNA_ROOT)/syn/floorplan_area.tcl
