export PLATFORM      = asap7
export DESIGN_NAME   = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_NICKNAME)

# SOURCES
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(SYN_SNAPSHOT)/,$(shell cat $(SYN_SNAPSHOT)/rtl/$(or $(SYN_FILELIST),pra_inline.f))) \
                       $(wildcard $(SYN_SNAPSHOT)/syn/wrappers/*.sv) \
                       $(wildcard $(SYN_SNAPSHOT)/syn/asap7/*.sv)
export VERILOG_DEFINES = -D PRA_ASAP7_MACROS
export SDC_FILE      = $(SYN_HOME)/orfs/constraints.sdc

# SYNTHESIS
export SYNTH_ARGS    = -noabc
export ADDER_MAP_FILE =

# RAMs above 4096 bits reach the macros through pra_ram_1p and pra_ram_1r1w.
# Every other unpacked array is built from flops, because slang would
# otherwise infer a memory with one port per element for tables such as the
# LLR metric table.
export SYNTH_SLANG_ARGS = --no-implicit-memories
export SYNTH_MOCK_LARGE_MEMORIES = 0

# Yosys turns constant case tables into ROM cells and maps them to logic
# later. The largest is the reciprocal square root seed table (256 x 48 bits),
# so the memory limit is raised to it. No RAM is inferred.
export SYNTH_MEMORY_MAX_BITS = 12288

# HIERARCHY
# SYN_HIERARCHICAL = 1 keeps every module above SYNTH_MINIMUM_KEEP_SIZE for a
# report by submodule. The modules in SYN_BLACKBOXES are emptied after
# elaboration and synthesized by runs of their own.
export SYNTH_HIERARCHICAL = $(or $(SYN_HIERARCHICAL),0)
export SYN_BLACKBOXES
export SYNTH_CANONICALIZE_TCL = $(if $(strip $(SYN_BLACKBOXES)),$(SYN_HOME)/orfs/blackbox.tcl)

# MACROS
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib))
export GDS_ALLOW_EMPTY = fake.*

# The platform's 10 um halo would give a 5.9 x 11.2 um fakeram_64x22 more
# than ten times its own area. 2 um matches the halo of the platform's macro
# power grid.
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN   = 2

# PINS
# pra_ingress has 5,589 port bits, and at the default spacing of two tracks
# the edge of its die at 40 percent holds about 4,000 pins
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING REPAIR
# Hold is repaired on global route parasitics. With the extracted ones a
# data pin of a pra_asort bank macro then failed hold by 1.0 ps, so the
# repair keeps a margin.
export HOLD_SLACK_MARGIN = 10
