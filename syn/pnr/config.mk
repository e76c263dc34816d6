# Layout of one unit from its synthesized netlist. The caller gives
# DESIGN_NAME and SYNTH_NETLIST_FILES.

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))dsd_pnr.sdc

# Macros that the RAM wrappers can pick. Their Liberty files have one corner,
# which serves at both.
pnr_macros = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 \
  fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(pnr_macros),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(pnr_macros),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 4 4
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl

# The wrappers tie every write-mask pin high. With a tie cell beside each pin
# the pin columns were too crowded to route, so the ties are placed away.
export TIE_SEPARATION = 6

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. The register file has 2,294 port bits on a small die, so pins
# may take every track of the edge, and its die is drawn at 30 % because 45 %
# leaves the edge about 200 positions short.
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY_LB_ADDON ?= 0.10
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
ifeq ($(DESIGN_NAME),dsd_regs)
export CORE_UTILIZATION = 30
endif

# Units with wide ports need more of the die's edge than one layer pair of
# a die at the usual utilisation gives: the LLR unit takes the results of
# all 16 engines (20,325 port bits with the iterative fields), and the QR
# frames pass the whole group state (12,517 to 14,493 port bits). At 30 % the
# LLR unit's edge has 17,260 positions on the two pairs, so its die is drawn
# at 18 %. Scaled from that by the square root of the cell count, the last
# QR update frame (about 17,000 cells, 13,092 port bits) would have about
# 13,000 positions at 30 %, so the QR frames are drawn at 25 %.
pnr_wide_ports = dsd_llr dsd_qr_scale dsd_qr_gram dsd_qr_solve dsd_qr_update
ifneq ($(filter $(DESIGN_NAME),$(pnr_wide_ports)),)
export CORE_UTILIZATION = 30
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
ifeq ($(DESIGN_NAME),dsd_llr)
export CORE_UTILIZATION = 18
endif
ifneq ($(filter $(DESIGN_NAME),dsd_qr_scale dsd_qr_gram dsd_qr_solve dsd_qr_update),)
export CORE_UTILIZATION = 25
endif

# The engine and the rotation are laid out whole, past the cell limit. Their
# datapaths are deep and dense, so the die is drawn a little larger to leave
# the router room.
pnr_whole_large = dsd_engine dsd_rotate
ifneq ($(filter $(DESIGN_NAME),$(pnr_whole_large)),)
export CORE_UTILIZATION = 40
endif

# Repair every end, with a small margin for hold at the fast corner
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN ?= 10

# Units whose hold repair reaches the flow's buffer limit after the tree
pnr_hold_bound = dsd_qr_scale dsd_qr_gram dsd_qr_solve dsd_qr_update
ifneq ($(filter $(DESIGN_NAME),$(pnr_hold_bound)),)
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold.tcl
endif

# Slack, wiring and DRC figures of both corners for the report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
