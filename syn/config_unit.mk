# OpenROAD flow settings of one unit of the sensor-port configuration, laid out as its own block
# out of context (ASAP7). Used by make pnr for every block; VG_BLOCK names the unit (pwr, txq,
# tsel, txmm, txfr, pcs_tx, pcs_rx, rxra, rxmac, rxcls, psfp, tsu, stats), whose top module is
# vg_<unit> with the parameters that vg_tsn_mac_sensor passes to it, or a sub-unit block
# (fec_dec_align, fec_dec_syn, fec_dec_trap, fec_dec_lock, fec_dec_out: the BASE-R FEC
# decoder's stages inside pcs_rx, which is past one layout run), whose module vg_<block> takes
# no parameter and whose clock port the unit section of vg_tsn_mac.sdc names.
# VG_ROOT is the repository (or a copy of it); the flow writes under WORK_HOME.
export VG_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))..)
ifeq ($(strip $(VG_BLOCK)),)
  $(error VG_BLOCK is not set: name the unit to lay out)
endif
export VG_BLOCK

export DESIGN_NAME     = vg_$(VG_BLOCK)
export DESIGN_NICKNAME = vg_$(VG_BLOCK)

include $(VG_ROOT)/syn/config_common.mk

# Unit parameters: the names vg_tsn_mac passes to each unit, as <unit parameter> or as
# <unit parameter>=<configuration name> where the two differ; the values are the sensor port's,
# read from rtl/include/vg_cfg_sensor.vh (VG_SP_<configuration name>), and BUILT_WINDOWS of the
# power unit from its instance in rtl/top/vg_tsn_mac.v. Units not listed (tsu) take no
# parameter there. A name without a value in the include stops the flow.
VG_PARAMS_pwr    = HOST_DW NUM_CLASSES TX_BUF_BYTES RX_BUF_BYTES GCL_ENTRIES NUM_CBS HAS_25G
VG_PARAMS_txq    = HOST_DW NUM_CLASSES TX_BUF_BYTES
VG_PARAMS_tsel   = NUM_CLASSES GCL_ENTRIES NUM_CBS HAS_25G
VG_PARAMS_txmm   = NUM_CLASSES
VG_PARAMS_txfr   = NUM_CLASSES
VG_PARAMS_pcs_tx = HAS_FEC
VG_PARAMS_pcs_rx = HAS_FEC
VG_PARAMS_rxra   = HAS_25G
VG_PARAMS_rxmac  = NUM_CLASSES
VG_PARAMS_rxcls  = HOST_DW NUM_CLASSES RX_BUF_BYTES HAS_25G
VG_PARAMS_psfp   = SID_ENTRIES=PSFP_SID_ENTRIES FILTERS=PSFP_FILTERS GATES=PSFP_GATES \
  GCL_ENTRIES=PSFP_GCL_ENTRIES METERS=PSFP_METERS
VG_PARAMS_stats  = NUM_CLASSES PSFP_FILTERS
vg_sp_value = $(shell sed -n 's/^localparam integer VG_SP_$(1) *= *\([0-9]*\);.*/\1/p' \
  $(VG_ROOT)/rtl/include/vg_cfg_sensor.vh)
# vg_param <entry>: "<unit parameter> <value>" of one VG_PARAMS_<unit> entry.
vg_param = $(firstword $(subst =, ,$(1))) $(call vg_sp_value,$(lastword $(subst =, ,$(1))))
VG_PARAM_LIST := $(foreach p,$(VG_PARAMS_$(VG_BLOCK)),$(call vg_param,$(p)))
ifneq ($(words $(VG_PARAM_LIST)),$(words $(VG_PARAMS_$(VG_BLOCK)) $(VG_PARAMS_$(VG_BLOCK))))
  $(error $(VG_BLOCK): a parameter of "$(VG_PARAMS_$(VG_BLOCK))" has no value in vg_cfg_sensor.vh)
endif
VG_BUILT_WINDOWS := $(shell sed -n 's/.*[.]BUILT_WINDOWS *(\([0-9]*.h[0-9a-fA-F]*\)).*/\1/p' \
  $(VG_ROOT)/rtl/top/vg_tsn_mac.v)
export VERILOG_TOP_PARAMS = $(VG_PARAM_LIST) \
  $(if $(filter pwr,$(VG_BLOCK)),BUILT_WINDOWS $(VG_BUILT_WINDOWS))

# Macros of the sensor port: TX and RX packet buffers (fakeram_256x128, in txq and rxcls) and the
# statistics counters (fakeregfile_128x64, in stats); a block without them ignores the list.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# Floorplan: VG_CORE_UTILIZATION may be set per run (40, as config_common.mk, unless given).
VG_CORE_UTILIZATION ?= 40
export CORE_UTILIZATION = $(VG_CORE_UTILIZATION)
