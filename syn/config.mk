# A block is a build wrapper (dz_l1_build, dz_l2_build) at one build of the package, or
# one unit at the default configuration its Cfg parameter takes (an L2 unit has _l2_ in its name)
DZ_WRAPPER = $(filter dz_l1_build dz_l2_build,$(DZ_TOP))
DZ_VARIANT = $(if $(DZ_WRAPPER),$(patsubst dz_%_build,%,$(DZ_TOP)),$(if $(findstring _l2_,$(DZ_TOP)),l2,l1))

export PLATFORM         = asap7
export DESIGN_NAME      = $(DZ_TOP)
export DESIGN_NICKNAME  = $(DZ_TOP)$(if $(DZ_WRAPPER),_b$(DZ_BUILD))

# SOURCES
# The file list of the variant, without include directories and without the macro
# simulation models, because synthesis takes the macros from their Liberty views
DZ_LIST    = $(DZ_ROOT)/rtl/dz_$(DZ_VARIANT)_cache.f
DZ_SOURCES = $(shell sed -e '/^+/d' -e '/^\s*$$/d' -e '/prim\/asap7\//d' $(DZ_LIST))
DZ_TOP_SV  = $(if $(DZ_WRAPPER),$(if $(filter %/$(DZ_TOP).sv,$(DZ_SOURCES)),,rtl/top/$(DZ_TOP).sv))
# A unit with type parameters is laid out through a wrapper in syn/wrap that fixes them
DZ_UNIT_SV = $(wildcard $(DZ_ROOT)/syn/wrap/$(DZ_TOP).sv)
export VERILOG_FILES = $(addprefix $(DZ_ROOT)/,$(DZ_SOURCES) $(DZ_TOP_SV)) $(DZ_UNIT_SV)
export VERILOG_INCLUDE_DIRS = $(DZ_ROOT)/rtl/include $(DZ_ROOT)/rtl/prim
export VERILOG_DEFINES      = -D DZ_ASAP7_MACROS -D DZ_ASAP7_CELLS
export VERILOG_TOP_PARAMS   = $(if $(DZ_WRAPPER),Build $(DZ_BUILD))
export SDC_FILE             = $(DZ_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL ?= 1
# The L2 probe table keeps one line of answer data per entry (16 x 512 bits of flip-flops)
export SYNTH_MEMORY_MAX_BITS = 8192

# MACROS
# Every shape the SRAM wrappers can pick, one-port first
DZ_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_128x64 \
            fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram_512x8 fakeram7_64x28 \
            fakeram7_64x25 fakeram_64x22 fakeram7_64x21 fakeram_64x20 fakeram_32x46 \
            fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(DZ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(DZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# CORNERS
export CORNER         = WC
export CORNERS        = WC BC
export WC_LIB_FILES   = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES   = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# TIMING REPAIR
# Repair aims 50 ps past zero, because a port-to-port path repaired to zero before routing
# came out 32 ps short after detailed route
export SETUP_SLACK_MARGIN ?= 50

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55
export MACRO_PLACE_HALO  = 2 2
# A buffer that timing repair puts among the 128 tag macros of the L2 can lie farther from a
# free site than detailed placement searches by default
export DETAIL_PLACEMENT_ARGS = -max_displacement {200 40}
# Pins go on two layer pairs at one-track spacing, because the pipes and buffers pass
# line-wide data through their ports and would not fit the edge of a 40% die otherwise
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export GDS_ALLOW_EMPTY   = fake.*
