Verification
============

The block is verified at the top level in cocotb against the reference model
described in the reference model document. ``dv/top/lrc_tb_top.sv`` flattens
the bus structs of ``lrc_top`` to plain signals, and the testbench drives
them:

.. list-table::
   :header-rows: 1

   * - Port
     - Driven by
   * - ``s_axi_*``
     - cocotbext-axi ``AxiMaster``, with strobe masks for writes with gaps and
       pause generators on every channel (fixed seeds)
   * - ``m_axi_*``
     - ``HostMemory``: sparse memory with backpressure on every channel, a
       programmable B delay and read latency, and writes of different IDs made
       visible in random order
   * - ``apb_*``
     - ``ApbMaster``, register names from ``sw/include/lrc_regs.h``
   * - ``link_tx_*``, ``link_rx_*``
     - ``LinkModel`` through ``LinkDriver``, with the device tree of
       cocotbext-pcie behind ``AdapterPort``
   * - ``link_up``, ``link_state``
     - ``LtssmCore``, obeying the retrain, hot reset and disable requests

Every test applies reset before the first clock edge, runs with assertions on
and random initial state, and guards each step with a cycle watchdog. Every
test ends with the common checks: no link protocol error, no unknown
``link_tx_valid``, no ordering violation on the manager port, no response
without a request, and, in every test that waits for its traffic to finish,
every subordinate request answered.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - What runs
   * - ``.venv/bin/python -m pytest -q dv/env/tests dv/model/tests``
     - Self-tests of the environment without the design (about 20 s)
   * - ``.venv/bin/python -m pytest -q -n 4 dv/top``
     - Top-level tests; the design is compiled once into ``build/top``

Environment self-tests
----------------------

The environment is tested without the design first, so that a top-level
failure points at the block and not at the testbench.

.. list-table::
   :header-rows: 1

   * - Test file
     - Checks
   * - ``test_link_packets.py``
     - LCRC against the CRC-32 check value and ``zlib``, DLLP CRC and packing
       against cocotbext-pcie, framing, beat packing with at most two starts
       and two stops, placement of three headers in one beat
   * - ``test_link_model.py``
     - Two link models back to back: FC initialization, exactly-once delivery
       with corruption, duplicates and nullified TLPs each way, sequence wrap
       past 4096, replay timer, credit gating, posted passing a blocked
       non-posted request, over-advertisement and credit overrun detected,
       link down, ACKs withheld until 2047 TLPs are open, more than 2047
       unacknowledged reported, NAK delay, a TLP rejected by its slot in a
       beat, a chosen stop slot corrupted
   * - ``test_ltssm.py``
     - Training, disable at reset, retrain, hot reset, surprise down, slow
       disable
   * - ``test_regs.py``
     - Register header parser, and the project header evaluates
   * - ``test_env_sim.py``
     - In simulation without the design: a cocotbext-pcie root complex
       enumerates a switch through two adapters and two link models, the ECAM
       enumerator matches its peer, and memory traffic survives 2 % corruption
   * - ``dv/model/tests/test_model.py``
     - Window and ECAM decode, TLP rules, completion checks, the AXI burst of
       a posted write, advertised credits and Max_Payload_Size Supported of
       both configurations and of other posted ring sizes, every scoreboard
       on small scripted scenarios

Top-level tests
---------------

Cover points are named ``cp_*``. Each one is an event that its test provokes
on purpose and then checks. ``make coverage`` counts them from the cover
properties of ``dv/top/lrc_cover.sv`` and from the records that the link and
random tests write, and fails when one has no hit in its own test, as the
coverage notes describe.

.. list-table::
   :header-rows: 1
   :widths: 22 40 22 16

   * - Test
     - Checks
     - Cover points
     - Covers
   * - ``bring_up``
     - Ready and valid outputs low in reset, disable request asserted after
       reset, FC init values P 127/2044, NP 127/16, Cpl infinite, DL_Active,
       ID and link status registers
     - ``cp_reset_quiet``, ``cp_fc_init``
     - DR-10
   * - ``fc_init2_link_up_to_dl_active``
     - A device model that leaves FC_INIT2 only on InitFC2 of P, NP and Cpl,
       with UPDATEFC_PERIOD at its default. Link up to DL_Active on the root
       port (``LINK_STATUS``) and on the device, each within 256 cycles (two
       InitFC set intervals), then traffic both ways
     - none
     - flow control initialization
   * - ``window_miss``
     - DECERR without a TLP for a hole and for a disabled window
     - ``cp_decerr_read``, ``cp_decerr_write``
     - outbound port rules
   * - ``ecam_local_and_device``
     - Own configuration space through ECAM and APB, Type 0 to the device,
       all-ones without a TLP elsewhere
     - ``cp_ecam_local``, ``cp_ecam_type0``, ``cp_ecam_none``
     - configuration space
   * - ``enumerate_endpoint``, ``enumerate_switch``
     - Depth-first ECAM enumeration equals the cocotbext-pcie root complex
       enumerating the same tree
     - ``cp_ecam_type1``
     - requirements, verification
   * - ``mmio_sizes_alignments``
     - Writes and reads of 22 sizes at 7 alignments to 32-bit and 64-bit
       BARs: bytes at the device, TLP rules, read data
     - ``cp_mwr32``, ``cp_mwr64``, ``cp_first_last_be``
     - outbound path
   * - ``mmio_splits``
     - Splits at MPS 128 and 256 and at 4 KB, reads per 128-byte block
     - ``cp_split_mps``, ``cp_split_4k``
     - outbound path
   * - ``mmio_strobe_gaps``
     - Only strobed bytes written, for sparse and regular gaps
     - ``cp_strobe_gap``
     - outbound path
   * - ``mmio_write_then_read_same_address``
     - A read after a write to the same address returns the written data
     - ``cp_raw_same_address``
     - interface, where requests meet
   * - ``mmio_backpressure_each_channel``
     - Each subordinate channel held 3,000 cycles in turn, then random
       backpressure: no deadlock, every request answered
     - ``cp_hold_aw`` .. ``cp_hold_r``
     - deadlock freedom
   * - ``latency_ar_to_tlp``
     - ARVALID to the first beat of its MRd for 64-byte reads offered more
       than 256 cycles after the previous AR, 148 cycles after a read that has
       been answered, and 21 to 251 cycles after a read whose completion the
       device holds. The AR channel, the NP queue and ``link_tx`` are
       otherwise idle, a read that meets a DLLP on ``link_tx`` is repeated,
       and the data of every read is checked
     - ``cp_latency_ar``
     - latency target
   * - ``dma_writes_sizes_alignments``
     - Device writes of 16 sizes at 7 alignments: exact bytes in host memory,
       no 4 KB crossing, one AXI ID, arrival order
     - ``cp_dma_write``
     - inbound path
   * - ``dma_reads_sizes_alignments``
     - Device reads of 15 sizes at 7 alignments at MPS 128 and 256:
       completions checked by the model, AXI reads within 256 bytes
     - ``cp_rcb_split``, ``cp_read_256``
     - inbound path, DR-14
   * - ``dma_write_then_read_same_address``
     - A device read after a device write returns the written data, AR after B
     - ``cp_ar_after_b``
     - ordering
   * - ``cpl_held_until_posted_b``
     - R of a CPU read held while device writes before its completion have no
       B, released by B, passed with RO
     - ``cp_cpl_wait_b``, ``cp_cpl_ro``
     - ordering
   * - ``msi_intx_behind_writes``
     - DMA write, Assert_INTA, completion, MSI, Deassert_INTA, each after the
       B it must follow
     - ``cp_intx_assert``, ``cp_intx_deassert``, ``cp_msi``
     - DR-11
   * - ``dma_backpressure_each_channel``
     - Each manager channel held in turn: no deadlock, and posted writes
       complete while AR or R is held
     - ``cp_posted_past_read``
     - deadlock freedom
   * - ``strict_posted_with_reordering_host``
     - Strict mode against a host that reorders writes of different IDs: each
       AW after the previous B
     - ``cp_strict``
     - DR-12
   * - ``latency_cpl_to_r``
     - End beat of the last completion of a read on ``link_rx`` to its first
       RVALID with RREADY high, for reads of 4, 32, 64, 128 and 256 bytes.
       Each case has a read on ID 0 and a younger one on ID 1 outstanding.
       The device completes the older first in half of the cases and the
       younger first in the other half, and the other read once the first
       has been answered. A filler read ahead of each pair places its first
       completion at every DW offset of a ring line, on even and odd lines,
       counting the DW-packed completion ring from zero at link reset
     - ``cp_latency_cpl``
     - latency target
   * - ``throughput_transmit``, ``throughput_receive``
     - 256-byte writes with 64-bit addresses over 8,000 cycles, ACKs and
       credits returned after 1 us. In the receive test the link model acts
       on the root port's ACK and UpdateFC DLLPs 1 us after they leave
     - ``cp_rate_tx``, ``cp_rate_rx``
     - throughput target
   * - ``throughput_transmit_64b``, ``throughput_transmit_128b``
     - Back-to-back CPU writes of 64 and 128 bytes with every strobe and
       64-bit addresses, one AW per write, AW and W offered every cycle and
       BREADY high, link model as in ``throughput_transmit``. Payload bytes
       and AWs per cycle over 8,000 cycles (reported). Every MWr is checked
       byte by byte against the reference model and in AW order, and a
       cycle in the window with AWVALID or WVALID low fails the test
     - none
     - transmit rate of short writes
   * - ``throughput_dma_read``
     - 512-byte device reads against 1 us memory latency at MPS 128 and 256
       (reported)
     - ``cp_read_slots``
     - DR-9, DR-14
   * - ``error_recovery``
     - 1 TLP in 500 corrupted each way: CPU writes exactly once and in AW
       order, device writes intact, throughput against clean
     - ``cp_nak_sent``, ``cp_nak_received``
     - error recovery target
   * - ``posted_stream_link_stalls_256b``, ``posted_stream_link_stalls_64b``
       (``dv/top/test_top_boundaries.py``)
     - 1,200 CPU writes of 256 bytes or 3,000 of 64 bytes with 64-bit
       addresses, AW and W offered in every cycle, device ACKs and credits
       back after 40 cycles. ``link_tx_ready`` is held low from a fixed seed
       for 1 to 6 cycles or for 150 to 300 cycles, which backs the W path up
       until WREADY falls. While the block holds 2 KB or more of taken W data
       that has not reached the device, every cycle with ``link_tx_ready``
       high must carry a beat. Every MWr against the reference model and in
       AW order, no logged error
     - none
     - throughput target, transmit posted data at full
   * - ``posted_stream_replay_link_stalls``
     - As the 256-byte stream with 700 writes and every 61st TLP rejected once
       by the device, so that NAKs and replays meet the stalls. Bytes and AW
       order as above. Idle ready cycles are reported only, because a replay
       restart idles the link and no figure limits that
     - none
     - replay protocol under backpressure
   * - ``receive_line_rate_64b``
     - 1,500 device writes of 64 bytes with 64-bit addresses queued at once
       and sent at line rate, the host always ready. The device must never
       wait for posted credit. Every write once at the host with its bytes,
       and once the traffic drains the device sees the advertised 127/2044
       posted and 127/16 non-posted credits free again
     - none
     - flow control, receive rate
   * - ``receive_queue_full_small_writes``
     - 2,400 device writes of 4 to 64 bytes with 32-bit and 64-bit headers
       mixed, at line rate, against a host that holds AW, W and B in turn for
       250 to 450 cycles and drops AWREADY and WREADY at random. At the end of
       every AW hold the device must be out of posted credit with at least the
       127 advertised headers inside the block. Every write once, in arrival
       order, with its bytes, no logged error, and the credits free again as
       above
     - none
     - flow control, receive header queues at full
   * - ``ordering_behind_late_b_sweep``
     - 63 cases of a 64-byte device write followed back to back by an MSI,
       the completion of a CPU read, an INTx change and a device read of the
       written bytes, with W held 0, 2 or 7 cycles after the write's AW and
       its B late by every delay from 0 to 20 cycles. The MSI AW, the first R
       beat, the INTx change and the AR must each follow the write's B, and
       the read must return the written bytes
     - none
     - ordering
   * - ``disable_request_cut_points``
     - Six software triggers in mid-traffic at different phases, with CPU
       writes on ``link_tx`` and on ``link_rx`` a device write or read every
       third cycle and the completions of twelve held CPU reads. After the
       rise of ``link_disable_req`` no TLP may start on ``link_tx`` past the
       24th cycle with ``link_tx_ready`` high, and no TLP ending on
       ``link_rx`` more than 2 cycles after the rise may write to AXI, issue
       an AXI read or complete a CPU read with OKAY. Release and retrain
       between rounds
     - none
     - link control
   * - ``bus_master_enable_boundary``
     - A device write or read every cycle while the Command register clears
       and sets Bus Master Enable three times. A TLP ending more than 20
       cycles after a change must follow the new value and one ending more
       than 20 cycles before it the old value. A refused read gets a UR
       completion and a taken one its data, and only Unsupported Request is
       logged
     - none
     - interface, where requests meet
   * - ``msi_window_boundary``
     - MSI_LIMIT_LO widened by 4 KB and narrowed again four times each, at
       four phases of a stream that alternates plain device writes with
       writes to the added 4 KB, with B 60 cycles late. A write handled as
       MSI is the one whose AW waits for the B of the write before it. A
       write ending after the register write completes must get the class of
       the new window and one ending 16 or more cycles before it that of the
       old window in the reference model, and every write reaches the host
       once with its data
     - none
     - interface, where requests meet
   * - ``r_rate_interleaved_completions``
     - After a 60-byte read, three 4 KB reads on IDs 0 to 2 answered in
       64-byte completions taken in turn, with RREADY high. R from the first
       RVALID to the last beat carries at least 48 B per cycle, data checked
     - none
     - DR-46, throughput target
   * - ``r_back_to_back_releases_aligned``, ``r_back_to_back_releases_unaligned``
     - A 4 KB read answered in 64 completions of 64 bytes sent back to back,
       with the ring on a line boundary or 15 DWs into a line. After the first
       beat R carries one beat per cycle, and the last completion reaches
       RVALID within 12 cycles
     - none
     - DR-47, DR-48, throughput and latency targets
   * - ``latency_cpl_to_r_split``
     - As ``latency_cpl_to_r`` for reads of 100, 128, 200 and 256 bytes, with
       each tag of the pair answered in completions cut at every 64-byte
       boundary
     - none
     - DR-47, latency target
   * - ``r_rate_after_unaligned_completion``, ``r_rate_after_aligned_completion``
     - A 4 KB read on one ID with RREADY high, timed from its first RVALID to
       its last R beat, after a read of 60 bytes in DW beats on the same ID that
       leaves the completion ring 15 DWs into a line, and after a 64-byte read
       that leaves it on a line boundary. The device answers at once, and the
       end of its last completion is logged beside the first RVALID. The data of
       both reads is checked
     - none
     - throughput target
   * - ``reset_mid_traffic``
     - Reset pin with the link up and traffic, APB and AXI access in the first
       cycle after reset, partner taken down and retrained, traffic again
     - ``cp_reset_link_up``
     - DR-4
   * - ``containment_err_fatal``
     - ERR_FATAL with 12 reads outstanding: disable request, SLVERR all-ones
       within timeout plus 64, new requests answered without a TLP, early
       release refused, release and retrain
     - ``cp_contain_message``, ``cp_release_refused``
     - containment target, DR-18
   * - ``dr1_posted_ring_full_with_bad_tlps``
     - AW held until the posted ring is full, then duplicates, corrupted and
       nullified TLPs, host memory intact. A second round at MPS 512 leaves
       the ring 16 bytes short of full with AW and W held and sends
       duplicates, a corrupted and nullified TLPs. Every write reaches the
       host exactly once and the bad TLPs never do
     - ``cp_ring_full_bad_tlp``
     - DR-1
   * - ``dr2_ecc_double_bit_each_ram``
     - Double-bit injection per RAM: no corrupted byte on the link or at the
       host, uncorrectable status followed by containment
     - ``cp_ecc_ram0`` .. ``cp_ecc_ram5``
     - DR-2
   * - ``dr3_np_credits_withheld_past_timeout``
     - NP credits withheld past the timeout: the reads are answered, none
       reaches the link later, new reads get right data and unique tags
     - ``cp_cancel_queued``
     - DR-3
   * - ``dr5_hot_reset_with_requests_outstanding``
     - Hot reset with RREADY low and device reads outstanding: one answer
       each, retrain, traffic
     - ``cp_hot_reset_drain``
     - DR-5
   * - ``dr6_three_headers_in_one_beat``
     - A straddling header and two starts in one beat, all 27 class mixes
     - ``cp_three_headers``
     - DR-6
   * - ``dr7_timeout_storm_answer_bound``
     - 32 reads of mixed sizes to a dead device, each answered within its
       acceptance plus timeout plus 64
     - ``cp_timeout_storm``
     - DR-7
   * - ``dr8_small_reads_completions_two_per_beat``
     - 256 reads of 4 bytes, completions two per beat in random tag order
     - ``cp_two_cpl_per_beat``
     - DR-8
   * - ``dr13_config_write_with_tags_exhausted``
     - Tags held with RREADY low, an ECAM write, then MMIO writes that must
       get their B
     - ``cp_np_write_parked``
     - DR-13
   * - ``dr15_posted_credit_withheld``
     - Posted credits withheld: blocked writes answered through containment
       (the P queue head timer fires first), each of the 400 writes within
       its AW plus timeout plus 64
     - none
     - DR-15
   * - ``dr15_aw_deadline_w_refused``
     - Posted credits withheld until the block refuses the offered W data of
       a write past its timeout: disable request and SLVERR within its paused
       bound, no MWr on the link, new requests answered without a TLP,
       release and traffic. Every write and read before the release, also the
       write made before the stall, is answered within its AW or AR plus
       timeout plus 64, plus its paused cycles for a write
     - ``cp_aw_deadline``
     - DR-15
   * - ``dr15_aw_deadline_head_moving``
     - Posted credits returned one TLP per 700 cycles and a 4 KB write behind
       the full W path: every write answered within its AW plus timeout plus
       64, containment, release and traffic
     - ``cp_aw_deadline``
     - DR-15
   * - ``dr16_late_completion_after_timeout``
     - A late completion never answers the next read of the same address
     - ``cp_late_completion``
     - DR-16
   * - ``dr19_completion_behind_cpu_write_with_ido``
     - With IDO enabled, a DMA read completion waits behind CPU writes
       stalled for credit
     - ``cp_ido_completion``
     - DR-19
   * - ``replay_nak_during_replay``
     - ACKs withheld while 120 writes of 256 bytes go out, three root port
       TLPs rejected so that NAKs reach a running replay, a device TLP and its
       replay copy sent with a bad LCRC. Write bytes and AW order against the
       model, device writes once and in order
     - ``cp_nak_during_replay``, ``cp_bad_replay_copy``
     - replay protocol, error recovery
   * - ``replay_lcrc_error_second_tlp_of_beat``
     - Device TLPs bad in the second or first slot of a beat, after a
       straddling TLP, and in the middle of three headers. Root port TLPs
       rejected when they end second or first in a beat. Exactly once and in
       order both ways
     - ``cp_lcrc_second_of_beat``, ``cp_lcrc_first_of_beat``,
       ``cp_lcrc_after_straddle``, ``cp_lcrc_three_headers``,
       ``cp_reject_second_of_beat``, ``cp_reject_first_of_beat``
     - replay protocol, DR-6
   * - ``replay_sequence_wrap_full_outstanding``
     - 5,600 CPU reads of 4 bytes with ACKs withheld twice until the root port
       stalls, the second time across the wrap at 4096. Every read once and
       OKAY with the device's data, never more than 2047 unacknowledged
     - ``cp_outstanding_limit``, ``cp_seq_wrap_open``, ``cp_rx_seq_wrap``
     - outstanding TLP limit
   * - ``surprise_down_mid_traffic``
     - Unrequested link down during CPU and DMA traffic. Every request
       answered within acceptance plus timeout plus 64, Surprise Down logged
       first, ``err_fatal``, containment, release, link back, traffic correct
     - ``cp_surprise_down``, ``cp_surprise_down_contained``
     - containment target
   * - ``containment_slow_ltssm``
     - ERR_FATAL in mid-traffic with an LTSSM that takes 3,000 cycles to
       reach Disabled and 2,400 to return. Releases refused until the link is
       down, then accepted, and the link trains again
     - ``cp_release_refused_link_up``, ``cp_slow_disable``,
       ``cp_slow_retrain``
     - DR-18
   * - ``reset_pin_first_cycle``, ``hot_reset_first_cycle``,
       ``link_down_first_cycle``, ``release_first_cycle``
     - Each reset alone in mid-traffic, then an AXI read in the first cycle
       after it ends and an APB read with it. Windows and logs kept by the
       in-band resets and cleared by the pin, traffic correct afterwards
     - ``cp_first_cycle_pin``, ``cp_first_cycle_hot_reset``,
       ``cp_first_cycle_link_down``, ``cp_first_cycle_release``,
       ``cp_log_kept``
     - resets, DR-4, DR-5
   * - ``contain_split_read_err_fatal``
     - A 512-byte read leaves as four MRd of 128 bytes with their own tags,
       and RREADY is high one cycle in eight. ERR_FATAL arrives in two rounds
       with a release between them, once the device has completed two tags
       and once it has completed all four and R has taken the first beat.
       The eight beats arrive once and in order with one RLAST, OKAY beats
       carry the device's bytes, every beat after the first failed one is
       SLVERR with all-ones data, completions sent once the disable request
       is up never reach R, and the burst ends within its AR plus timeout
       plus 64. The LTSSM takes 300 cycles to disable the link, so those
       completions reach the pins. In the second round the burst must be
       under way and unfinished when the disable request rises
     - none
     - containment, where requests meet
   * - ``contain_split_read_ring_ecc``
     - As the second round above, with a double-bit injection into the
       completion ring just before the last tag's completion, which is sent
       60 cycles ahead of the other three. The damaged line holds the last
       beats and is read back after the clean beats of the other tags, and
       the burst must be under way and unfinished when the disable request
       rises. ECC_STATUS(3) UNCORRECTABLE and CAUSE_FATAL are set
     - none
     - containment, DR-2
   * - ``contain_split_read_cpl_at_trigger``
     - As the first round above, in two rounds with a release between them.
       After two tags have completed, the third tag's completion ends in the
       same beat as ERR_FATAL, then on ``link_rx`` in the detection cycle of
       ERR_FATAL (its end beat plus 7). Only the fourth tag's completion
       follows the disable request
     - none
     - containment, where requests meet
   * - ``write_deadline_4k_smallest_timeout``
     - Timeout from Device Control 2 value 1h (39,975 cycles, the smallest
       range) with CPL_TIMEOUT zero, posted credits returned one TLP per 9,327
       cycles, and a 4 KB write behind the full W path. Every write is
       answered within its AW plus timeout plus 64, at least one through
       containment, with CAUSE_DEADLINE
     - none
     - DR-15, answer bound
   * - ``parked_np_write_tags_quarantined``
     - STORM_THRESHOLD 0, so neither a storm nor the quarantine limit
       contains the port. Eight configuration writes to a device that never
       answers time out within their AW plus timeout plus 64 and quarantine
       the eight non-posted write tags. An
       ECAM write and an I/O write then get SLVERR within their AW plus
       timeout plus 64, and no CfgWr or IOWr reaches the link in the two
       timeouts that follow
     - none
     - DR-13, answer bound
   * - ``timeout_answer_bound_single_beat_reads``
     - STORM_THRESHOLD 0. Thirty-two 64-byte reads on their own IDs to a
       device that never answers, accepted on consecutive cycles with RREADY
       high. Every read gets SLVERR with all-ones data within its AR plus
       timeout plus 64
     - none
     - DR-7, answer bound
   * - ``trigger_latency_err_fatal`` ..
       ``trigger_latency_posted_progress``
     - Each containment trigger alone, with a 64-byte read that the device
       never answers and a four-byte device write every other cycle from
       before detection until 400 cycles after the disable request, and an
       LTSSM that takes 300 cycles to disable the link. The disable request must rise within 16 cycles
       of detection, the read gets SLVERR with all-ones data, the cause bit is
       set, and no device write reaches the host after one that was dropped.
       Each test prints ``contain_<trigger>_disable`` (target at most 16),
       ``contain_<trigger>_drop`` (end beat of the first device write that
       never reaches the host) and ``contain_<trigger>_slverr`` (first cycle
       the read's SLVERR is presented), all counted from detection.
       Detection is defined at the ports:

       - ``err_fatal``: the end beat of ERR_FATAL on ``link_rx`` plus 7
         cycles, the receive stages of ``lrc_dl_rx`` and ``lrc_rx_tl`` in the
         latency budget
       - ``uncorrectable``: the W handshake of a 64-byte CPU write whose line
         in the transmit posted data RAM was damaged by ECC_INJECT DOUBLE,
         the earliest cycle that line can be read
       - ``storm``: AR of the last of eight reads held in the NP queue for
         credit, plus the timeout. Those reads are cancelled, so no tag is
         quarantined
       - ``quarantine``: AR of the last of eight reads to a device that never
         answers, plus the timeout, with the reads 400 cycles apart and
         STORM_WINDOW 200
       - ``surprise_down``: the first edge that samples ``link_up`` low
       - ``write_deadline``: AW of a 4 KB write whose W data the block
         refuses (posted credits withheld), plus the timeout and the cycles
         in which the host held W back before it was offered. This test also fails when the write or the read is
         answered later than its AW or AR plus timeout plus 64
       - ``posted_progress``: B of the write that heads the P queue after
         the device's posted credits are used up, plus the timeout

       No drop figure is printed for surprise down, because no TLP can
       arrive once the link is down
     - none
     - containment target
   * - ``trigger_latency_storm_queued``,
       ``trigger_latency_quarantine_queued``, and the same with ``_slow``
     - The storm and quarantine triggers as above, with 40 one-beat reads
       accepted ahead of the read whose timeout completes the trigger. The
       device completes them 200 cycles before detection, and from then
       until 100 cycles after it RREADY is held low, or high one cycle in 32
       in the ``_slow`` tests, so that at least 32 answers wait ahead of the
       timed-out reads at detection. For the storm the device advertises 40
       NP header credits, which the queued reads use up. For the quarantine
       limit seven dead reads time out with R free first, and the eighth is
       accepted after the queued reads. Detection is the AR handshake of the
       read whose timeout completes the trigger plus the timeout, whatever
       the state of R. The figures print as ``contain_storm_queued_*`` and
       the like. Every read is answered within its AR plus timeout plus 64
       plus the cycles RREADY was low after its AR, with one answer on its
       own ID. Timed-out reads get SLVERR with all-ones, queued reads the
       device's bytes or SLVERR with all-ones
     - none
     - containment target, answer bound
   * - ``write_deadline_aw_in_decode_s11`` .. ``_s37``
     - Timeout from Device Control 2 value 1h (39,975 cycles). Posted
       credits are withheld until the block refuses W data, and a write of
       one to four beats is then followed by two 4 KB writes, one of 256
       beats of 16 bytes and one of 64 full beats. The seed draws the short
       write, the gap after its AW and the order of the long ones. The
       disable request rises within 16 cycles of the first deadline computed
       from the AW and W logs, every write gets exactly one B within its AW
       plus timeout plus 64 plus its paused cycles, and CAUSE_DEADLINE is
       set without CAUSE_FATAL
     - none
     - DR-15, answer bound
   * - ``timeout_storm_s61`` .. ``timeout_storm_s64``
     - STORM_THRESHOLD 0, with a timeout of 3,000, 1,024, 3,000 or 2,000
       cycles and one to four AXI IDs, so that reads queue on each ID. 120 to
       200 reads of 4 bytes to 4 KB are issued in bursts with RREADY high.
       The device answers each 128-byte tag soon, in the last 200 cycles
       before the read's AR plus the timeout, or 200 to 1,500 cycles after
       it, and one read can mix the three. Every read must be answered
       within its AR plus timeout plus 64, less any cycles with RREADY low. A
       read with a tag that missed the timeout gets SLVERR, and one whose
       tags all completed within half the timeout gets the device's bytes.
       SLVERR bytes are the device's or all-ones, and all-ones for a tag
       answered after the response. Each seed prints
       ``timeout_storm_s<seed>_past_timeout``
     - none
     - answer bound
   * - ``younger_burst_before_expiry_s71`` .. ``_s73``
     - Timeout 3,000 and STORM_THRESHOLD 0. A one-beat read on ID 1 is
       answered 13 to 40 cycles before its AR plus the timeout, and a 4 KB
       read of 256 16-byte beats on ID 2, accepted after it, gets its data 80
       to 190 cycles before that, in 64-byte or 128-byte completions, drawn
       per seed. Both reads are answered within their AR plus timeout plus 64,
       with the response that the read answer model allows
     - none
     - DR-45, answer bound
   * - ``younger_burst_contained_before_expiry_s71`` .. ``_s73``
     - As above with the one-beat read never answered and ERR_FATAL detected
       12 to 130 cycles before its AR plus the timeout, after the 4 KB read's
       data is in. The drain answers both within the bound, the one-beat read
       with SLVERR and all-ones, the 4 KB read with device bytes up to its
       first SLVERR beat, and CAUSE_MESSAGE is set
     - none
     - DR-45, containment, answer bound
   * - ``short_read_before_older_expiry``
     - Timeout 3,000. Reads of 64 bytes and 1 KB on their own IDs complete 5
       to 1,200 cycles before a dead read's AR plus the timeout, and 64-byte
       reads halfway between the expiries of six dead reads 200 cycles apart.
       A read whose burst ends before every dead read still waiting can expire,
       with R free, gets its first RVALID within 12 cycles of its completion.
       Every answer meets the bound
     - none
     - DR-49, latency target, answer bound
   * - ``timeout_storm_interleaved_s81`` .. ``_s83``
     - Timeout 2,000. A 60-byte read leaves the completion ring 15 DWs into a
       line, then three 4 KB reads are answered 415 to 470 cycles before the
       first one's AR plus the timeout in 64-byte completions taken in turn,
       and a read of 4 to 1,024 bytes to a dead device is accepted behind them.
       Every read is answered within its AR plus timeout plus 64
     - none
     - DR-46, answer bound
   * - ``completion_between_report_and_tag_timeout``
     - Timeout 1,024. One read of 1,024 bytes (eight tags) at a time gets
       seven completions at once and the last one a chosen number of cycles
       after its AR. A search finds the last delay that still returns the
       data, and every delay from two below it is then tried until eight in
       a row are discarded. Each read gets exactly one response: the data
       with no timeout report, or SLVERR with CPL_TIMEOUT set and
       UNEXPECTED_CPL set only when the completion was discarded. At least
       one completion must land between the timeout report and its tag's
       timeout (SLVERR without the unexpected log), the three outcomes must
       follow in that order as the delay grows, and every tag freed that way
       must be used again
     - none
     - where requests meet
   * - ``partial_read_at_deadline``
     - Timeout 3,000 and STORM_THRESHOLD 0. Reads of 4,032 bytes (4 KB less
       half a block) and one of 3,520 bytes on IDs 0 to 3, 200 cycles apart,
       to a range the device never answers, hold all but 24 or 28 of the 248
       read tags and leave ring room for a 4 KB read. A 4 KB read on ID
       8 to a range that the device answers at once then takes the rest and
       waits for more tags until its expiry. Every read gets SLVERR with all-ones within its AR plus
       timeout plus 64. CPL_TIMEOUT must be clear just before the earliest
       expiry that the read answer model allows and set 16 cycles after the
       AR plus the timeout, so each read is reported once and in its own
       window. No MRd of the 4 KB read may leave after its answer. The late
       completions, sent once every read is answered, set UNEXPECTED_CPL.
       Eight reads of 4,032 bytes then hold all 248 read tags at once, each tag seen,
       and return the device's bytes
     - none
     - answer bound, completion timeout
   * - ``partial_read_deadline_sweep``
     - As ``partial_read_at_deadline``, with the 4 KB read's own MRds
       answered 40, 12 or 4 cycles before its expiry (its AR plus the timeout
       less 72), at it, or 4, 12 or 40 cycles after it, each with 24 and with
       28 tags left. The 4 KB read gets SLVERR on every beat each time
     - none
     - answer bound, completion timeout
   * - ``partial_read_deadline_sweep_rready``
     - As ``partial_read_deadline_sweep`` at 12 cycles before the expiry, at
       it and 12 cycles after it, with RREADY low 40 % of cycles. The bound
       leaves out the cycles with RREADY low
     - none
     - answer bound, completion timeout
   * - ``partial_read_freed_before_deadline``
     - As ``partial_read_at_deadline``, with the dead reads answered after
       their own timeouts but before the 4 KB read's expiry. Each gets its
       completions 20 cycles after its AR plus the timeout, with 25 and with
       24 tags left, and in a third round all of them arrive in one train
       that starts 850 cycles before that expiry. The 4 KB read can then take
       its remaining tags, and it must return the device's bytes with OKAY
       and no timeout report
     - none
     - answer bound, completion timeout
   * - ``release_held_at_containment``
     - Four 512-byte reads on IDs 0 to 3, answered in 64-byte completions taken
       in turn, with RREADY low half the time. Read 0 and half of read 1 are
       completed ahead of a device write whose B the host holds, the rest
       behind it, then ERR_FATAL. Every beat fed by a completion behind the
       write is SLVERR with all-ones, the others the device's bytes until
       the first SLVERR, each read answered once within the bound. After the
       release the same IDs read fresh data
     - none
     - containment, where requests meet
   * - ``release_held_at_link_down``
     - As ``release_held_at_containment`` with the link going down instead of
       ERR_FATAL
     - none
     - containment, resets
   * - ``release_stream_at_containment``
     - 64 one-DW reads on 64 IDs completed two per link beat in random order,
       with ERR_FATAL sent after half of them and RREADY low 40 % of cycles.
       Each read answered once, SLVERR with all-ones when its completion ends
       after the disable request, and the same IDs read fresh data after the
       release
     - none
     - containment, where requests meet
   * - ``release_two_per_beat_s91`` .. ``_s94``
     - 160 reads of one or two DWs on ten IDs in rounds of 40, with RREADY low
       20 to 60 % of cycles. Each round's completions are sent at once in
       random tag order, two per link beat, one round waits whole behind
       RREADY held low, and in ``_s94`` 2 % of the device's TLPs are
       corrupted, nullified copies or duplicates. Every read answered once,
       in AR order per ID, with the device's bytes and within the bound
     - none
     - DR-8, ordering, error recovery
   * - ``release_behind_posted_writes_s97``, ``_s98``
     - Three rounds of twelve reads of 4 to 512 bytes on their own IDs, whose
       64-byte completions come in random tag order with a device write
       before one in four, and the host's B delayed 60 to 400 cycles. Every
       read gets the device's bytes within the bound, and every R beat
       follows the B of each write that the completions feeding it arrived
       behind
     - none
     - ordering
   * - ``release_back_to_back_s95``, ``_s96``
     - 64 one-DW reads on 64 IDs, completed two per link beat in random order,
       first with RREADY high and then low 30 or 50 % of cycles. R is never
       idle while a read whose last completion ended 12 or more cycles before
       waits, so it carries one beat in every cycle with RREADY high, and the
       first beat comes within 12 cycles. Expected failures (KI-89)
     - none
     - throughput, latency target
   * - ``release_late_completion_at_expiry``
     - Timeout 1,024. A one-DW read completed in every cycle from 44 before
       to 4 after its AR plus the timeout, with a healthy read's completion in
       the same link beat. Each read answered once, SLVERR for a completion
       that ends at or past AR plus the timeout, OKAY only without
       CPL_TIMEOUT and UNEXPECTED_CPL, SLVERR only with CPL_TIMEOUT, and the
       outcomes in the order data, accepted, discarded. Then 256 reads cycle
       the read tags with fresh data, and every tag of a late read is taken
       again
     - none
     - where requests meet, answer bound
   * - ``answer_stress_s101`` .. ``_s106``
     - Timeout 1,024 and STORM_THRESHOLD 0. Twelve or sixteen overlapping
       rounds of CPU reads of 4 bytes to 4 KB on 16 shared IDs, with narrow
       and full beats. Each tag is answered soon, within 12 cycles of the
       point where its completion reaches the release at the read's expiry,
       after the timeout, or never (at most 10 tags per seed). A tag is
       answered whole or split at 64 bytes, and the completions of different
       tags go out in random order. Cluster rounds put reads of up to 64
       bytes on their own IDs at their expiry a few cycles apart, while seven
       4 KB reads hold the other read tags, and more reads wait for the tags
       that the races free. Device writes go ahead of some early completions with the host's
       B delayed 30 to 300 cycles, RREADY is low up to 30 % of cycles with
       holds of up to 250 cycles, and in ``_s104`` and ``_s106`` ERR_FATAL
       arrives at a random time in the last round, followed by a round after
       the release. Every read gets one response per beat with the bytes or
       SLVERR that the read answer model allows, taking a completion that
       waits for a B as arriving at that B. No burst turns SLVERR outside a
       drain, every read is answered within its AR plus timeout plus 64 less
       the cycles with RREADY low, every OKAY beat follows the B of each write
       that its completions arrived behind, R bursts never interleave, and a
       read tag is never seen in a new MRd before every completion of its
       last MRd has ended on ``link_rx`` or the link was reset. Each seed
       prints ``answer_stress_s<seed>_past_timeout``. The planted bugs below
       the table show which of these checks catch a fault
     - none
     - answer bound, ordering, where requests meet
   * - ``write_deadline_w_held_by_host``
     - The host holds the W data of a write for twice the timeout, with two
       writes on other IDs accepted behind it, one of 4 KB in 16-byte beats.
       Every write gets OKAY after its last W beat within its paused bound,
       with no disable request, CONTAIN_STATUS and ERR_STATUS clear and the
       data at the device
     - none
     - DR-58, answer bound
   * - ``wrap_write_page_end``, ``wrap_write_narrow_page_end``
     - WRAP writes whose wrap region ends at a 4 KB page end and that do not
       start at the region base (16 beats of 64 bytes, and eight bursts of 2
       to 16 beats of 4 to 64 bytes). Every MWr address and payload against
       the model, B OKAY, no error and no containment
     - none
     - DR-54, WRAP bursts
   * - ``wrap_read_page_end_32b``, ``_8b``, ``_256b``
     - WRAP reads from 0xFF4, 0xFFC and 0xF80 of a page whose region ends at
       the page end, completed by the device. Every beat OKAY with the device
       bytes of its address, ERR_STATUS clear, no containment
     - none
     - DR-55, WRAP bursts
   * - ``late_w_data_single_beat``, ``late_w_data_second_beat``
     - At a timeout of 1,024 a write's W data, or its second beat, is offered
       3,000 cycles late. B OKAY after the data, the MWr on the link, no
       disable request, CONTAIN_STATUS and ERR_STATUS clear
     - none
     - DR-58
   * - ``write_deadline_w_offered_credits_trickled``
     - W data offered and refused behind posted credits returned one TLP per
       300 cycles. Containment with CAUSE_DEADLINE within 16 cycles of the
       oldest unanswered write's deadline, every write within its bound
     - none
     - DR-58, answer bound
   * - ``sparse_write_64_beats_smallest_timeout``,
       ``sparse_write_256_beats_smallest_timeout``,
       ``sparse_write_64_beats_timeout_4096``
     - One 4 KB INCR write with WSTRB 0x5555... on every beat, in 64 beats
       of 64 bytes or 256 beats of 16 bytes, W offered in every cycle,
       BREADY high, at a timeout of 1,024 (4,096 for the last). The device
       returns posted credits 40 cycles after each MWr. 1,024 one-DW MWrs
       with byte enables 0101b carry the model's bytes, B is OKAY within the
       write answer bound of the reference model, no disable request, and
       CONTAIN_STATUS and ERR_STATUS stay clear
     - none
     - DR-15, answer bound
   * - ``reduced_random_strobe_writes_s121`` .. ``_s123``
     - ``LRC_FORMAL_CONFIG``, timeout 1,024, posted credits as above. 24
       writes of 25 to 30 full beats on IDs 0 to 2, most beats with random
       strobes and some full or empty, issued in groups of one to three
       among 16 reads on ID 3. Every write's MWrs carry the model's bytes, no
       beat needs more MWrs than it has DWs with an enabled byte, every B is
       OKAY within the write answer bound, every read returns the device's
       bytes, and there is no disable request and no logged error
     - none
     - DR-15, answer bound, configuration
   * - ``sparse_write_credits_stop``, ``sparse_write_credits_stop_late``
     - One 4 KB INCR write of 64 beats with WSTRB 0x5555..., W offered in
       every cycle and BREADY high, at a timeout of 1,024. The device returns
       posted credits 40 cycles after each MWr, and keeps every credit once
       those already granted last to about MWr 200 or 900 of the 1,024.
       B is SLVERR through containment with CAUSE_DEADLINE or CAUSE_FATAL and
       no other cause, and leaves within the AW handshake plus the timeout
       plus 64 plus the cycles without WVALID before the last W handshake.
       The MWrs that left carry the model's bytes. Each prints
       ``<test>_b_past_timeout``. Expected failures (KI-126)
     - none
     - DR-15, answer bound
   * - ``dense_write_credits_stop``
     - As above with a 4 KB write of 256 full 16-byte beats, one MWr each,
       and the credits lasting to about MWr 128. Containment has
       CAUSE_DEADLINE, and B is SLVERR within the same bound
     - none
     - DR-15, answer bound
   * - ``cpl_timeout_readback``, ``timeout_ceiling_disable``,
       ``_ffff0000``, ``_ffffffff``, ``_80000000``, ``_disable_range_1``,
       ``_disable_range_a``
     - CPL_TIMEOUT reads back as the register map stores it for writes of 1
       to 0xFFFFFFFF. With Timeout Disable, CPL_TIMEOUT 0xFFFF0000,
       0xFFFFFFFF or 0x80000000, or Device Control 2 0x11 or 0x1A, a read
       answered 300 cycles after its MRd returns OKAY with its data and no
       CPL_TIMEOUT is logged
     - none
     - DR-56, completion timeout
   * - ``posted_b_at_trigger_d20``, ``_d40``, ``_d60``
     - Six posted writes with BREADY low and two posted header credits, then
       a software trigger, with BREADY raised 20, 40 or 60 cycles after the
       disable request. A B presented before the drain keeps its response,
       every other write gets SLVERR, and no further MWr reaches the link
     - none
     - DR-59, where requests meet
   * - ``crs_visible_vendor_id``, ``crs_hidden_vendor_id``,
       ``crs_visible_other_bytes``
     - With CRS Software Visibility Enable and CRS on every try, 4-byte and
       2-byte Vendor ID reads return 0001h with all-ones above it, OKAY. With
       the enable clear, or for reads of byte 2, byte 3 or offset 8, all-ones
       OKAY after exactly CRS_RETRY re-issues
     - none
     - DR-60, configuration space
   * - ``rx_overflow_posted``, ``rx_overflow_np_reads``
     - 200 MWr of 1 to 8 bytes, or 200 MRd, past the 127 header credits of
       their class, with receiver overflow non-fatal and AWREADY or ARREADY
       held. RX_OVERFLOW logged, no containment, exactly the TLPs beyond the
       credits dropped (the base specification's receiver overflow check on
       the credits the device model saw), every other TLP delivered once, in
       order, with its data
     - none
     - DR-57, flow control
   * - ``serr_enable_poisoned_write``, ``serr_enable_correctable_unreported``
     - Command 0x0107 with every Device Control reporting enable and Root
       Control clear. A poisoned MWr gives ROOT_ERR_STATUS 0x24 with the root
       port's own ID as the uncorrectable source. A bad LCRC is logged with
       ROOT_ERR_STATUS clear, and is reported only once Correctable Reporting
       Enable is set
     - none
     - DR-61, error reporting
   * - ``reduced_initfc_fits_buffers``, ``reduced_device_reads``,
       ``reduced_device_writes``, ``reduced_cpu_reads``
     - The top level built with ``LRC_FORMAL_CONFIG``. InitFC credits fit the
       header queues, the posted data credits follow the model's rule and
       cover Max_Payload_Size Supported, 60 device reads of 256 bytes and
       200 device writes of 4 bytes within the advertised credits are each
       handled once and in order, and forty CPU reads of 64 bytes and 1 KB
       in turn, which go round the completion ring more than twice, return
       the device's data, with no assertion
     - none
     - DR-62, configuration
   * - ``test_config_rules_slang``, ``test_config_rules_verilator``
       (``dv/top/test_config_rules.py``)
     - ``lrc_top`` elaborated through ``lrc_lint_formal`` with
       ``LRC_FORMAL_CONFIG``, then with one size rule broken at a time (30
       read tags, a 4 KB completion ring, a 64-entry completion queue, 49
       non-posted tags) and with the old sizes of 8 tags, a 1 KB ring and 8
       queue entries. 48 non-posted tags pass. slang passes the passing cases
       and stops on every other with exactly the message of each broken rule,
       and Verilator stops on the old sizes with all three
     - none
     - DR-66, DR-67, DR-73, configuration
   * - ``reduced_cpl_queue_six_reads``
     - ``LRC_FORMAL_CONFIG``. A 64-byte device write whose B the host gives
       1,500 cycles after its AW, and 20 cycles later six 128-byte reads
       (LEN 1, SIZE 6) on IDs 0 to 3 at 128-byte-aligned addresses. The
       device answers each MRd 100 cycles later in two completions split at
       the 64-byte RCB, so all twelve wait behind the write. Every read
       returns the device's bytes with OKAY after the write's B, each MRd
       covers one 128-byte block exactly once, and no assertion fires
     - none
     - configuration, ordering
   * - ``reduced_cpl_queue_every_read_tag``
     - As ``reduced_cpl_queue_six_reads`` with as many reads as the
       configuration has read tags (``num_tags`` less ``np_write_tags``), at
       least six, so that two completions of every read tag wait at once
     - none
     - DR-66, configuration, ordering
   * - ``reduced_read_thirteen_beats``
     - ``LRC_FORMAL_CONFIG``, CPL_TIMEOUT 20,000. One 832-byte read (LEN 12,
       SIZE 6) on ID 0 whose MRds the device answers at once. Seven MRds
       leave (six of 128 bytes and one of 64), and the read returns the
       device's bytes with OKAY and no assertion
     - none
     - configuration, completion timeout
   * - ``reduced_read_4kb``
     - As ``reduced_read_thirteen_beats`` with a 4 KB read (LEN 63), which
       takes 32 MRds of 128 bytes
     - none
     - configuration, completion timeout
   * - ``reduced_read_thirteen_beats_slow_device``
     - As ``reduced_read_thirteen_beats`` with every MRd answered 2,000
       cycles after it reaches the device
     - none
     - configuration, completion timeout
   * - ``reduced_4kb_reads_every_id``
     - ``LRC_FORMAL_CONFIG``, CPL_TIMEOUT 20,000. The host holds the B of a
       device write while a 4 KB read on each of the four AXI IDs issues
       MRds, which the device answers 100 cycles later in completions split
       at the 64-byte RCB. The B is released only once the device has
       answered the MRds of as many whole reads as the read tags and the
       completion ring's reservation per read allow and no further MRd
       comes, and no read may have been answered before.
       Every read then returns the device's bytes with OKAY after the B,
       every 128-byte block is read exactly once, and no assertion fires
     - none
     - configuration, ordering
   * - ``posted_ring_lap_default``
     - MPS 4,096. A 4-byte device write with every B within 10 cycles, then
       writes of 16 bytes, seven of 4,096 bytes, one of 4,048 bytes and one
       of 16 bytes, 4 KB aligned and sent back to back as the credits allow,
       with every B 3,000 cycles after the write's last W beat. Once all are
       answered, an 8-byte write with B at once and the same writes again,
       so that the second lap starts at another posted ring position.
       Each AXI write has the address, beat count, bytes and strobes that the
       model gives for its MWr, exactly once and in order, with ERR_STATUS
       and CONTAIN_STATUS clear and no disable request
     - none
     - inbound path, flow control
   * - ``posted_ring_random_s91``, ``_s92``, ``_s94``
     - ``LRC_FORMAL_CONFIG``, MPS 512. 120 device writes of 1 to 512 bytes
       at random alignments, queued at once and sent as the credits allow,
       with each B 0 to 200 cycles after the write's last W beat. The same
       checks as ``posted_ring_lap_default``
     - none
     - configuration, inbound path, flow control
   * - ``payload_supported_reduced``, ``payload_supported_default``
     - Device Capabilities and the posted InitFC against the model, and the
       advertised posted data credits cover the Max_Payload_Size Supported
       that Device Capabilities reports. With Device Control MPS set to that
       size, eight writes (``LRC_FORMAL_CONFIG``) or four writes (default) of
       that size reach the host within 20,000 cycles, with the same checks
       as ``posted_ring_lap_default``
     - none
     - configuration, flow control
   * - ``link_down_mid_tlp``, ``link_down_cut_first_beat``,
       ``link_down_cut_middle_beat``, ``link_down_cut_before_last_beat``
     - Surprise down while a 256-byte device write is on ``link_rx``, cut
       after its first, a middle or its second-last beat, then drain, release
       and traffic. No assertion, the cut write never at the host, writes
       complete before the down unchanged, writes after the link is back
       delivered exactly once
     - none
     - DR-63, link down drain
   * - ``refused_fixed_read_256``
     - At a timeout of 4,000, a FIXED read of 256 beats of 64 bytes to a live
       device. SLVERR with all-ones on every beat, no TLP on the link, a
       128-byte read on the same ID after it returns the device's bytes, no
       error and no containment
     - none
     - DR-68, outbound port rules
   * - ``refused_bursts_and_limits``
     - FIXED reads and writes of 17 beats, INCR reads and writes across a
       4 KB boundary, reads and writes of burst type 3, WRAP reads and writes
       from addresses off their beat size and reads and writes of 128-byte
       beats get SLVERR without a TLP, with the answers from the reference
       model. FIXED bursts of 16 beats, INCR bursts that end at the last byte
       of a page and a WRAP read of 4-byte beats from an aligned address reach
       the device with their data. A read on the same ID after each burst
       returns the device's bytes
     - none
     - DR-68, outbound port rules
   * - ``fixed_reads_dead_device``
     - Timeout 3,000, STORM_THRESHOLD 0, RREADY high and a device that never
       answers. Fifteen FIXED reads of 16 beats of 64 bytes at window offset
       0x40 plus 4 KB times their number, on IDs 1, 2 and 3 in turn, with
       their ARs offered back to back, then a 4 KB INCR read on ID 0. Every
       beat is SLVERR with all-ones, and every read is answered within its AR
       plus timeout plus 64, or the bound of an older read of its ID. Prints
       ``fixed_reads_dead_device_r_past_timeout``
     - none
     - answer bound, outbound port rules
   * - ``one_beat_piece_reads_dead_device``
     - As ``fixed_reads_dead_device`` with 100 INCR reads of two 64-byte
       beats that start 64 bytes before a 512-byte boundary, so that both
       pieces of each read are one beat long, on sixteen IDs in turn. Prints
       ``one_beat_piece_reads_dead_device_r_past_timeout``
     - none
     - answer bound
   * - ``random_traffic_s11`` .. ``random_traffic_s41``
     - Four CPU and three device threads with random sizes, alignments,
       backpressure on every channel and the link, and MPS, strict mode, the
       two IDO enables, RO and 10-bit tags drawn per seed. The IDO enables
       are drawn apart, and the four seeds give all four combinations. On
       every seed the device sets the IDO attribute on some of its writes,
       MSIs, reads and completions, and the model lets a read or completion
       pass another requester's write only when its IDO enable is set and
       the TLP carries the attribute. Three in five plain device writes
       carry one of sixteen further requester IDs and go to bytes that no
       device read covers, so posted TLPs come from nineteen requester IDs,
       more than the eight entries of the requester ID table of
       ``lrc_order``, and its entries are replaced while reads and
       completions with IDO arrive.
       Device and host bytes are checked against the model, every MMIO byte
       is delivered once and in order, every device write is issued once in
       arrival order, AR, MSI and INTx follow the B they wait for, every R
       beat follows the B that the completions carrying its bytes wait for
       (checked at the last beat for a read that timed out), completions to
       device reads stay behind earlier MMIO writes, and a progress watchdog
       runs
     - ``cp_rand_raw``, ``cp_rand_r_order``, ``cp_rand_ar_order``,
       ``cp_rand_msi_order``, ``cp_rand_intx_order``, ``cp_rand_cpl_split``,
       ``cp_rand_cpl_ro``, ``cp_rand_cpl_behind_mmio``, ``cp_rand_ido``,
       ``cp_rand_ido_replaced``, ``cp_rand_strict``, ``cp_rand_ten_bit``
     - ordering, deadlock freedom
   * - ``random_request_errors_s11`` .. ``random_request_errors_s41``
     - The same traffic with link corruption of 0.5 to 2 % each way, poisoned
       and UR device writes, UR device reads, and CPU reads answered UR or not
       at all. The failed tag gets SLVERR and all-ones, host memory is never
       written by a dropped write, and ERR_STATUS, Device Status, the root
       error status and ``err_nonfatal`` match the provoked kinds
     - ``cp_rand_cpl_ur``, ``cp_rand_timeout``, ``cp_rand_poisoned_write``,
       ``cp_rand_ur_write``, ``cp_rand_ur_read``, ``cp_rand_replay_in``,
       ``cp_rand_replay_out``
     - error table, containment
   * - ``random_errors_s11`` .. ``random_errors_s41``
     - As above, with poisoned completions and completions that arrive after
       their timeout
     - ``cp_rand_cpl_poisoned``, ``cp_rand_late_cpl``
     - error table, where requests meet
   * - ``random_reset_s11`` .. ``random_reset_s41``
     - One reset pin or hot reset per seed in mid-traffic. Requests
       outstanding at a hot reset are answered, INTx is cleared, the link
       retrains, bytes written before the reset hold a value sent there, and
       every traffic check runs again on fresh buffers
     - ``cp_rand_reset_pin``, ``cp_rand_hot_reset``
     - DR-4, DR-5, resets
   * - ``random_traffic_s11`` .. ``random_traffic_s41``, ``bring_up``,
       ``window_miss``, ``mmio_write_then_read_same_address``,
       ``dma_write_then_read_same_address``, ``containment_err_fatal``,
       ``release_first_cycle``, each with initial state seeds 11 and 23
     - The same tests on two more seeds of Verilator's random initial state
       (``test_top_initial_state``). Every other top-level test runs with
       seed 1
     - none
     - resets

The planted bugs in the table below are deliberate test bugs. Each one is a
one-line change to the read answer path, applied to a copy of the tree as
``scripts/mutants.py`` applies a mutant, never to the product. The copy passed
``verilator --lint-only`` and was built on its own, and
``pytest dv/top/test_top_answer.py -k s101`` was run in it, where the
unchanged test passes. No design assertion fired in any of these runs. The
test checks the answers after the last read (cycle 18,968 of the unchanged
run), so the cycle given is that of the first faulty answer that the failing
check names. On ``_s103``, which holds RREADY low for 30 % of cycles, the
same checks caught all six.

.. list-table::
   :header-rows: 1
   :widths: 24 6 30 28 12

   * - File
     - Line
     - Change
     - Caught by
     - Cycle
   * - ``rtl/outbound/lrc_tag_read_out.sv``
     - 176
     - RRESP of every last beat forced to OKAY
     - Byte check (OKAY beat without the device's bytes), with the OKAY after
       SLVERR, read answer model and completion ordering checks
     - 1347 (read 4, ID 13)
   * - ``rtl/outbound/lrc_tag_read_out.sv``
     - 175
     - Bytes 0 and 1 of RDATA swapped
     - Byte check
     - 627 (read 0, ID 11, end of its burst)
   * - ``rtl/outbound/lrc_tag_tracker.sv``
     - 378
     - RVALID at the port low for every beat of ID 5 but the last, while
       the beat is still taken inside, so those beats are lost
     - AXI host model of the testbench (RLAST inside a burst), which ends
       the run before the test's own beat count
     - 2857
   * - ``rtl/outbound/lrc_tag_order.sv``
     - 141
     - Read deadline budget raised by 200 cycles, so a read that times out
       is answered late
     - Answer bound (last beat 1,159 cycles after its AR, bound 1,088), with
       the read answer model
     - 1542 (read 8, ID 9)
   * - ``rtl/receive/lrc_order.sv``
     - 339
     - Stamp of the completion at the release head forced to zero, so a
       completion no longer waits for the device writes ahead of it
     - Completion ordering (an R beat before the B of device write 3 at
       cycle 578)
     - 554
   * - ``rtl/outbound/lrc_tag_table.sv``
     - 531
     - A read tag that times out is not quarantined
     - Cycle watchdog of the test (the first short read of a cluster round
       was not accepted within 4,096 cycles)
     - 8452

A seventh change, which freed a quarantined tag at its first completion
instead of its last (``rtl/outbound/lrc_tag_table_finish.sv`` line 84), was
stopped by a design assertion of ``lrc_tag_tracker`` at cycle 5772 and is
left out of the table. On ``_s103`` an assertion of its tag table stopped it
first.

Measurements
------------

Each measurement prints one line ``MEASURE <name> <value> <unit> target
<target>``.

.. list-table::
   :header-rows: 1

   * - Name
     - Target
     - Test
   * - ``ar_to_tlp_latency``
     - at most 12 cycles
     - ``latency_ar_to_tlp``
   * - ``cpl_to_r_latency``
     - at most 12 cycles
     - ``latency_cpl_to_r``
   * - ``cpl_to_r_latency_<size>b_<case>``
     - at most 12 cycles
     - ``latency_cpl_to_r``, worst per read size and case (``older_first``,
       ``younger_first``, and ``alone`` for the read completed second)
   * - ``throughput_transmit``, ``throughput_receive``
     - at least 48 B per cycle
     - ``throughput_transmit``, ``throughput_receive``
   * - ``throughput_transmit_64b``, ``throughput_transmit_128b``, and each
       with ``_aw`` (AWs per cycle)
     - reported
     - ``throughput_transmit_64b``, ``throughput_transmit_128b``
   * - ``throughput_dma_read_mps128``, ``throughput_dma_read_mps256``,
       and each with ``_outstanding`` (most reads accepted by the host and
       not yet answered)
     - reported
     - ``throughput_dma_read``
   * - ``error_recovery_transmit``, ``error_recovery_receive``
     - at least 70 % of clean
     - ``error_recovery``
   * - ``r_rate_after_unaligned_completion``, ``r_rate_after_aligned_completion``
     - at least 48 B per cycle
     - ``r_rate_after_unaligned_completion``, ``r_rate_after_aligned_completion``
   * - ``r_rate_after_unaligned_completion_cycles``, ``r_rate_after_aligned_completion_cycles``
     - reported
     - the same tests, first RVALID to last R beat of 64 beats
   * - ``timeout_storm_s<seed>_past_timeout``
     - at most 64 cycles
     - ``timeout_storm_s61`` .. ``timeout_storm_s64``, worst AR-to-answer
       time less the timeout
   * - ``ar_to_tlp_latency_idle``, ``_after_answer``, ``_behind_read``
     - at most 12 cycles
     - ``latency_ar_to_tlp``, each case alone (``ar_to_tlp_latency`` is the
       worst of the three)
   * - ``link_up_to_dl_active``, ``_root_port``, ``_device``
     - at most 256 cycles
     - ``fc_init2_link_up_to_dl_active``
   * - ``younger_burst_before_expiry_s<seed>_past_timeout``,
       ``younger_burst_contained_before_expiry_s<seed>_past_timeout``,
       ``timeout_storm_interleaved_s<seed>_past_timeout``,
       ``short_read_before_older_expiry_past_timeout``
     - at most 64 cycles
     - the tests of the same names, worst answer time less the timeout
   * - ``cpl_to_r_latency_before_older_expiry``
     - at most 12 cycles
     - ``short_read_before_older_expiry``
   * - ``r_rate_interleaved_completions``
     - at least 48 B per cycle
     - ``r_rate_interleaved_completions`` (``_cycles`` reported)
   * - ``r_back_to_back_releases_<kind>_bubbles``
     - 0
     - ``r_back_to_back_releases_aligned``, ``_unaligned``
   * - ``r_back_to_back_releases_<kind>_cpl_to_r``
     - at most 12 cycles
     - the same tests
   * - ``release_back_to_back_s<seed>_<kind>_rate``
     - at least 1 beat per cycle with RREADY high
     - ``release_back_to_back_s95``, ``_s96`` (``open`` and ``random``)
   * - ``release_back_to_back_s<seed>_<kind>_idle``
     - 0
     - the same tests, cycles with R idle while a completed read waits
   * - ``answer_stress_s<seed>_past_timeout``
     - at most 64 cycles
     - ``answer_stress_s101`` .. ``_s106``, worst answer time less RREADY
       stalls and the timeout
   * - ``cpl_to_r_latency_split``, ``cpl_to_r_latency_split_<size>b_<case>``
     - at most 12 cycles
     - ``latency_cpl_to_r_split``
   * - ``<test>_b_past_timeout``
     - at most 64 cycles
     - ``dr15_posted_credit_withheld``, ``dr15_aw_deadline_w_refused``,
       ``dr15_aw_deadline_head_moving``, ``write_deadline_4k_smallest_timeout``,
       ``write_deadline_aw_in_decode_s<seed>``,
       ``trigger_latency_write_deadline``,
       ``parked_np_write_tags_quarantined``, ``surprise_down_mid_traffic``
   * - ``<test>_r_past_timeout``
     - at most 64 cycles
     - ``containment_err_fatal``, ``contain_split_read_err_fatal``,
       ``contain_split_read_ring_ecc``, ``contain_split_read_cpl_at_trigger``,
       ``release_held_at_containment``, ``release_held_at_link_down``,
       ``surprise_down_mid_traffic``, ``dr15_aw_deadline_w_refused``,
       ``trigger_latency_write_deadline``
   * - ``posted_stream_link_stalls_256b_bubbles``, ``_64b_bubbles``
     - 0
     - ``posted_stream_link_stalls_256b``, ``_64b``, ready cycles without a
       beat while 2 KB or more is held
   * - ``posted_stream_link_stalls_<size>_per_ready_cycle``,
       ``posted_stream_replay_link_stalls_bubbles``, ``_per_ready_cycle``
     - reported
     - the same tests, payload bytes per cycle with ``link_tx_ready`` high
   * - ``receive_line_rate_64b_starved``
     - 0
     - ``receive_line_rate_64b``, cycles the device waited for credit
   * - ``receive_line_rate_64b``
     - reported, against the line rate of 43.0 B per cycle
     - ``receive_line_rate_64b``
   * - ``receive_queue_full_small_writes_inside``
     - at least 127 TLPs
     - ``receive_queue_full_small_writes``, fewest posted TLPs inside the
       block at the end of an AW hold
   * - ``disable_request_last_tx_start``
     - at most 24 ready cycles
     - ``disable_request_cut_points``, latest TLP start after the rise
   * - ``disable_request_last_rx_effect``
     - at most 2 cycles
     - ``disable_request_cut_points``, latest end of a TLP that took effect,
       from the rise
   * - ``bus_master_enable_switch``, ``msi_window_switch``
     - reported, within the windows of the interface
     - ``bus_master_enable_boundary``, ``msi_window_boundary``, earliest TLP
       end from the register write at which every later TLP follows the new
       value
   * - ``error_recovery_<direction>_lost``, ``_duplicated``,
       ``_out_of_order``, ``_unexpected``
     - 0 TLPs
     - ``error_recovery``, ``transmit`` and ``receive``
   * - ``error_recovery_<direction>_sent``, ``_received``, ``_corrupted``
     - reported
     - ``error_recovery``

The error recovery test corrupts every 500th TLP in each direction, counting
first transmissions only, so a replayed TLP is never hit by the rule and the
two phases (clean and corrupted) see the same error count.

Its TLP counts cover both phases and identify each TLP by its address. In
``transmit`` the memory writes at the device are compared with the AW
handshakes of the CPU writes, and in ``receive`` the AW handshakes on the
manager port are compared with the device's writes in the order they were
sent. A TLP is out of order when a TLP sent after it arrived first, and
unexpected when nothing was sent to its address. ``_corrupted`` counts the
TLPs that the link model rejected (transmit) or sent with a bad LCRC
(receive) in the corrupted phase.

An answer figure is the worst time from the AW or AR handshake to the B or
the last R beat, less the programmed completion timeout. It covers every
write or read that the test has had answered when it measures, and cycles
with BVALID or RVALID high and its READY low are left out. For a write, the
cycles in which its deadline was paused (WVALID low before its last W beat)
are left out too. A test that also
runs on other seeds of the random initial state adds ``_init<seed>`` to the
name (``containment_err_fatal_r_past_timeout_init11``).

``dr15_posted_credit_withheld``, ``dr15_aw_deadline_w_refused``,
``parked_np_write_tags_quarantined`` and ``trigger_latency_write_deadline``
also fail when one of their writes or reads misses the bound
(``late_answers`` in ``dv/top/tb.py``). That check takes every request
accepted after the timeout was programmed, one at a time, and leaves out
only the cycles in which the host held a beat of the request's own ID.

The containment trigger is measured from the end beat of the ERR_FATAL on
``link_rx``. Detection happens inside the block after the receive stages of
``lrc_dl_rx`` and ``lrc_rx_tl`` (7 cycles in the latency budget). The test
counts 6 of them as detection latency and allows 16 cycles beyond those, which
is one cycle stricter than the budget.

Results
-------

The figures below were measured by ``make test`` in one ``make ci`` run on a
clean clone (the tests of ``dv/top/test_top_perf.py``, the two latency tests,
the timeout storm tests and the trigger latency tests of
``dv/top/test_top_contain.py``), which also
writes them to ``build/measurements.txt``. Every environment self-test passes.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
     - Target
   * - ``ar_to_tlp_latency``
     - 12 cycles
     - at most 12
   * - ``cpl_to_r_latency``, ``cpl_to_r_latency_split``
     - 12 cycles
     - at most 12
   * - ``throughput_transmit``
     - 51.2 B per cycle
     - at least 48
   * - ``throughput_receive``
     - 54.1 B per cycle
     - at least 48
   * - ``throughput_dma_read_mps128``
     - 42.7 B per cycle
     - reported
   * - ``throughput_dma_read_mps256``
     - 51.2 B per cycle
     - reported
   * - ``throughput_dma_read_mps128_outstanding``, ``_mps256_outstanding``
     - 128 and 128 reads
     - reported
   * - ``error_recovery_transmit``
     - 81.8 % of clean
     - at least 70 %
   * - ``error_recovery_receive``
     - 100.1 % of clean
     - at least 70 %
   * - ``r_rate_after_aligned_completion``
     - 64.0 B per cycle
     - at least 48
   * - ``r_rate_after_unaligned_completion``
     - 64.0 B per cycle
     - at least 48
   * - ``r_rate_interleaved_completions``
     - 64.0 B per cycle
     - at least 48
   * - ``r_back_to_back_releases_aligned_bubbles``, ``_unaligned_bubbles``
     - 0 and 0
     - 0
   * - ``release_back_to_back_s95_open_rate``, ``_s96_open_rate``
     - 0.93 and 0.93 beats per cycle (KI-89)
     - 1
   * - ``release_back_to_back_s95_random_rate``, ``_s96_random_rate``
     - 0.93 and 0.96 beats per RREADY cycle (KI-89)
     - 1
   * - ``timeout_storm_s61_past_timeout`` to ``s64``
     - -1, -1, -1 and -1 cycles
     - at most 64
   * - ``younger_burst_before_expiry_s71_past_timeout`` to ``s73``
     - -14, -23 and -2 cycles
     - at most 64
   * - ``younger_burst_contained_before_expiry_s71_past_timeout`` to ``s73``
     - -83, -80 and -68 cycles
     - at most 64
   * - ``timeout_storm_interleaved_s81_past_timeout`` to ``s83``
     - -6, -6 and -6 cycles
     - at most 64
   * - ``short_read_before_older_expiry_past_timeout``
     - -6 cycles
     - at most 64
   * - ``link_up_to_dl_active_root_port``, ``_device``
     - 20 and 21 cycles
     - at most 256
   * - ``answer_stress_s101_past_timeout`` to ``s106``
     - -1, -4, -16, -6, -3 and -4 cycles
     - at most 64
   * - ``fixed_reads_dead_device_r_past_timeout``,
       ``one_beat_piece_reads_dead_device_r_past_timeout``
     - -5 and -2 cycles
     - at most 64
   * - ``write_deadline_4k_smallest_timeout_b_past_timeout``
     - -48 cycles
     - at most 64
   * - ``sparse_write_credits_stop_b_past_timeout``, ``_late_b_past_timeout``
     - 272 and 1,103 cycles (KI-126)
     - at most 64
   * - ``dense_write_credits_stop_b_past_timeout``
     - -383 cycles
     - at most 64
   * - ``error_recovery_transmit_lost``, ``_duplicated``, ``_out_of_order``,
       ``_unexpected``, and the same for receive
     - 0 of 4,800 sent each way
     - 0

The containment trigger latency is measured from the detection cycle that the
test plan defines for each trigger. The first dropped device write is
reported, with a negative figure where a write that ended before detection was
already dropped, and so is the first SLVERR answer to a read that was
outstanding at the trigger.

.. list-table::
   :header-rows: 1

   * - Trigger
     - Link disable request
     - First dropped write
     - First SLVERR
   * - ERR_FATAL message
     - 3
     - -11
     - 6
   * - Uncorrectable internal error
     - 10
     - -4
     - 13
   * - Timeout storm
     - -5
     - -18
     - 2
   * - Quarantine limit
     - -5
     - -18
     - -2
   * - Surprise down
     - 1
     - -12
     - 4
   * - Write deadline
     - 4
     - -10
     - 7
   * - Posted progress timer
     - -2
     - -16
     - 1
   * - Timeout storm, 40 answers held on R
     - -5
     - -19
     - 154
   * - Timeout storm, 40 answers on a slow R
     - -5
     - -19
     - 145
   * - Quarantine limit, 40 answers held on R
     - -4
     - -17
     - 147
   * - Quarantine limit, 40 answers on a slow R
     - -4
     - -17
     - 138

All figures are in cycles, and the target is at most 16 for the disable
request. Storm and quarantine containment come before the timeout is due,
because requests time out early by their own length and the answer pipeline,
and a timeout is reported at expiry whatever answers are queued ahead of it.
With answers held on R, the first SLVERR waits for them, which the answer
bound allows.

The tests of ``dv/top/test_top_boundaries.py`` have not yet been through a
``make ci`` run. We ran them alone with
``.venv/bin/python -m pytest -q -n 2 dv/top/test_top_boundaries.py`` on two
workers, where all nine passed in 66 s and gave the figures below.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
     - Target
   * - ``posted_stream_link_stalls_256b_bubbles``, ``_64b_bubbles``
     - 0 and 0 cycles
     - 0
   * - ``posted_stream_link_stalls_256b_per_ready_cycle``, ``_64b_per_ready_cycle``
     - 56.7 and 35.9 B per cycle
     - reported
   * - ``posted_stream_replay_link_stalls_bubbles``, ``_per_ready_cycle``
     - 124 cycles over 11 NAKs, 45.9 B per cycle
     - reported
   * - ``receive_line_rate_64b``, ``_starved``
     - 42.7 B per cycle, 0 cycles
     - reported, 0
   * - ``receive_queue_full_small_writes_inside``
     - 133 TLPs
     - at least 127
   * - ``disable_request_last_tx_start``
     - 5 ready cycles
     - at most 24
   * - ``disable_request_last_rx_effect``
     - -14 cycles
     - at most 2
   * - ``bus_master_enable_switch``, ``msi_window_switch``
     - -4 and -5 cycles
     - reported

The 64-byte stream keeps a beat on the link in every ready cycle, but about
half of the beats that end a TLP carry no start of the next one, so it moves 35.9 B per
ready cycle against 46.5 B for packed beats. No figure of the specification
covers it, and ``throughput_transmit_64b`` reports the same limit.

The tests that fail against the design stay in the suite, marked as expected
failures with their reason, and are listed with the known issues.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 34 one-line RTL faults drawn with ``shuf``
by ``scripts/mutants.py``, shared across the eleven units by their size and
split evenly between control and data lines. These are deliberate test bugs.
``make mutants`` applies each one to a copy of the tree and runs the unit's
tests there, and every mutant must make a test fail. A build error or a
wall-clock limit is never counted as a kill, and every unit test has a
simulation-time watchdog. Surviving mutants are listed in
``dv/mutants/waivers.tsv``: mutant 3 is waived with its reason (KI-19).
The waivers of mutants 8 and 17 left with their rows.

Rows follow their lines when the RTL around them moves. Row 5 left the table
when the line it named was rewritten, and rows 16 to 19 when the receive
pipeline was rebuilt, and each was replaced by ``scripts/mutants.py replace``
with a line of the same unit and class (rows 31 and 33 to 36). Row 4 was
replaced by row 32 in the same way, and row 32 by row 41 when the read piece
generator was rebuilt. Row 8 was replaced by row 42 when the quarantine
count of the tag table became a select between two sums. Row 9 follows the write deadline add,
which moved into ``lrc_id_order.sv``. Rows 37 to 40 were added by
``scripts/mutants.py add`` for logic that the timing work added: the check
stage of ``lrc_rx_tl``, the decode stage of ``lrc_axi_out``, the transmit
queue and the tag table storage. Row 37 survived the unit tests at first, and
``test_data_credit_overflow`` was written to catch it.

One failing test decides a kill, so a mutant run stops at the first one.
``pytest -x`` ends the run of the unit's tests, and ``COCOTB_MAX_FAILURES=1``
ends a simulation at its first failing cocotb test. Each mutant starts with
the test that killed it last time, as named in ``dv/mutants/killers.tsv``.
The rest of the unit's tests run only when that test passes, and the mutants
with the longest recorded runs start first. ``scripts/mutants.py run --record``
rewrites the table, which is committed with the script, and ``make mutants``
only reads it. The order changes no verdict, because a mutant survives only
when every test of its unit passes.

A build error is caught in two places. The mutated tree must pass
``verilator --lint-only`` on ``lrc_top``, and a unit model that fails to build
leaves ``build/NAME.build_failed`` behind. Either makes the verdict a build
error, never a kill.

CI run time
-----------

``.ci/run`` runs ``make ci`` on a clean clone with ``JOBS`` set to the usable
cores, and it must finish within 120 minutes on a machine with two cores. Most
of that time goes to Verilator models. ``make test`` builds 37 of them and
``make mutants`` at least one for each mutant, and every build used to compile
the Verilator run-time library again.

We cut the time with these changes. No test, proof, mutant, cover point or
lint step was dropped or changed.

- Models compile through ccache, with the cache in ``build/ccache``. The
  run-time library is compiled once for each set of flags, and a mutant model
  reuses the generated files that its one-line change leaves alone.
  ``.ci/run`` installs ccache with ``apt-get`` when it is missing (KI-86).
- A mutant run stops at its first failing test and starts with its last
  killer, as described under Mutants.
- ``make ci`` runs ``make lint`` and ``make elab`` side by side, and
  ``make formal`` runs half the cores plus one tasks at a time, which is two
  on two cores.
- A model compile takes the cores that the process may run on, so
  ``taskset`` or a CI runner limits it. It used to take every core of the
  machine.

The two-core baseline is one ``.ci/run`` on a clean clone of the tree before
these changes, pinned to two cores with ``taskset`` (``nproc`` gives 2), with
``CI=true`` and an empty ``HOME``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Wall time on two cores
   * - ``make lint``
     - 66 s
   * - ``make elab``
     - 116 s
   * - Python environment
     - 13 s
   * - ``make test``
     - 42.3 minutes (274 passed, 3 expected failures)
   * - ``make coverage``
     - 8 s
   * - ``make formal``
     - 297 s
   * - ``make mutants``
     - 31.7 minutes (32 of 34 killed, 2 waived)
   * - ``.ci/run``
     - 82.3 minutes

The same run on a later tree with the changes took 55.9 minutes: 1.5 for
``make lint`` and ``make elab`` side by side, 31.7 for ``make test`` (286
passed, 3 expected failures), 2.0 for ``make formal`` and 20.5 for
``make mutants``. On all eight cores, shared with a ``make synth`` and a
``make gate`` run, ``.ci/run`` of an earlier tree took 39.1 minutes, 21.8
of them for ``make test`` (395 passed, 7 expected failures). Shared with a
``make synth`` and a ``make gate`` run, ``.ci/run`` of the tree before took
18.2 minutes, 10.3 of them for ``make test`` (446 passed, 5 expected
failures). Shared with a ``make synth`` and up to five layout runs,
``.ci/run`` of the present tree took 51.8 minutes, 31.6 of them for
``make test`` (455 passed, 5 expected failures), and ``make mutants``
killed 33 of 34 with mutant 3 waived. Neither tree was run on two cores.

The changes were timed in CPU time (user plus system) on a machine shared
with other work, where wall time does not repeat. On two busy cores the wall
time is about half the CPU time. The ``make test`` rows ran its pytest command
with ``LRC_COVERAGE=1`` on part of ``dv/``. The first started with an empty
cache, and the second found only the run-time library in it.

.. list-table::
   :header-rows: 1
   :widths: 52 16 32

   * - Run
     - Before
     - After
   * - ``make lint`` and ``make elab`` (commands unchanged)
     - not run
     - 139 s
   * - ``make test`` on ``dv/unit/common``, ``dv/unit/dl_rx``,
       ``dv/unit/ctrl``, ``dv/formal`` and ``test_env_sim.py``, ring tests
       left out (23 tests, 22 models)
     - 594 s
     - 266 s
   * - ``make test`` on ``dv/top/test_top_basic.py`` (the ``lrc_tb_top``
       build and five tests)
     - not run
     - 413 s
   * - ``make formal JOBS=2`` (two tasks at a time, every proof passes)
     - not run
     - 280 s
   * - ``scripts/mutants.py run 1`` (an ``lrc_axi_out`` mutant)
     - 207 s
     - 87 s without the lint build check, which takes 26 s
   * - ``make mutants JOBS=3``, with no killer recorded yet
     - not run
     - 2,815 s (32 of 34 killed, 2 waived)

Known issues
------------

Each line is a missed target, a feature not yet built, or a weakness found by
a test, a probe or by reasoning. A test that fails stays in the suite as an
expected failure with the same reason. The expected failures at the time of
writing are ``test_copy_for_reused_tag`` (KI-11) in ``dv/unit/outbound``,
``release_back_to_back_s95`` and ``_s96`` in ``dv/top/test_top_release.py``
(KI-89), and ``sparse_write_credits_stop`` and ``_late`` in
``dv/top/test_top_sparse.py`` (KI-126).

The kind of each line is one of these:

- protocol limit: PCI Express or AXI gives the block no means to do better,
- allowed: a choice that the specification allows and states,
- defect: behaviour that the specification does not allow,
- target miss: a figure of the requirements that is not met,
- not built: a check or feature that does not exist yet,
- verification limit: a gap in a test, a proof or a measurement, not in the design.

Only KI-11 can return wrong data to the host, and only when a device sends
one completion twice. PCI Express gives a completion no field that tells two
lives of one tag apart, so a root port cannot reject such a copy in every case.
No other line is a known corruption of host data or a hang of an AXI channel.

.. list-table::
   :header-rows: 1
   :widths: 6 42 10 42

   * - Id
     - Issue
     - Kind
     - Reason or status
   * - KI-2
     - ``make pnr`` fails. Of the eleven units only ``lrc_regs``,
       ``lrc_cfg``, ``lrc_err`` and ``lrc_order`` are laid out clean at
       1.876 ns: every net routed, no router DRC violation, no negative
       setup or recovery slack at WC and no negative hold or removal slack
       at BC, with the port delays, ``rst_n`` among them, tied to each
       corner's clock tree. Of the blocks of the seven large units, the two
       of ``lrc_dl_rx``, ``lrc_rx_ecrc``, ``lrc_dl_tx_insert`` and
       ``lrc_axi_out_park`` are laid out clean on this version, and
       ``lrc_tx_out_fifo`` on sources that have not changed since. No unit
       level of a large unit has been routed. The status of each is below
       and in the layout notes.
     - not built
     - ``lrc_dl_rx``: the unit level passes the clock tree step and had
       overflow left in global routing when it was stopped (KI-84).
       ``lrc_tx_tl``: ``lrc_tx_posted_data`` no longer has the ``read`` to
       ``write_ready`` feed-through, and with its banks against the sides of
       the die its first global route has no overflow, but the incremental
       route after hold repair stopped (GRT-0232) where 208 ``write_data``
       pins sat in 20 µm of the edge. The ports are now four tracks apart,
       which has not been run. ``lrc_dl_tx``: ``lrc_dl_tx_buffer`` misses
       setup at WC (KI-112). ``lrc_rx_tl``: ``lrc_rx_store`` (136,378 cells)
       is over the 60,000 cells that one run may take, and the two ring
       blocks (45,407 and 56,690) and ``lrc_rx_header`` have not been run.
       ``lrc_tag_tracker``: ``lrc_tag_table`` (138,971 cells) and
       ``lrc_tag_read`` (239,984) are over the limit and have port paths
       that miss their half cycles by about 880 ps, and a split that meets
       both needs a change of the tracker's pipeline. ``lrc_axi_in`` and
       ``lrc_axi_out``: their blocks were cut again so that none has a path
       from an input to an output. The AR and AW match blocks of
       ``lrc_axi_out`` route clean but miss setup at WC by 186.3 and 372.4 ps
       on ``matched_page``, whose address translation runs from a register
       to the port. ``lrc_axi_in_write`` stopped in detailed routing when
       the machine ran out of memory. The other blocks of both units and
       both unit levels have not been run. The large units hold about 1.16
       million cells, and a run on three cores took 30 to 60 minutes per
       15,000 cells on a shared machine, so one pass of ``make pnr`` over
       every block needs more than a day of machine time.
   * - KI-4
     - ``lrc_tx_tl`` takes 5 cycles, not 2, for a DMA read completion
       (``dma_completion_latency``).
     - allowed
     - Its data is read from the read buffer through a registered request and
       two cycles of RAM latency. Header-only TLPs and posted writes meet 2
       cycles. Completion latency has no target.
   * - KI-8
     - ``lrc_axi_out`` splits posted writes at 256 bytes when MPS is larger,
       limits I/O and configuration accesses to one DW, and holds at most 64
       reads and 32 writes outstanding. While the host holds back W data, at
       most four writes are accepted ahead of their last W beat, and a further
       AW waits for W.
     - allowed
     - Legal PCI Express and AXI behaviour, chosen to keep the W buffer at
       four beats.
   * - KI-9
     - ``lrc_rx_tl`` has no NP data store, so I/O and configuration writes
       from below always get UR. A failing TLP loses its logged header (not
       its error kind) when two failing TLPs end in a beat while an earlier
       one is still held for its report.
     - allowed
     - Such requests are unsupported from below, so no data is kept. The
       error report carries one header a cycle.
   * - KI-10
     - ``lrc_dl_tx`` cuts off the TLP being sent when a drain starts. After an
       uncorrectable framing DW in the replay ring the TLPs from it on are never
       resent, and the link recovers only through containment.
     - allowed
     - The link is being disabled or is down during such a drain, and the link
       model checks for gaps only while ``link_disable_req`` is low. The replay
       ring cannot be parsed past that DW (``test_replay_framing_error``).
   * - KI-11
     - A released completion that copies a piece of a tag freed and reused
       for a request of the same shape is taken as data for the new request
       (``test_copy_for_reused_tag``, expected failure). A second copy of a
       CRS completion counts as one more retry.
     - protocol limit
     - A completion carries nothing that tells two lives of one tag apart. The
       specification states how far apart the free tag order keeps two lives of a
       tag (Completion timeout and tags). A copy whose lower address, length or
       byte count differs is rejected in the release cycle, but no test releases
       such a copy after its tag is reused, because the receive stand-in of
       ``dv/unit/outbound`` releases every completion right after its lookup. The
       CRS case is not tested.
   * - KI-13
     - The storm window opens at the first timeout, so a storm that straddles
       two windows can need up to twice the threshold.
     - allowed
     - By design of the counter. The quarantine count triggers on its own.
   * - KI-14
     - The frame CRC and parity bits of the framing DW are driven zero and not
       checked.
     - protocol limit
     - They belong to the physical layer, outside the block.
   * - KI-19
     - Mutant 3 is waived (``dv/mutants/waivers.tsv``). It has no eqy proof
       that runs in ``make mutants``.
     - verification limit
     - Mutant 3 is proved equal by the same Yosys passes with memories mapped to
       flops, which ``scripts/mutant_equiv.py`` does not do since the read path of
       ``lrc_axi_out`` holds the request FIFO of its decode stage. The waived
       mutant 8 left the table with its line.
   * - KI-22
     - The operand length and natural alignment of an AtomicOp from below are
       not checked. A malformed AtomicOp gets UR with a Byte Count taken from
       its length.
     - allowed
     - AtomicOps are unsupported from below and always get UR.
   * - KI-23
     - If software makes the uncorrectable internal error non-fatal, a damaged
       framing DW in the replay ring leaves the link replaying and retraining
       until software resets the port.
     - allowed
     - Containment is the recovery for that case. At the default severity it
       follows at once.
   * - KI-25
     - Line and branch coverage also count evaluations of combinational
       blocks before reset, from the random initial state.
     - verification limit
     - Leaving them out of the top-level runs lowers the line figure by about
       one point. Counting from reset would need the counters cleared at
       reset, which is not built.
   * - KI-26
     - The ``lrc_ring`` data read-back is proved to 5 steps and
       ``lrc_tag_table`` ownership to 12 steps. The replay proof closes only
       with TLPs of 8 to 11 ring DWs (at most four in the reduced ring), has
       no ECC injection, leaves the replay timer limit free, and models the
       stream buffer of ``lrc_dl_tx`` abstractly, so the rewind of a cut TLP
       and the clearing of its dirty flags are not in it. Drain and link reset
       are held low in the ``lrc_order`` harness, and the tag tracker above
       ``lrc_tag_table`` is in no proof.
     - verification limit
     - k-induction and PDR did not close within 5 minutes for those. With 4 to
       7 DWs per TLP the replay induction step gave no answer in 10 minutes.
       The Verilator runs of the same properties, the buffer assertions and
       the unit tests (``test_drain_cut_without_link_reset``) cover the rest.
   * - KI-34
     - A fresh TLP of more than two input beats reaches ``link_tx`` one cycle
       later per beat past the second, and ``lrc_dl_tx`` grew by about 35 % in
       cells (157,688) for its eight-line stream buffer.
     - allowed
     - A TLP starts only once its last beat is in the input register, so that it
       leaves without a gap. Four lines could not take a TLP still arriving and keep
       48 B per cycle under backpressure. Header-only TLPs keep 6 cycles.
   * - KI-37
     - Three one-beat reads on three IDs accepted in consecutive cycles: the
       third enters a non-empty NP queue, its head comes from the register file a
       cycle later, and its MRd leaves about 14 cycles after its AR.
     - allowed
     - Found by the budget review. The queue bypasses into its head register only
       when it is empty. Back-to-back reads are counted as contention, but the cost
       is larger than the arbitration. No test.
   * - KI-38
     - In the random tests, device writes from the requester IDs beyond the
       first eight go to host bytes that no device read covers, and the R
       beats of a read that timed out are checked at its last beat only. The
       requester ID table model behind ``cp_rand_ido_replaced`` follows the
       ``lrc_order`` unit notes and serves coverage only.
     - verification limit
     - Every R beat of a read with data is checked against the ordering rule
       when it is accepted, posted TLPs come from 19 requester IDs against the
       table's 8, and the two IDO enables are drawn apart. No planted bug was
       used to show that the per-beat check catches a too-early beat.
   * - KI-39
     - An NP request whose tag expires in the cycle before its grant is sent
       anyway.
     - allowed
     - Expiry is qualified a cycle ahead in ``lrc_tx_tl``. The tag tracker
       quarantines a tag sent after its timeout, so its completion cannot match a
       new request.
   * - KI-40
     - ``cp_rand_ur_write`` relies on the UNSUPPORTED bit of ERR_STATUS, which
       UR device reads in the same run also set.
     - verification limit
     - The drop itself is shown by the check that no host write lands in the
       bridge window.
   * - KI-42
     - After containment triggers, OKAY beats from completions received
       before the trigger can still be presented on R for up to 4 cycles.
     - allowed
     - Seen in ``contain_split_read_ring_ecc``. The specification gives no cycle by
       which a half-sent burst must switch to SLVERR.
   * - KI-43
     - R of a read split over several tags starts only when every tag has
       completed.
     - allowed
     - Found by a probe. Allowed by the specification, but the R latency of such a
       read is set by its last completion.
   * - KI-44
     - Two nullified TLPs that end in the same beat raise one uncorrectable
       internal error pulse.
     - allowed
     - The error is a one-cycle pulse per beat.
   * - KI-45
     - The slack of the tracker's ring read port (``cpl_ring_read``) is
       reported only among the tracker's worst paths (39.8 ps against its
       888 ps budget). In the full design every path that ends in
       ``lrc_rx_tl`` meets with 227.1 ps or more, the ring read among them.
     - verification limit
     - ``timing.log`` lists the worst paths of each design and submodule, not
       of each port.
   * - KI-47
     - A completion released between the timeout report of its read and the
       timeout of its tag by the expiry walk is accepted without an unexpected
       completion log and its tag is freed, while the read is answered SLVERR.
     - allowed
     - Exactly one response leaves, and the interface document states this
       outcome. ``completion_between_report_and_tag_timeout`` shows it at a
       timeout of 1,024 for a 1,024-byte read completed 989 to 997 cycles
       after its AR: SLVERR and CPL_TIMEOUT, no UNEXPECTED_CPL log, and the
       freed tags are used again.
   * - KI-48
     - The expiry walk jumps to the answer planner's piece when it falls behind
       the planner, so it never follows the links of tags that the planner freed.
       Only an assertion checks this. ``test_expiry_tags_reused`` does not produce
       a walk running behind the planner.
     - verification limit
     - Found by the design review of the walk. The order needs a planner that
       consumes and frees tags of the walked read while the walk waits on the
       timeout port.
   * - KI-49
     - The AR decode stage of ``lrc_axi_out`` holds one AR, so at most one AR
       is accepted every three cycles, which only reads of one or two beats reach.
     - allowed
     - A second AR without a ticket in the decode stage let a timeout storm answer
       past the timeout plus 64. The latency and throughput targets do not depend
       on the AR rate of such short reads.
   * - KI-51
     - ``lrc_axi_out`` does not check that an INCR write stays inside its 4 KB
       page. Beats past the page are written from the start of the same page.
     - protocol limit
     - AXI forbids such a burst, so only a faulty host sends one. The unit
       testbench now fails any test that sends it. The read path was not examined.
   * - KI-53
     - On two cores ``.ci/run`` took 82.3 minutes before the run-time changes
       (``make test`` with two jobs 42.3, ``make mutants`` 31.7) and 55.9
       minutes after them (``make test`` 31.7 with twelve more tests,
       ``make mutants`` 20.5), which is above the aim of half an hour for
       ``make ci``. On eight cores a later tree took 13.1 minutes. Both
       two-core runs had two cores of their own through ``taskset`` while
       synthesis, layout and test builds used the other six, so the machine
       was not quiet. The second run failed on the verdict of mutant 31,
       which a test added after it kills, so its time is that of a whole
       run. The later tree was not run on two cores.
     - verification limit
     - The changes cut the CPU time of the measured part of ``make test`` by
       55 % and that of mutant 1 from 207 s to 87 s plus the 26 s of its lint
       build check (CI run time). The waived mutant still runs every
       outbound unit test.
   * - KI-56
     - The random ordering test of ``lrc_order`` does not detect a completion
       stamp compared with an arrived count one cycle old.
     - verification limit
     - Found by a planted bug on a copy. The directed
       ``test_completion_behind_write_of_same_beat`` and the order proof catch
       it.
   * - KI-62
     - The read load rule compares a read's last beat with the deadline of the
       oldest read not yet loaded only, not with the earliest deadline of all
       older reads, and assumes RREADY high.
     - allowed
     - The AR pacing keeps deadlines in AR order among the reads owed to the
       host, because a read of L beats is accepted at least L cycles after the
       one before it or when no read is owed. With RREADY low a younger burst
       can still hold R past an older read's expiry, like any RREADY stall,
       and the answer bound is stated with RREADY high.
   * - KI-63
     - An AR of L beats offered less than L cycles after the previous AR while
       a read is owed waits for the pacing, so its MRd leaves more than 12
       cycles after ARVALID. Reads that hold every read tag, the whole
       completion ring reservation or all 64 read slots also delay it.
     - allowed
     - Both are contention in the sense of the latency target, and the
       specification counts the pacing wait outside the AR budget.
   * - KI-64
     - ``test_ar_ready_rule`` (``dv/unit/outbound``) takes the decode stage's
       own ready as a condition of its model instead of modelling the stage's
       occupancy, and ``test_ar_pacing`` still sends every AR at least its
       length after the previous one, which is stricter than the ready rule.
     - verification limit
     - ``latency_ar_to_tlp`` measures the three top-level cases from ARVALID
       and checks every read's data.
   * - KI-65
     - The ``data_pairs`` proof of the completion ring is bounded to five
       steps and does not reach a line written in the cycle it becomes
       readable (DR-51), and it never reaches a full ring.
     - verification limit
     - The proof harness simulation of 100,000 cycles covers the case, and
       the ring unit runs fill every ring size to its limit. The pointer
       proofs hold the spare line at any fill.
   * - KI-66
     - A completion ring read that uses both lines raises one corrected or
       uncorrectable event for the pair, not one per line, so the corrected
       count can be lower than the number of corrected words.
     - allowed
     - The uncorrectable case still stops the beat and triggers containment.
       The count is a health indication, not an exact error log.
   * - KI-67
     - With the whole posted pop of ``lrc_rx_tl`` registered, which also
       returned each posted header credit one cycle later, ``random_errors_s23``
       timed out a CPU read of 384 bytes. Its third MRd left about 3,800
       cycles after the first two, and the read ended with SLVERR at the
       completion timeout of the error runs (8,000 cycles). The cause was not
       found.
     - verification limit
     - The product registers only the entry of a popped write into the
       posted data credit FIFO, and the header credit still returns in the
       cycle of the pop. ``random_errors_s23`` passes with it, as do the
       other tests of ``test_top_random.py`` (initial-state runs included),
       ``test_top_basic.py`` and ``test_top_dma.py``. On copies, the failure
       was seen again on the sources on which it was first found, and it
       went away there when only the header credit delay was removed. With
       the header credit delayed on the current sources, the test passes.
       The delay is therefore what set the failure off, but the MRd that was
       held back was not traced, so a sensitivity of the outbound read path
       to the timing of inbound traffic is still possible.
   * - KI-68
     - A device write that ends on the link less than 16 cycles before or
       after the APB write of a new MSI window can be classed by either
       window. The root port's own MSI takes one cycle more than before, at
       most one every two cycles, and up to two ARs already queued in
       ``lrc_axi_in`` still issue in a drain.
     - allowed
     - A write is classed when it enters the posted queue, as the interface
       document states. The drain collects the answers of the two ARs.
   * - KI-69
     - If the link goes down in FC_INIT2 while an InitFC2 DLLP is still
       queued, the DLLP leaves after the next link up and can mark the InitFC2
       set as sent early.
     - allowed
     - The device still receives InitFC2 DLLPs in its FC_INIT2, and the
       InitFC2 set is sent again on the resend timer.
   * - KI-70
     - The read answer model of the tests allows either response for a read
       whose last completion lands between its AR plus the timeout less 76
       less its beats and the latest point at which the bound can still be
       met.
     - verification limit
     - The specification gives the bound, not the deadline offset, so the
       model takes 64 cycles for the answer pipeline and 12 for the completion
       path.
   * - KI-71
     - The layout flow takes one reference register per port for both bounds,
       chosen after the clock tree and again after global routing. In the
       final databases the output references were 8.3 ps (``lrc_cfg``) and
       10.7 ps (``lrc_err``) earlier than the last clock arrival at BC, and
       14.0 ps at WC in ``lrc_cfg``.
     - verification limit
     - The tool keeps one reference pin per port, and detailed routing moves
       the tree after the last choice. The output hold slack of the same
       paths at BC (65.3 and 55.8 ps) covers the difference.
   * - KI-73
     - The tag tracker keeps 16 completion reports for its release
       lookahead. When more completions are queued (lrc_order holding them
       behind posted writes while more arrive), the newer reports are dropped
       and their releases are handled a cycle late without a direct load, so
       a read completed by one of them goes through the pick
       (``test_releases_held_past_lookahead``: 32 late releases after a hold
       of 48).
     - allowed
     - A deeper list costs flops for every entry. The queue of lrc_rx_tl
       holds 512. Such a backlog lies outside the latency budget, which
       assumes no contention, and the late path keeps one release per cycle.
   * - KI-74
     - The read planner asks the tag table for the offered ticket's first tag
       whenever a load is likely, judged from registers. A ticket held in the
       planner while a ready pick that does not fit the load rule is offered
       gets no answer for its own tag, so when it turns ready it starts a
       cycle later than the load rule says.
     - allowed
     - The load decision comes too late in the cycle to choose the table's
       index. The cycle counts among the cycles without a planned beat that
       the answer bound allows (fewer than 68, see Timeouts in the tag
       tracker's unit notes).
   * - KI-84
     - ``lrc_dl_rx`` is not laid out. Its two blocks (the LCRC lane and
       ``lrc_dl_rx_frame``) route clean and meet setup and hold. The unit
       level stopped in the clock tree step in the run of this version
       (DPL-0036, 3,279 hold buffers for 1,147 endpoints, worst -122.1 ps
       before repair), as in the run before it on earlier sources.
     - not built
     - The clock tree step balanced the block clock delay on average only,
       so the registers inside the frame block saw the clock after the
       unit's first register, to which the input delays are tied, and the
       ``link_rx`` inputs needed hold buffers at the block pins. The WC skew
       over all clock pins was 246.6 ps. ``syn/layout_cts.tcl`` now
       aligns each block's first register with the unit's first flip-flop
       after the tree is built. In a trial of the clock tree step on the
       same placement, hold repair then needed 1,921 buffers, reached
       +2.8 ps and placed, but the frame block still lags by 49.3 ps at BC.
       A full run of the unit level with it on this version passed the
       clock tree step (1,921 hold buffers for 1,020 endpoints, setup and
       hold left short of their margins, the frame block 47.5 ps and the
       lanes up to 66.2 ps late at BC). Its global routing still had
       overflow after 22 of its 30 extra iterations when the run was
       stopped, so the unit level has not been routed (layout notes).
   * - KI-86
     - ``.ci/run`` installs ccache with ``apt-get`` when it is missing, so a CI
       machine without ccache needs package access and root or sudo without a
       password. Without them ``.ci/run`` stops before ``make ci``.
     - verification limit
     - ccache takes the repeated compiles out of ``make test`` and
       ``make mutants``. ``make ci`` also runs without it, only slower.
   * - KI-89
     - One-DW reads on 64 IDs whose completions arrive two per link beat leave
       R idle while completed reads wait. With RREADY high the 64 beats take
       69 cycles (0.93 beats per cycle and 5 idle cycles in both
       ``release_back_to_back_s95`` and ``_s96``, four of them right after
       the first beat). With RREADY low 30 or 50 % of cycles R takes 0.93 and
       0.96 beats per cycle with RREADY high, with 6 idle cycles each. Both
       tests are expected failures.
     - defect
     - The loss is in ``lrc_tag_read``. The completion queue gives one head a
       cycle, so ``lrc_order`` releases the 64 completions in 64 consecutive
       cycles (1039 to 1102 in ``_s96``) with ``cpl_release_ready`` high
       throughout. After an idle spell only the first release takes the
       direct path (``direct_take`` at 1039). The releases of 1040 to 1043
       wait for the offer walk of ``lrc_tag_order``, so R is idle at 1044 to
       1047. One more idle cycle falls inside the steady stream of releases
       (1049 in ``_s95``, 1080 in ``_s96``), and its cause in the tracker was
       not traced. The figures come from
       ``.venv/bin/python -m pytest -q dv/top/test_top_release.py`` on this
       version, not from a ``make test`` run.
   * - KI-90
     - The release tests see the release lookahead only through R. At a
       drain the unreleased completions are either held back by their stamp
       or still on their way from ``link_rx``
       (``release_stream_at_containment``). The late completion test decides
       only that a completion ending at or past AR plus the timeout gets
       SLVERR, because the specification places the deadline before the
       timeout without fixing it.
     - verification limit
     - Between the model's data and SLVERR limits the tests check that the
       response agrees with ``CPL_TIMEOUT`` and ``UNEXPECTED_CPL`` and that
       the outcomes follow in time order. The idle count of the back-to-back
       test takes a read as waiting from 12 cycles after its last completion,
       the completion to RVALID target.
   * - KI-95
     - A completion released in the cycle in which the read answer planner,
       or the B of a parked write, times out its tag is taken as a
       completion. The timeout reaches the tag table in the next cycle and
       frees the tag, so no unexpected completion is reported for that
       release, while the request answers SLVERR.
     - allowed
     - Exactly one response leaves, as in KI-47. Both timeouts go through a
       register before the table, so that the decision, and for B the
       BREADY input, do not reach the per-tag finish logic in the same
       cycle. ``test_release_at_planner_timeout`` (``dv/unit/outbound``)
       releases completions in the planner's decision cycle and in the next
       one. The write case is not aimed at by a test.
   * - KI-96
     - The expiry walk reads the owned bit of its next tag into a register and
       applies a pass by the planner of the same cycle. No test reaches that
       case, because it needs a walk that runs behind the planner (KI-48).
     - verification limit
     - An assertion in ``lrc_tag_order_expiry`` checks in every test that the
       walk's registered reads equal the arrays they were read from. The other
       cases (a take into the walked slot, releases at the walk's and the
       planner's timeouts) are reached and counted by the tests that name
       them in ``dv/unit/outbound``.
   * - KI-102
     - Other register files and RAMs that read rows never written, while a
       control signal makes the RTL ignore the result, may show unknown
       values on the netlist, as the ``expired`` flag of the ticket lists and
       the arrival records of the tag table did before their changes.
     - verification limit
     - Found by reasoning from those two cases, which the gate-level notes in
       ``doc/layout.rst`` describe. The register files of
       ``lrc_tag_table_query`` and the status copy of
       ``lrc_tag_table_release`` read on every cycle, so they read such rows
       by design. The rest of the design has not been searched, and on the
       netlist only the smoke test runs, so a case that it does not reach
       stays hidden. Such a case affects the netlist simulation only, as long
       as the RTL result does not depend on the row.
   * - KI-105
     - No layout run has checked that every macro is connected to the power
       grid. The grids for memory macros in a block and in a two-level unit
       (``syn/layout_pdn_block.tcl``, ``syn/layout_pdn_unit.tcl``) have been
       run only up to the power grid step, and the memory part of the unit
       grid not at all.
     - verification limit
     - The flow's power grid step has its connectivity check turned off. At
       that step the check also reports every standard cell, which is not
       placed yet, so it cannot serve there. The via count on the macro pins
       is in the layout notes. ``lrc_tx_tl`` is the first unit whose layout
       needs the memory grids.
   * - KI-109
     - ``answer_stress_s101`` to ``_s106`` take a completion that waits
       behind a device write as arriving at that write's B, check the order
       of reads on one ID only through their bytes and beat counts, see tag
       reuse only at the pins, and check neither CPL_TIMEOUT nor
       UNEXPECTED_CPL per read. The planted bugs below the top-level test
       table show that the byte, response, answer bound and completion
       ordering checks catch a fault by themselves. No planted bug has
       reached the tag reuse check, the interleave check or the test's own
       beat count. A dropped beat was stopped first by the AXI host model,
       a tag left out of quarantine by the cycle watchdog, and a tag freed
       early by a design assertion. Mutants 6 and 7 of the mutant table,
       applied to a copy, stop ``answer_stress_s101`` through design
       assertions within its first 700 cycles, and mutant 40 survives it.
     - verification limit
     - The specification gives no cycle count from a B to the release of the
       completions behind it, so the test keeps device writes away from the
       completions aimed at an expiry and puts them only ahead of completions
       due far earlier. Two SLVERR reads of the same beat count on one ID
       look alike at the port. A tag that is freed early but not taken again
       within the run is not seen. The error bits are shared by all reads of
       a run, and ``release_late_completion_at_expiry`` checks them one read
       at a time. Mutant 40 changes the completion lookup, and the test sends
       no completion that lookup must reject. The planted bugs ran on
       ``_s101`` and ``_s103`` only. The one planted bug tried on tag
       release (a quarantined tag freed at its first completion) tripped
       design assertions of the tag tracker on both seeds before the test
       saw it.
   * - KI-112
     - ``lrc_dl_tx`` is not laid out clean. Its block ``lrc_dl_tx_buffer``
       fails setup at WC in its own run on the path from the ``slot_data``
       input through the write-back line select and the SECDED encoder to
       the write data pins of the ring RAM macros, by 155.2 ps on 391
       endpoints after the clock tree. ``lrc_dl_tx_lines`` and the unit
       level have not been laid out.
     - not built
     - The input delay of that path holds half a cycle plus the block's
       clock skew, and the line registers on the other side of the port
       drive it directly. Every port of the ``lrc_dl_tx`` blocks starts or
       ends at a register inside the block, and OpenSTA on their
       synthesized netlists finds no path from an input to an output
       (layout notes, Split of ``lrc_dl_tx``). A register between the line
       select and the encoder would delay every ring write by a cycle, and
       the write-back, fill and restore order of the buffer would have to
       allow for that. It has not been done.
   * - KI-114
     - The lost flag of a read slot in ``lrc_tag_order_expiry`` keeps a read
       reported and answered SLVERR when its last tag completes after its
       first expired cycle but before its own report. The report comes late
       only when several reads are due in one cycle, and no test drives that
       case. ``test_two_tag_read_at_expiry`` expires one read at a time, and
       within 2 cycles of the expiry it allows either answer.
     - verification limit
     - Found by reasoning. Without the flag such a read was neither reported
       nor answered SLVERR. By the AR pacing rule two live reads are never
       due in the same cycle while the timeout setting stays the same, so
       only a change of ``cpl_timeout_cycles`` with reads outstanding can
       reach the case.
   * - KI-117
     - The answer figures leave out every cycle between the handshake and
       the answer with BVALID or RVALID high and its READY low, also when
       the beat held was another request's. Where the testbench throttles
       RREADY (``contain_split_read_*`` and ``release_held_*``) a figure
       can then be lower than the time its own read waited with RREADY high.
     - verification limit
     - The specification states the bound with RREADY and BREADY high only,
       and a held beat of another ID also blocks the channel, so the figures
       keep the wider rule. The timeout storm and answer stress figures use
       it as well. In these tests containment answers the reads long before
       the bound, and ``contain_split_read_*`` also checks the last beat
       against the bound with the held cycles counted. The per-request check
       of ``late_answers`` leaves out only held beats of the request's own
       ID, and the four tests that use it hold neither BREADY nor RREADY.

   * - KI-118
     - The planner's expiry check and the gap of the load rule compare a
       deadline with the cycle counter by the sign of their 32-bit
       difference. A read still unanswered about 2^31 cycles (4 s) after its
       deadline counts as not expired again there. The slot expiry of
       ``lrc_id_order`` holds once set.
     - defect
     - Only a host that holds RREADY low for about 4 s can cause it. Making
       the planner's flag hold once set, as the slot's does, was not done in
       the timing-critical planner, and the case is not simulated.
   * - KI-119
     - ``lrc_dl_rx`` framing, the segments of ``lrc_rx_tl`` and
       ``lrc_rx_lookup`` forget a cut packet on link down or link reset only.
       They rely on ``lrc_err`` raising link reset after the link is down and
       on the disable request keeping it down until then, so the rest of a cut
       packet can never arrive.
     - allowed
     - The drain order of the specification gives this. The link receive
       rules of the interface do not state it for a partner that goes on
       sending after the fall of ``link_up``.
   * - KI-120
     - ``lrc_rx_check`` accepts an AtomicOp of any length up to MPS and
       answers it with UR. An AtomicOp with an operand size that the base
       specification does not allow is not treated as malformed.
     - defect
     - The root port supports no AtomicOp completer, so such a request gets
       UR and its credits back, and the host is not touched. Only the error
       kind differs.
   * - KI-121
     - Completion Timeout Disable selects the longest timeout, 0x7FFFFFFF
       cycles (4.03 s), and does not disable the timeout.
     - allowed
     - Deadlines are compared by the sign of a 32-bit difference, and a
       finite timeout keeps the answer bound of every request, so the port
       never waits forever on a dead device. The register map states it.
   * - KI-122
     - The unit netlists of this version have not been run through the reset
       check alone (``LRC_GATE_UNIT=<unit> make gate``). The linked full
       design passed the reset check of ``make gate`` (KI-129 for its smoke
       test).
     - not built
     - The unit checks of an earlier version are in the layout notes. The
       full-design run took 27 minutes beside a CI run, and the unit runs did
       not fit after it.
   * - KI-123
     - A device that sends copies of a completion while its tag is still
       outstanding can take completion ring space, completion records and
       completion queue entries that no reservation covers. A copy passes the
       lookup before the first is released, so it is stored, and it is only
       dropped at its release. The ring, the records and the queue are sized
       for what the tags can draw, so a stream of such copies can fill them.
     - defect
     - Found by reasoning while the ring and records were given a reservation
       per read, and not tested. Copies of one completion are outside the
       base specification, and what the block does when the ring, the
       records or the queue then overflow has not been checked.
   * - KI-125
     - The answer planner plans the piece behind one that waited with its
       table answer in hand, or behind a direct load whose first tag has one
       beat, one cycle late. Each such read can put one idle cycle on R.
     - allowed
     - Found while one-beat pieces were mended. A wait only follows data that
       was not ready, and a storm of INCR reads that start with a one-beat
       piece stays within the answer bound (worst 2 cycles before the
       timeout plus 64 in ``one_beat_piece_reads_dead_device``, and 2,998
       cycles after the AR at a timeout of 3,000 in
       ``test_incr_storm_crossing``).
   * - KI-126
     - A write whose beats form several TLPs each, to a device that stops
       returning posted credits while a TLP that is not the last of its beat
       waits, is not caught by its AW deadline, which stays paused. The
       progress timer of the P queue head in ``lrc_tx_tl`` triggers
       containment one timeout after the stall instead, so the write's B can
       leave later than the timeout plus 64 cycles counted from its AW, by up
       to the cycles its data flowed before the stall. At a timeout of 1,024
       ``make test`` measures the B 272 cycles past the timeout in
       ``sparse_write_credits_stop`` (stall after 199 MWrs) and 1,103 cycles
       past it in ``sparse_write_credits_stop_late`` (after 899 MWrs).
     - defect
     - Found by reasoning while sparse strobes were mended.
       The emitter cannot tell a slow link from withheld credits, and
       charging those waits made sparse writes expire on a healthy link in
       ``LRC_FORMAL_CONFIG``. Writes whose beats form one TLP each are charged
       every wait and expire at their deadline as before
       (``dense_write_credits_stop``). The mend is a flag from ``lrc_tx_tl``
       that the head of its P queue waits for posted credits, so that
       ``lrc_axi_out`` charges the waits of every TLP while it is set.
   * - KI-127
     - The write answer bound of the reference model counts as paused every
       cycle before the last W handshake in which a beat is offered and not
       taken, and no cycle after it. The specification pauses only the
       cycles of split TLPs, including those after the last W handshake. The
       model's bound is therefore looser than the specification before the
       last W beat and tighter after it.
     - verification limit
     - The emitter's split TLPs cannot be seen at the top-level ports. Every
       write test passes against the model's bound, and the unit tests of
       ``dv/unit/outbound`` check the pause against the emitter's own TLPs.
   * - KI-128
     - Back-to-back writes of one 64-byte beat are taken at one AW every two
       cycles at most, because a write ticket stays in the four-entry ticket
       queue until its write's TLPs have been handed on. ``make test``
       measures 14.3 B per cycle (0.22 AW per cycle) in
       ``throughput_transmit_64b`` and 28.8 B per cycle in
       ``throughput_transmit_128b``, where the posted header credits of the
       link model (127 headers, returned after 1 us) hold the rate. With
       credits returned after 64 cycles the same tests gave 0.50 AW per cycle
       on both this version and the one before the ticket change (a run
       outside ``make test``).
     - allowed
     - No target of the requirements covers writes shorter than 256 bytes,
       and writes of 256 bytes are not limited (``throughput_transmit``).
   * - KI-129
     - ``make gate`` failed its smoke test on the netlists of the version
       before the layout block cuts: ``s_axi_rvalid`` was unknown in cycle
       1,541, in the first MMIO read. The reset check passed in cycle 217.
       ``make gate`` has not been run on the netlists of this version.
     - defect
     - Found by ``make gate``, and not traced. The answer planner asked the
       tag table for the link of a read's last tag, which is never written
       and whose flops have no reset, and it now asks for a link only when
       the next piece is taken. ``make gate`` on the tracker synthesized
       again with that change failed the same way in the same cycle, so the
       unknown comes from elsewhere. A waveform of the smoke test on the
       netlists is the next step. The RTL tests in Verilator start from
       random values and cannot show it.

Not covered
-----------

- Refused manager writes and the root port's own MSI in a drain are tested in
  ``dv/unit/transmit`` only. The top-level host model always answers OKAY.
- DR-17 is covered only through the posted ring case of ``dr2_ecc_double_bit_each_ram``.
- A NAK from the root port is not forced to arrive while the device replays,
  because the root port NAKs at once and the device's replay is short. The
  root port's NAK of a bad replay copy is tested.
- Slow LTSSM delays are used only in ``containment_slow_ltssm``.
- The rate at which the manager port issues short posted writes has no
  figure. A probe that sent 1,500 device writes of 4 or of 12 bytes at line
  rate with the host always ready saw one AW in about every second cycle, and
  the device waited for posted credit in about two thirds of the cycles. No
  test checks that rate.
