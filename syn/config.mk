# ============================================================================
# config.mk : OpenROAD flow settings for every Normanton-TM build
# ============================================================================
# syn.mk sets NMT_ROOT, NMT_TOP, NMT_FLIST and NMT_PARAMS on the command line,
# so one configuration serves the top-level builds and the unit builds. The
# project Makefile also reads every syn/*.mk, and there NMT_TOP is empty, so
# the settings are skipped.
ifneq ($(NMT_TOP),)

export PLATFORM    = asap7
export DESIGN_NAME = $(NMT_TOP)

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# File lists hold paths from the repository root and may nest with -f.
NMT_FLIST_WORDS := $(shell cd $(NMT_ROOT) && awk ' \
  function expand(name,    line, word, count) { \
    while ((getline line < name) > 0) { \
      count = split(line, word, " "); \
      if (count == 0 || word[1] ~ /^(\/\/|\#)/) continue; \
      if (word[1] == "-f") expand(word[2]); else print word[1]; \
    } \
    close(name); \
  } \
  BEGIN { expand(ARGV[1]); exit }' $(NMT_FLIST))

export VERILOG_FILES        = $(addprefix $(NMT_ROOT)/,$(filter-out +%,$(NMT_FLIST_WORDS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(NMT_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(NMT_FLIST_WORDS))))
export VERILOG_DEFINES      = -D NMT_ASAP7_MACROS $(addprefix -D ,$(patsubst +define+%,%,$(filter +define+%,$(NMT_FLIST_WORDS))))
export VERILOG_TOP_PARAMS   = $(NMT_PARAMS)
export SDC_FILE             = $(NMT_ROOT)/syn/constraints.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Unit tops keep their interface ports, which slang flattens into plain ports.
# Unpacked arrays are not collected as memories, because the arrays outside
# nmt_ram_1r1w are pipeline registers and would otherwise fail the flow's
# memory size check. Every RAM sits behind that wrapper, which maps arrays
# over 4,096 bits to macros.
export SYNTH_SLANG_ARGS   = --allow-toplevel-iface-ports --no-implicit-memories

# Row-wide cells are cut into slices before synthesis (syn/canonicalize.tcl).
export SYNTH_CANONICALIZE_TCL = $(NMT_ROOT)/syn/canonicalize.tcl

# An empty adder map keeps the platform's full and half adder cells out of the
# netlist, so adders map to plain gates around the Kogge-Stone carry unit.
export ADDER_MAP_FILE :=

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
# nmt_ram_1r1w tiles every array over 4,096 bits with these 1R1W register
# files. Each macro ships one Liberty view, which is used at both corners.
NMT_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(NMT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(NMT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# ----------------------------------------------------------------------------
# Clock tree repair
# ----------------------------------------------------------------------------
# The repair after the clock tree runs in syn/cts_repair.tcl, which allows
# the hold buffers that the input ports of a unit build need.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(NMT_ROOT)/syn/cts_repair.tcl

endif
