export PLATFORM = asap7
export DESIGN_NAME = jg_top_layout
export DESIGN_NICKNAME = jg_top_layout

export SDC_FILE = $(dir $(DESIGN_CONFIG))../jg_top.sdc

# macros of the RAM wrapper
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/, \
  fakeram7_256x256.lef \
  fakeram7_64x256.lef \
  fakeram7_256x32.lef \
  fakeregfile_64x64.lef \
  fakeregfile_32x46.lef)
export ADDITIONAL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/, \
  fakeram7_256x256.lib \
  fakeram7_64x256.lib \
  fakeram7_256x32.lib \
  fakeregfile_64x64.lib \
  fakeregfile_32x46.lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
# The macros have one Liberty view, so the same files time them at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired with 20 ps in hand, because the extracted wires at the end
# leave a few picoseconds less at the fast corner than the estimates during repair.
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))post_cts.tcl

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY_LB_ADDON = 0.10
