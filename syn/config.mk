# Eburonia-BC OpenROAD flow setup

EBC_TREE ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
EBC_BUILD ?= default

export PLATFORM = asap7
export DESIGN_NAME = ebc_top
export DESIGN_NICKNAME = ebc_$(EBC_BUILD)

# Expand the build's file list, nested lists included
EBC_FLIST := $(shell cd $(EBC_TREE) && awk 'function expand(name, line) { \
  while ((getline line < name) > 0) { \
    if (line ~ /^-f /) expand(substr(line, 4)); else if (line != "") print line } \
  close(name) } BEGIN { expand("rtl/ebc_$(EBC_BUILD).f") }')

export VERILOG_FILES = $(addprefix $(EBC_TREE)/,$(filter %.sv,$(EBC_FLIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(EBC_TREE)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(EBC_FLIST))))
export VERILOG_TOP_PARAMS = $(subst =, ,$(patsubst -G%,%,$(filter -G%,$(EBC_FLIST))))
export VERILOG_DEFINES = -D EBC_MACROS
export SDC_FILE = $(EBC_TREE)/syn/constraint.sdc

# Map one module at a time, because a flat mapping of the reduced build ran out of memory
export SYNTH_HIERARCHICAL ?= 1

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --unroll-limit=100000
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(EBC_TREE)/syn/canonicalize.tcl

# Every macro that the RAM tiling can pick
EBC_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
  fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(EBC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(EBC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The fakeram macros have no layout
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Map adders generically, not to the platform's full-adder cells
export ADDER_MAP_FILE =

export MACRO_PLACE_HALO = 2 2
