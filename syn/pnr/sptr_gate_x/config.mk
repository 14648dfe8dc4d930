export PLATFORM        = asap7
export DESIGN_NAME     = sptr_gate_x
export DESIGN_NICKNAME = sptr_gate_x

# The Gate's tables at 64 entries, and 512 handles. The free-handle list is the narrowest
# handle table (15 bits), so 512 handles is the least count at which it is tiled from RAM
# macros and not built as flops. The netlist comes from synthesis at these sizes.
export VERILOG_TOP_PARAMS = INSTR_AW 6 ACCT_AW 6 ISSUER_AW 6 HANDLE_AW 9

export SDC_FILE = $(DESIGN_DIR)/../sptr_gate_x.sdc

# RAM MACROS
# Every macro the RAM wrappers can pick, so other table sizes need no change here.
PNR_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 \
             fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# REPORTS
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/../corner_report.tcl
