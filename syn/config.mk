# DESIGN
# EMB_ROOT, EMB_BUILD and EMB_UNIT come from the per-run config that make synth writes.
export PLATFORM        = asap7
export DESIGN_NAME     = $(EMB_UNIT)
export DESIGN_NICKNAME = $(EMB_UNIT)

EMB_FILELIST = $(EMB_ROOT)/rtl/emb_$(EMB_BUILD).f

export VERILOG_FILES        = $(addprefix $(EMB_ROOT)/,$(shell grep -v -e '^+' -e '^\#' -e '^ *$$' $(EMB_FILELIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(EMB_ROOT)/,$(patsubst +incdir+%,%,$(shell grep '^+incdir+' $(EMB_FILELIST))))
export SDC_FILE             = $(EMB_ROOT)/syn/emb.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_DEFINES    = -D EMB_MACROS

# An array over 4,096 bits that is not behind a RAM wrapper is shrunk to one word so that the rest
# of its unit is still timed. The flow lists it in synth_mocked_memories.txt and report.py fails.
export SYNTH_MOCK_LARGE_MEMORIES = 1

# Leave full adders to ABC. The platform's adder map fixes them to FAx1 and HAxp5 cells, which
# synthesis can then neither restructure nor size.
export ADDER_MAP_FILE :=

# MACROS
EMB_MACROS = fakeram7_256x256 \
             fakeram7_64x256 \
             fakeram7_2048x39 \
             fakeram_256x128 \
             fakeram_256x64 \
             fakeregfile_128x64 \
             fakeregfile_64x64 \
             fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(EMB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(EMB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# LAYOUT
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
