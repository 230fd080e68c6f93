set clk_period 1876
set clk_port [get_ports clk]
create_clock -name core_clock -period $clk_period $clk_port

# DEFAULT PORT BUDGETS
# Half a cycle is left to the logic outside on every data port
set io_max [expr $clk_period * 0.5]
set io_min 20

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# UNIT PORT BUDGETS
# The units are laid out one by one from this file, so a net between two
# units can get its own split of the cycle. The driver's output delay and the
# receiver's input delay on such a net add up to at most one cycle. The
# design being constrained is picked by its name, and the block (lrc_top)
# keeps the defaults, because its unit ports are internal nets.
#
# A net driven from a register, directly or through a gate or two, leaves its
# receiver all but the clock-to-output delay and the wire (reg_max), and the
# driver's output delay is the rest of the cycle (reg_rest).
set reg_max 375
set reg_rest [expr $clk_period - $reg_max]

# Ports are matched by their name without the bit index, because a bus
# pattern such as name[*] is not parsed by every tool that reads this file
proc lrc_ports {names} {
  set ports {}
  foreach port [concat [all_inputs] [all_outputs]] {
    set base [get_full_name $port]
    regsub {\[[0-9]+\]$} $base {} base
    if {[lsearch -exact $names $base] >= 0} {
      lappend ports $port
    }
  }
  return $ports
}

proc lrc_input_budget {names max min} {
  set ports [lrc_ports $names]
  set_input_delay -max $max -clock core_clock $ports
  set_input_delay -min $min -clock core_clock $ports
}

proc lrc_output_budget {names max min} {
  set ports [lrc_ports $names]
  set_output_delay -max $max -clock core_clock $ports
  set_output_delay -min $min -clock core_clock $ports
}

set design [current_design]

# RESET RELEASE
# The release of lrc_rst_sync reaches the rst_n port of every unit on one
# net, and the cycle is split on it as on a net between two units. The unit's
# input delay (reset_max) and the glue's output delay at a unit's rst_n pin
# (reset_rest) add up to one cycle.
set reset_max $io_max
set reset_rest [expr $clk_period - $reset_max]
if {$design eq "lrc_top"} {
  # The raw reset is asynchronous and goes only into lrc_rst_sync
  set_false_path -from [get_ports rst_n]
  # With the units as black boxes the glue is timed up to their rst_n pins.
  # Linked to the unit netlists, the pins are hierarchical and the release
  # runs on to the reset pins inside.
  foreach cell [get_cells -quiet u_*] {
    if {![get_property $cell is_hierarchical]} {
      set pin [get_pins -quiet [get_full_name $cell]/rst_n]
      if {[llength $pin] > 0} {
        set_output_delay -max $reset_rest -clock core_clock $pin
        set_output_delay -min $io_min -clock core_clock $pin
      }
    }
  }
} elseif {[llength [get_ports -quiet rst_n]] > 0} {
  set_input_delay -max $reset_max -clock core_clock [get_ports rst_n]
  set_input_delay -min $io_min -clock core_clock [get_ports rst_n]
}

# Settings leave lrc_regs from registers and change only by software. One
# register there holds the constant low bits of every window limit and drives
# 108 outputs before any buffering, so settings get a split of their own.
set settings_max 626
set settings_rest [expr $clk_period - $settings_max]
if {$design ne "lrc_regs" && $design ne "lrc_top"} {
  lrc_input_budget settings $settings_max $io_min
}

switch -exact -- $design {
  lrc_regs {
    # settings and the configuration request leave from registers, and the
    # DL state comes from one in lrc_dl_rx
    lrc_output_budget settings $settings_rest $io_min
    lrc_output_budget cfg_request $reg_rest $io_min
    lrc_input_budget dl_state $reg_max $io_min
  }
  lrc_cfg {
    # the APB request comes from a register in lrc_regs, the read data and
    # the error interrupt from registers in lrc_err and the DL state from one
    # in lrc_dl_rx, and the vendor capability request, the MSI request and
    # the error controls leave from registers
    lrc_input_budget {apb_request vsec_rdata dl_state err_interrupt} $reg_max $io_min
    lrc_output_budget {vsec_request msi_request err_control} $reg_rest $io_min
  }
  lrc_err {
    # the vendor capability request and the error controls come from
    # registers in lrc_cfg, and the read data and the error interrupt leave
    # from registers
    lrc_input_budget {vsec_request err_control} $reg_max $io_min
    lrc_output_budget {vsec_rdata err_interrupt} $reg_rest $io_min
    # the drain status is only registered here, with 662 ps to spare
    lrc_input_budget drain_status 1176 $io_min
  }
  lrc_dl_rx {
    # the stream, its verdicts, the completion lookups, the DL state, the
    # DLLP requests and the credit limits leave from registers
    lrc_output_budget {rx_valid rx_stream rx_verdict cpl_lookup dl_state dllp_request
      acknak_received tx_credit_limit} $reg_rest $io_min
  }
  lrc_dl_tx {
    # the counterparts of the lrc_dl_rx budgets above
    lrc_input_budget {dl_state dllp_request acknak_received} $reg_max $io_min
    # tlp_ready comes out of the ring room check and the frame stage take (21
    # levels), and in lrc_tx_tl it only reaches the issue stage output queue
    # (196 ps, 5 levels), so most of the cycle goes to this side
    lrc_output_budget tlp_ready 700 $io_min
  }
  lrc_rx_tl {
    # the stream and its verdicts come from the check stage registers of lrc_dl_rx
    lrc_input_budget {rx_valid rx_stream rx_verdict} $reg_max $io_min
    # cpl_match is formed in lrc_tag_tracker from its lookup register, a
    # register file read and a few compares, and takes 714 ps to the check
    # stage registers here
    lrc_input_budget cpl_match 1000 $io_min
    # The posted ring read-ready follows the write stage of the ring (1448 ps
    # here), so lrc_axi_in gets only what is left and only registers it.
    lrc_output_budget posted_ring_read_ready 400 $io_min
    # The completion ring read leaves the tracker's planner after its walk
    # flags and tag decision, about 950 ps, and the full design had 197.7 ps
    # to spare on the way into the read row register and enables of the ring
    # banks here, so 50 ps of the cycle go to the tracker.
    lrc_input_budget cpl_ring_read 988 $io_min
    # the valid of a UR or CA completion is the reject queue's head valid
    lrc_output_budget cpl_request_valid $reg_rest $io_min
    # order_idle and the completion queue count run on to receive_empty,
    # which only the glue's AND with order_idle follows and lrc_err does not
    # read, so the output keeps a budget for that gate alone
    lrc_output_budget receive_empty 100 $io_min
    # Queue heads go to lrc_order, whose pops come back in the same cycle.
    # The split follows the depth on each side: up to 826 ps to the posted
    # head, 479 ps from a pop to the queue registers here. The completion
    # head and the NP pop were moved by 100 and 50 ps after the full design
    # showed room in lrc_order.
    lrc_output_budget {posted_head_valid posted_head} 1040 $io_min
    lrc_output_budget {np_head_valid np_head np_head_stamp} 1426 $io_min
    lrc_output_budget {cpl_head_valid cpl_head cpl_head_stamp} 1276 $io_min
    lrc_input_budget posted_head_pop 1387 $io_min
    lrc_input_budget np_head_pop 1450 $io_min
    lrc_input_budget cpl_head_pop 1500 $io_min
    # the counterpart of the lrc_order budget on order_idle
    lrc_input_budget order_idle 500 $io_min
    # The arrivals leave at 1433 ps, after the ring room check, and lrc_order
    # only registers them. Their stamps come back in the next cycle from the
    # arrival register there and are written into the completion queue front
    # and the delayed RAM write through its ECC encoder.
    lrc_output_budget arrival 250 $io_min
    # the completions queued for the release lookahead leave with the arrivals
    lrc_output_budget cpl_ahead 250 $io_min
    lrc_input_budget arrival_stamp 850 $io_min
    # the late flag of the completion head compares queue registers
    lrc_output_budget cpl_head_late $reg_rest $io_min
  }
  lrc_order {
    # the counterparts of the lrc_rx_tl budgets above
    lrc_input_budget {posted_head_valid posted_head} 836 $io_min
    lrc_input_budget {np_head_valid np_head np_head_stamp} 450 $io_min
    lrc_input_budget {cpl_head_valid cpl_head cpl_head_stamp} 600 $io_min
    lrc_output_budget posted_head_pop 489 $io_min
    # write_ready of lrc_axi_in, at most 663 ps there, runs on to the pop
    lrc_input_budget write_ready 700 $io_min
    lrc_output_budget np_head_pop 426 $io_min
    lrc_output_budget cpl_head_pop 376 $io_min
    # order_idle is a few gates from the valid registers, and lrc_rx_tl runs
    # it on to receive_empty
    lrc_output_budget order_idle 1376 $io_min
    lrc_input_budget arrival 1626 $io_min
    lrc_output_budget arrival_stamp 1026 $io_min
    lrc_input_budget cpl_head_late $reg_max $io_min
  }
  lrc_tag_tracker {
    # the completion lookups come from registers in lrc_dl_rx
    lrc_input_budget cpl_lookup $reg_max $io_min
    # outbound_answered passes outbound_busy of lrc_axi_out on to the drain
    # status, which lrc_err only registers
    lrc_output_budget outbound_answered 700 $io_min
    # the completions queued in lrc_rx_tl leave with its arrivals and are only registered here
    lrc_input_budget cpl_ahead 1626 $io_min
    # the counterparts of the lrc_rx_tl budgets above
    lrc_output_budget cpl_match 876 $io_min
    lrc_output_budget cpl_ring_read 888 $io_min
    # The release comes from registers in lrc_order, and the sent and cancelled
    # tags from registers in lrc_tx_tl. Their drivers keep the default output
    # budget, which leaves the sum under one cycle.
    lrc_input_budget {cpl_release_valid cpl_release np_sent_valid np_sent_tag np_cancel_valid
      np_cancel_tag} $reg_max $io_min
    # the counterparts of the lrc_axi_out budgets below, driven from registers
    lrc_output_budget {rd_tag_valid np_tag_valid rd_take_ready read_ticket_ready park_expire} \
      1426 $io_min
    # The take information leaves lrc_axi_out from its piece registers through
    # the route select, and here runs through the held piece count into the
    # room registers and the registered room compare.
    lrc_input_budget {rd_take_info rd_take_np rd_take_phantom} 700 $io_min
    # The pieces of the next cycle's piece follow the take in lrc_axi_out and
    # are only compared with the room here and registered.
    lrc_input_budget rd_next_pieces 1276 $io_min
  }
  lrc_axi_in {
    # the counterpart of the lrc_rx_tl budget above
    lrc_input_budget posted_ring_read_ready 1476 $io_min
    # the MSI request of lrc_cfg and the read buffer request of the issue
    # stage of lrc_tx_tl leave from registers
    lrc_input_budget {msi_request read_buffer_read} $reg_max $io_min
    # the DMA completions to lrc_tx_tl leave from registers
    lrc_output_budget {dma_cpl_valid dma_cpl} $reg_rest $io_min
    # the counterpart of the lrc_order budget on write_ready
    lrc_output_budget write_ready 1176 $io_min
  }
  lrc_axi_out {
    # The tag offers, the read ticket ready and park_expire come from
    # registers in lrc_tag_tracker. A take follows its offer in the same cycle
    # and keeps the default output budget, which leaves 488 ps for the take
    # here.
    lrc_input_budget {rd_tag_valid np_tag_valid rd_take_ready read_ticket_ready park_expire} \
      450 $io_min
    # the counterparts of the lrc_tag_tracker budgets on the take information
    # and the pieces of the next cycle's piece
    lrc_output_budget {rd_take_info rd_take_np rd_take_phantom} 1176 $io_min
    lrc_output_budget rd_next_pieces 600 $io_min
    # the posted TLPs leave from the send stage registers
    lrc_output_budget {p_valid p_tlp} $reg_rest $io_min
    # The NP TLP is picked among the read, reissue and park registers in about
    # 600 ps, and the head check of lrc_tx_tl needs the rest of the cycle.
    lrc_output_budget np_tlp 1176 $io_min
    # p_ready takes the send stage, the next run and the fill buffer and
    # spare beat enables here (about 950 ps), and lrc_tx_tl forms it from its
    # drain register and queue room in about 430 ps
    lrc_input_budget p_ready 550 $io_min
  }
  lrc_tx_tl {
    # the counterpart of the lrc_axi_out budget on p_ready
    lrc_output_budget p_ready 1326 $io_min
    # the posted TLPs come from the send stage registers of lrc_axi_out
    lrc_input_budget {p_valid p_tlp} $reg_max $io_min
    # the counterpart of the lrc_axi_out budget on np_tlp
    lrc_input_budget np_tlp 700 $io_min
    # the read buffer request leaves from the issue stage registers
    lrc_output_budget read_buffer_read $reg_rest $io_min
    # the DL state and the credit limits come from registers in lrc_dl_rx, the
    # DMA completions from registers in lrc_axi_in, and the valid of a UR or CA
    # completion from the reject queue of lrc_rx_tl
    lrc_input_budget {dl_state tx_credit_limit dma_cpl_valid dma_cpl cpl_request_valid} \
      $reg_max $io_min
    # the counterpart of the lrc_dl_tx budget on tlp_ready
    lrc_input_budget tlp_ready 1176 $io_min
  }
}
