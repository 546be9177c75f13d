# OpenROAD flow settings shared by config_gateway.mk, config_sensor.mk and config_unit.mk
# (ASAP7): RTL file list, constraints, synthesis, corners, floorplan and placement. The including
# file sets VG_ROOT, DESIGN_NAME and the macros (ADDITIONAL_LEFS, ADDITIONAL_LIBS).
export PLATFORM = asap7

# RTL: the files of rtl/vg_tsn_mac.f, its -f lists read at every depth (rtl/psfp/psfp.f names
# rtl/psfp/psfp_gates.f), include directory rtl/include. The SRAM macros and the clock-gate cell
# come from the platform's Liberty files as black boxes.
VG_FILE_LIST := $(shell cd $(VG_ROOT) && awk 'function rd(f, l) { \
  while ((getline l < f) > 0) { \
    if (l ~ /^[ \t]*-f[ \t]/) { sub(/^[ \t]*-f[ \t]+/, "", l); sub(/[ \t]+$$/, "", l); rd(l) } \
    else if (l !~ /^[ \t]*(-|\/\/|\#|$$)/) print l } \
  close(f) } BEGIN { rd("rtl/vg_tsn_mac.f") }')
export VERILOG_FILES        = $(addprefix $(VG_ROOT)/,$(VG_FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(VG_ROOT)/rtl/include
export VERILOG_DEFINES      = -DVG_ASAP7
export SDC_FILE             = $(VG_ROOT)/syn/vg_tsn_mac.sdc

# Synthesis: slang front end, no ABC in the generic script (ABC maps the cells later), flat
# except for modules marked keep_hierarchy (the replicated enable flops; make synth also keeps
# each unit).
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     :=
export SYNTH_HIERARCHICAL = 0
# ABC's delay target: the smallest clock period of vg_tsn_mac.sdc (the PMA clocks). The flow's
# own extraction reads the first -period argument of the SDC, a Tcl variable, and gets nothing.
export ABC_CLOCK_PERIOD_IN_PS = 2482

# Corners: slow (WC) and fast (BC); the flow optimizes at WC.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement.
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55
export MACRO_PLACE_HALO  = 2 2
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
