# The caller sets TIC_ROOT (repository), TIC_FILELIST, TIC_TOP and TIC_NAME.
export PLATFORM = asap7
export DESIGN_NAME = $(TIC_TOP)
export DESIGN_NICKNAME = $(TIC_NAME)

# SOURCES
# A file list holds source paths relative to the repository, nested lists (-f) and defines.
tic_read = $(foreach item,$(shell sed -e 's://.*$$::' -e 's:^[[:space:]]*-f[[:space:]]*:-f=:' $(1)),$(if $(filter -f=%,$(item)),$(call tic_read,$(TIC_ROOT)/$(patsubst -f=%,%,$(item))),$(item)))
TIC_ITEMS := $(call tic_read,$(TIC_FILELIST))

export SYNTH_HDL_FRONTEND = slang
# Identical instance bodies are elaborated once and share one module. Without this the slang front
# end gives every lane a module of its own, which hierarchical synthesis then maps once per lane.
export SYNTH_SLANG_ARGS = --disable-instance-caching=false
export VERILOG_FILES = $(addprefix $(TIC_ROOT)/,$(filter %.sv %.v,$(TIC_ITEMS)))
export VERILOG_DEFINES = -D TIC_ASAP7_MACROS $(patsubst +define+%,-D %,$(filter +define+%,$(TIC_ITEMS)))
export SDC_FILE = $(TIC_ROOT)/syn/constraints.sdc

# SYNTHESIS
# The flow's own abc run maps the gates to the library, so the generic abc step inside synth is
# skipped to save run time.
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
TIC_MACROS = fakeram7_256x256 fakeram_256x128 fakeram7_256x34 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(TIC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TIC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
