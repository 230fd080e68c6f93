# FLOORPLAN
# Most units have more ports than a core at 40 % utilization has room for on
# its edge (pins two tracks apart on M4 and M5, about 10 per um of die edge).
# Those get a square die sized for their pins with about 15 % to spare, and a
# core 1.08 um inside it. The four below are fixed here; for any other unit
# or block scripts/pnr.sh sizes the die from its synthesized netlist.
ifneq ($(filter lrc_regs,$(LRC_UNIT)),)
export DIE_AREA           = 0 0 129.6 129.6
export CORE_AREA          = 1.08 1.08 128.52 128.52
else ifneq ($(filter lrc_order lrc_err,$(LRC_UNIT)),)
export DIE_AREA           = 0 0 99.36 99.36
export CORE_AREA          = 1.08 1.08 98.28 98.28
else ifneq ($(filter lrc_cfg,$(LRC_UNIT)),)
export DIE_AREA           = 0 0 70.2 70.2
export CORE_AREA          = 1.08 1.08 69.12 69.12
else ifneq ($(filter lrc_tx_posted_data,$(LRC_UNIT)),)
# See POSTED DATA BLOCK below
export DIE_AREA           = 0 0 194.4 172.8
export CORE_AREA          = 1.08 1.08 193.32 171.72
else ifneq ($(LRC_DIE_SIDE),)
# Sized by scripts/pnr.sh from the port bits of the flow's synthesis, where
# they need more die edge than a core at 40 % utilization gives
export DIE_AREA           = 0 0 $(LRC_DIE_SIDE) $(LRC_DIE_SIDE)
export CORE_AREA          = 1.08 1.08 \
                            $(shell awk "BEGIN { print $(LRC_DIE_SIDE) - 1.08 }") \
                            $(shell awk "BEGIN { print $(LRC_DIE_SIDE) - 1.08 }")
else
export CORE_UTILIZATION   = 40
endif
export PLACE_DENSITY      = 0.50

# TIMING REPAIR
# Hold is repaired to 10 ps, because detailed routing adds a little delay at
# the BC corner after the last repair.
export HOLD_SLACK_MARGIN  = 10

# PORT DELAYS AND REPAIR
export PRE_CTS_TCL          = $(LRC_ROOT)/syn/layout_cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LRC_ROOT)/syn/layout_cts.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(LRC_ROOT)/syn/layout_report.tcl

# BLOCKS
# A unit of more than about 50,000 cells is laid out in two levels. Its
# largest submodules (LRC_UNIT_BLOCKS) are laid out first, each as a unit of
# its own with this config and SDC, and the unit's own logic is then placed
# and routed with their abstracts as macros. scripts/pnr.sh passes the
# finished blocks in LRC_BLOCKS.
#
# A block is laid out once, with its own default parameters, and its abstract
# serves every instance. Only submodules whose instances all take the
# defaults and that have no type parameter (which a black box cannot take)
# are listed.
LRC_UNIT_BLOCKS_lrc_axi_in      = lrc_axi_in_write lrc_axi_in_data lrc_axi_in_read
# The frame stage and the replay control of lrc_dl_tx pass signals from one
# block to another within the cycle. A block run leaves only half a cycle on
# each side of a port, so they stay in the unit's own logic.
LRC_UNIT_BLOCKS_lrc_dl_tx       = lrc_dl_tx_lines lrc_dl_tx_buffer lrc_dl_tx_insert lrc_crc32_lane
LRC_UNIT_BLOCKS_lrc_tx_tl       = lrc_tx_out_fifo lrc_tx_posted_data
LRC_UNIT_BLOCKS_lrc_rx_tl       = lrc_rx_ecrc lrc_rx_header lrc_rx_posted_ring lrc_rx_cpl_ring lrc_rx_store
LRC_UNIT_BLOCKS_lrc_tag_tracker = lrc_tag_table lrc_tag_read lrc_tag_write
LRC_UNIT_BLOCKS_lrc_axi_out     = lrc_axi_out_write_data lrc_axi_out_ar_match lrc_axi_out_aw_match \
                                  lrc_axi_out_park
LRC_UNIT_BLOCKS_lrc_dl_rx       = lrc_dl_rx_frame lrc_crc32_lane
LRC_UNIT_BLOCKS                 = $(LRC_UNIT_BLOCKS_$(LRC_UNIT))
lrc_all_blocks = $(foreach name,$(filter LRC_UNIT_BLOCKS_%,$(.VARIABLES)),$($(name)))

# A block keeps its power grid and its wires on M5 and below, so that the
# unit's M6 straps can cross it and reach its M5 power pins. The flow's
# default grid puts straps and pins on M6, which the unit's grid cannot
# connect to through the block's obstructions.
ifneq ($(filter $(LRC_UNIT),$(lrc_all_blocks)),)
export PDN_TCL            = $(LRC_ROOT)/syn/layout_pdn_block.tcl
export MAX_ROUTING_LAYER  = M5
endif

# POSTED DATA BLOCK
# lrc_tx_posted_data holds ten SRAM macros, two banks of two 256-bit and
# three 25-bit macros. Each macro has every signal pin on one side, one per
# M4 track, and blocks M1 to M4, while the block routes only up to M5. The
# banks are stacked against the left and right sides of the core with their
# pins facing the logic between them (syn/layout_posted_macros.tcl), no row
# comes within 8 um of a macro, so that its pins have room to fan out, and the
# ports are kept off the two sides that the macros cover. The die leaves a
# channel of about 110 um between the banks and about 25 um above and below
# them, with the macros and cells at 30 % of the core.
# Ports are placed four tracks apart instead of two. At two tracks the
# placer packed 208 write_data pins into 20 um of the bottom edge, and the
# hold buffers behind them left global routing congested there.
ifneq ($(filter lrc_tx_posted_data,$(LRC_UNIT)),)
export MACRO_PLACEMENT_TCL = $(LRC_ROOT)/syn/layout_posted_macros.tcl
export MACRO_ROWS_HALO_X  = 8
export PLACE_PINS_ARGS    = -exclude left:* -exclude right:* -min_distance 4 -min_distance_in_tracks
endif

ifneq ($(LRC_BLOCKS),)
lrc_abstract = $(LRC_BLOCK_HOME)/$(1)/results/asap7/$(1)/base/$(1)$(2)
export SYNTH_BLACKBOXES   = $(LRC_BLOCKS)
export SYNTH_CANONICALIZE_TCL = $(LRC_ROOT)/syn/layout_blocks.tcl
# The unit's core ring needs about 1.7 um between core and die
export PDN_TCL            = $(LRC_ROOT)/syn/layout_pdn_unit.tcl
export CORE_MARGIN        = 2.5
export ADDITIONAL_LEFS   += $(foreach block,$(LRC_BLOCKS),$(call lrc_abstract,$(block),.lef))
export WC_LIB_FILES      += $(foreach block,$(LRC_BLOCKS),$(call lrc_abstract,$(block),_WC.lib))
export BC_LIB_FILES      += $(foreach block,$(LRC_BLOCKS),$(call lrc_abstract,$(block),_BC.lib))
endif
