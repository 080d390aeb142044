export DESIGN_NAME = pmd_top
export PLATFORM = asap7

# NETLIST AND CONSTRAINTS
# The make include passes the synthesis netlist as SYNTH_NETLIST_FILES.
export SDC_FILE = $(dir $(DESIGN_CONFIG))pmd_top.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x28.lef \
  $(PLATFORM_DIR)/lef/fakeram_32x46.lef \
  $(PLATFORM_DIR)/lef/fakeram_64x20.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib \
  $(LIB_DIR)/fakeram7_64x28.lib \
  $(LIB_DIR)/fakeram_32x46.lib \
  $(LIB_DIR)/fakeram_64x20.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The macros are placed in columns by a script instead of the macro placer, whose positions left
# the router unable to reach the register-file pins cleanly.
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))pnr_macros.tcl

# CORNERS
# The macro libraries have a single corner, so both corners read the same ones.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The core is given by its corners, because the macro columns need a known height. 318.6 um
# holds nine register files a column, so the 108 of them fill 12 columns and the small RAMs
# share one more. At eight a column the four left over pushed the small RAMs into a second
# shared column and an eighth channel. The width sets the channels between the columns
# (8.640 um here). The cells fill only the channels and the free part of the shared column, so
# the target density is well above the platform's.
export DIE_AREA = 0 0 193.86 320.76
export CORE_AREA = 1.08 1.08 192.78 319.68
export PLACE_DENSITY = 0.80

# REPORTS
export POST_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))pnr_grt.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_signoff.tcl
