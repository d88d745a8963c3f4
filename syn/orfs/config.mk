export PLATFORM      = asap7
export DESIGN_NAME   = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_NICKNAME)

# SOURCES
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(SYN_SNAPSHOT)/,$(shell cat $(SYN_SNAPSHOT)/rtl/$(or $(SYN_FILELIST),pra_inline.f))) \
                       $(wildcard $(SYN_SNAPSHOT)/syn/wrappers/*.sv)
export SDC_FILE      = $(SYN_HOME)/orfs/constraints.sdc

# SYNTHESIS
export SYNTH_ARGS    = -noabc
export ADDER_MAP_FILE =
export SYNTH_MEMORY_MAX_BITS = $(or $(SYN_MEMORY_MAX_BITS),4096)

# The RAM wrappers are behavioral, so no array reaches a macro yet. With
# SYN_MOCK_RAMS = 1 every array past SYNTH_MEMORY_MAX_BITS is cut to one row
# and listed in synth_mocked_memories.txt, which keeps the logic around it
# timed but leaves the array out of the area.
export SYNTH_MOCK_LARGE_MEMORIES = $(SYN_MOCK_RAMS)

# MACROS
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib))
export GDS_ALLOW_EMPTY = fake.*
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
