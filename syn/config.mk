# =============================================================================
# config.mk : ORFS design configuration of one unit
# =============================================================================

export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT)

export VERILOG_FILES    = $(EU_FILES)
export VERILOG_DEFINES  = -DEU_ASAP7_MACROS $(if $(LAYOUT_Z),-DEU_LAYOUT_Z=$(LAYOUT_Z))
export SDC_FILE         = $(EU_ROOT)/syn/constraint.sdc

# Parameters of the instance a unit stands for, and the modules it keeps as
# black boxes, both set by the assembled-top flow
export VERILOG_TOP_PARAMS = $(EU_PARAMS)
export SYNTH_BLACKBOXES   = $(EU_BLACKBOXES)

# Most units take interface ports, which slang rejects on a top module by default
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   = --allow-toplevel-iface-ports
export SYNTH_ARGS         = -noabc

# The speed script spent over five minutes in ABC on eu_precheck, a tenth of
# eu_bf, so every unit is mapped with the area script
export ABC_AREA = 1

# Modules above the platform's keep size keep their boundary and get an ABC
# run of their own, which keeps ABC within memory on eu_bf and eu_ms. The slang
# front end makes one module an instance, so each instance is mapped apart.
# Constants still cross the kept boundaries.
export SYNTH_HIERARCHICAL = 1
export SYNTH_OPT_HIER     = 1

# -----------------------------------------------------------------------------
# Macros and corners
# -----------------------------------------------------------------------------
EU_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
            fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
            fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach m,$(EU_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(EU_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export ADDER_MAP_FILE   :=

export SYNTH_CANONICALIZE_TCL = $(EU_ROOT)/syn/rom.tcl
