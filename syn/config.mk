# OpenROAD flow configuration for the reduced build of aln_top on ASAP7
export PLATFORM = asap7
export DESIGN_NAME = aln_top
export DESIGN_NICKNAME = aln_top_reduced

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -DALN_REDUCED
export VERILOG_FILES = $(shell sed -e '/^+define/d' -e 's#^#$(ALN_ROOT)/#' $(ALN_ROOT)/rtl/aln_reduced.f)
export SDC_FILE = $(ALN_ROOT)/syn/constraint.sdc

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
