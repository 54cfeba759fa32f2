# OpenROAD flow configuration of one layout block on ASAP7
# The block comes from the environment (set by make pnr). Without it the
# configuration is the reduced build of aln_top.
ALN_PNR_TOP ?= aln_top
ALN_PNR_NAME ?= aln_top_reduced
ALN_PNR_FILELIST ?= rtl/aln_reduced.f
ALN_PNR_DEFINES ?= -DALN_REDUCED
ALN_PNR_PARAMS ?=

export PLATFORM = asap7
export DESIGN_NAME = $(ALN_PNR_TOP)
export DESIGN_NICKNAME = $(ALN_PNR_NAME)

# Sources
# The RAM wrapper is swapped for its layout build, which places large RAMs
# as register-file macros.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = $(ALN_PNR_DEFINES)
export VERILOG_TOP_PARAMS = $(ALN_PNR_PARAMS)
export VERILOG_FILES = $(shell sed -e '/^+define/d' -e '/aln_ram_1r1w\.sv/d' \
  -e 's#^#$(ALN_ROOT)/#' $(ALN_ROOT)/$(ALN_PNR_FILELIST)) \
  $(ALN_ROOT)/syn/layout/aln_ram_1r1w.sv $(ALN_ROOT)/syn/layout/fakeregfile_128x64.v
export SDC_FILE = $(ALN_ROOT)/syn/constraint.sdc

# Macros
# Arrays written outside the RAM wrapper stay flops, as they are in synthesis
# (the five 2,048-bit cell buffers of aln_lrx at full size, for example).
export SYNTH_MEMORY_MAX_BITS = 65536
# The platform's model of the macro puts a 50 ps hold on every input, above
# the worst entry of a library flop's table (32 ps for DFFHQNx1 at the fast
# corner). make pnr therefore passes copies with the hold table of DFFHQNx1 at
# each corner (layout/macro_hold.py), and without them the platform's model is
# used.
ALN_MACRO_LIB_WC ?= $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
ALN_MACRO_LIB_BC ?= $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(ALN_MACRO_LIB_WC)
# The macro's 212 pins sit on one long edge. A halo of 10 um across that
# edge leaves a channel of 20 um between neighbouring macros for the pins to
# escape, where the flow's 2 um packed them 4 um apart.
export MACRO_PLACE_HALO ?= 10 4
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ALN_MACRO_LIB_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ALN_MACRO_LIB_BC)
export ADDER_MAP_FILE :=

# Floorplan
# make pnr sets the utilization of each block from its pin count.
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# Hold repair aims 20 ps past zero, because the first aln_reach layout
# repaired to zero on estimated wires and ended at -2.4 ps at the fast corner
# after extraction. The value is a round margin, not derived.
export HOLD_SLACK_MARGIN ?= 20

# Reports
# Clock tree synthesis keeps its database from before timing repair, which
# make pnr-hold reads.
export CTS_SNAPSHOTS = 1
export POST_FINAL_REPORT_TCL = $(ALN_ROOT)/syn/layout/corners.tcl
