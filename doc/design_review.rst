Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and got only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show. A second reading of the
plan found DR-15 to DR-19. Cases found later by top-level tests and the
review of the pipelined latency budget are DR-20 to DR-31, and the review of
the second timing round, read before its stages were built, is DR-32 to DR-37.
The reading of the boundary and pick changes that followed, and the cases
that their tests found, are DR-38 to DR-44. The review of the rebuilt read
answer path, read before its parts were built, is DR-45 to DR-50, and DR-51
to DR-53 were found while they were built. DR-54 to DR-65 were found at the
block's ports by directed tests against the base specification, the AXI4
specification and the register map, and while they were mended. DR-66 and
DR-67 were found in the reduced configuration, and DR-68 to DR-71 in the
review of their mend. DR-72 was found by a probe with reads to a dead
device, DR-73 and DR-74 at the block's ports, and DR-75 at the block's ports
with sparse write strobes. The table keeps each fault, its severity, the fix
now in the specification, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The host holds AWREADY low until the posted ring is full of committed
       data. A duplicate or corrupted MWr then arrives and its payload is
       written past the committed pointer over the oldest unsent write. The
       rollback restores the pointer but not the data.
     - high
     - Uncommitted ring writes never pass the ring's read pointer, in the
       posted and the completion ring.
     - ``dv/unit/common`` ring test (never-pass rule); ``dv/unit/receive``
       rollback test; top level ``dr1_posted_ring_full_with_bad_tlps``
   * - DR-2
     - An uncorrectable ECC error in a RAM is reported, but the data is
       already on its way with a good LCRC, an OKAY R or full strobes before
       containment acts.
     - high
     - Bad data is stopped where it is read: the TLP is nullified, R returns
       SLVERR and all-ones from that beat, W carries WSTRB zero. Containment
       follows.
     - ``dv/unit/transmit`` posted ring injection; top level
       ``dr2_ecc_double_bit_each_ram``
   * - DR-3
     - A CPU MRd waits in ``lrc_tx_tl`` for credits past its timeout. The tag
       is answered, quarantined and reused, and when credits return two MRds
       leave with the same tag.
     - high
     - Deadline set at AXI acceptance. A timed-out request still queued is
       cancelled in ``lrc_tx_tl``. A tag is reused only after its TLP left or
       was cancelled (and, with DR-16, its completion arrived) or after link
       down.
     - ``dv/unit/transmit`` cancellation; ``dv/unit/outbound`` timeout tests;
       top level ``dr3_np_credits_withheld_past_timeout``
   * - DR-4
     - The reset pin asserts with the link up. The block restarts FC
       initialization, the partner stays DL_Active and never sends InitFC,
       and the block hangs.
     - high
     - The block leaves reset with the link-disable request asserted until
       the LTSSM reports link down.
     - ``dv/unit/ctrl`` reset test; top level ``reset_mid_traffic``
   * - DR-5
     - Containment release or a hot reset resets tags and slots while SLVERR
       answers still wait on a backpressured R, or while inbound ARs are
       outstanding.
     - high
     - Link down and release share one drain. The link-facing state is reset
       only after every outbound request is answered and accepted and the AXI
       manager is idle.
     - ``dv/unit/ctrl`` drain sequencing; Murphi containment model; top level
       ``dr5_hot_reset_with_requests_outstanding``
   * - DR-6
     - A header straddling into a beat plus two new starts complete three
       headers in one beat, and the receive side cannot stall.
     - medium
     - ``lrc_rx_tl`` decodes three header completions per beat.
     - ``dv/unit/receive`` three-header beats; top level
       ``dr6_three_headers_in_one_beat``
   * - DR-7
     - Eight 4 KB reads hold all 256 tags when the device dies. R drains one
       beat per cycle, so the last answer ends about 450 cycles past the
       bound.
     - high
     - One deadline per request, AR acceptance paced to one owed R beat per
       cycle, answers oldest first, each request timed out early by its own
       length.
     - ``dv/unit/outbound`` timeout storm with RREADY high; top level
       ``dr7_timeout_storm_answer_bound``
   * - DR-8
     - 256 outstanding 4-byte reads, completions two per beat. Each writes a
       whole line into one single-port bank, two writes per cycle.
     - high
     - Completion data goes into a DW-packed ring in arrival order with
       per-tag DW reservations.
     - ``dv/unit/receive`` completions packed two per beat; top level
       ``dr8_small_reads_completions_two_per_beat``
   * - DR-9
     - 32 non-posted header credits over a 1 us loop allow about 15 B per
       cycle of device reads.
     - medium
     - Advertise 127 NP header credits and return each when ``lrc_axi_in``
       accepts the read.
     - top level ``throughput_dma_read`` at MPS 128 and 256
   * - DR-10
     - 128 posted header and 2048 data credits exceed the unscaled limits.
     - medium
     - Advertise at most 127 and 2047, no scaled flow control.
     - link model check on every advertisement, in every top-level test
   * - DR-11
     - A device writes data, sends Assert_INTA, then a completion. The INTx
       makes no AXI write, never retires, and everything stamped behind it
       waits forever.
     - high
     - A posted entry that makes no AXI write retires in its turn once
       handled. INTx messages reach ``lrc_cfg`` from ``lrc_order``.
     - ``dv/unit/receive`` ordering test with INTx; top level
       ``msi_intx_behind_writes``
   * - DR-12
     - A drive writes data then a completion-queue entry on one AXI ID without
       waiting for B, and a fabric without ordered write observation makes the
       entry visible first.
     - high
     - Ordered observation of same-ID writes is a requirement on the inbound
       port. A strict-mode bit makes each posted write wait for the previous B.
     - ``dv/unit/transmit`` strict mode; top level
       ``strict_posted_with_reordering_host``
   * - DR-13
     - All tags are held by reads with RREADY low. A configuration write waits
       for a tag, and the doorbell writes behind it never reach the P queue.
     - medium
     - Separate P and NP interfaces into ``lrc_tx_tl``, eight tags reserved
       for non-posted writes, up to eight such writes parked in
       ``lrc_axi_out``.
     - ``dv/unit/outbound`` DR-13 test; top level
       ``dr13_config_write_with_tags_exhausted``
   * - DR-14
     - At MPS 128 each 128-byte read piece still owns a 256-byte slot, so the
       128 slots cover only 16 KB.
     - medium
     - Cut AXI reads at 256 bytes whatever MPS is, and form completions of at
       most MPS from a slot.
     - ``dv/unit/transmit`` completions at MPS 128; top level
       ``throughput_dma_read``
   * - DR-15
     - The device stops granting posted credits but keeps sending UpdateFC.
       The P queue and the data FIFO fill, the next write's AW is accepted and
       WREADY stays low. Queued writes already have their B, so no deadline
       covers anything, and every later AXI write hangs.
     - high
     - Every accepted AW has a deadline until its B, and the P queue head has
       a progress timer. Expiry of either triggers containment, and the drain
       takes the blocked data and answers the write.
     - ``dv/unit/outbound`` AW deadline; ``dv/unit/transmit`` P-head timer;
       top level ``dr15_posted_credit_withheld``,
       ``dr15_aw_deadline_w_refused``, ``dr15_aw_deadline_head_moving``
   * - DR-16
     - A read times out, its tag leaves quarantine one period later and is
       reused for a read of the same register. The device then answers the old
       read, and the stale value matches the new request.
     - high
     - A timed-out tag whose TLP was sent stays quarantined until its
       completion has fully arrived or the link goes down. Containment
       triggers at a limit of quarantined tags.
     - ``dv/unit/outbound`` late completion tests; top level
       ``dr16_late_completion_after_timeout``
   * - DR-17
     - One line of a device's data write has a double-bit error. Its beat goes
       out with WSTRB zero, but the completion-queue entry behind it leaves
       with full strobes before containment acts.
     - high
     - From the failing beat on, ``lrc_axi_in`` zeroes the strobes of every
       later write beat and stops retiring, without waiting for ``lrc_err``.
     - ``dv/unit/transmit`` posted ring injection
   * - DR-18
     - The drain waits only for AXI traffic, so software can release
       containment while the LTSSM is still on its way to Disabled. The link
       returns to L0 without going down and FC initialization never finishes.
     - high
     - The drain completes, and release is accepted, only after the LTSSM has
       reported link down following the disable request. This applies to
       every drain.
     - ``dv/unit/ctrl`` release refused before link down; Murphi containment
       model
   * - DR-19
     - With IDO completions enabled, a DMA read completion passes an earlier
       CPU write because the rule compared the completion's Requester ID with
       the write's. The device reads a flag before the descriptor it guards.
     - high
     - On transmit only RO lets a completion pass a posted write. The IDO rule
       compares the Completer ID with the posted request's Requester ID, and
       both are the root complex.
     - ``dv/unit/transmit`` ordering with IDO set; top level
       ``dr19_completion_behind_cpu_write_with_ido``
   * - DR-20
     - A 4 KB posted write waits behind a full W path at the smallest
       completion timeout. Its deadline was set at the timeout itself, so the
       containment trigger and the W beats that the drain still takes made
       its B 43 cycles late.
     - high
     - A write expires at the earlier of the timeout and acceptance plus the
       timeout plus 64, less the answer pipeline, 16 cycles of trigger and two
       cycles per W beat of its own burst. An AW held in the decode
       registers behind a stalled burst was at first left out, and
       ``write_deadline_aw_in_decode_s11`` to ``_s37`` now test that case.
     - ``dv/unit/outbound`` ``test_write_deadline_budget``; top level
       ``dr15_aw_deadline_head_moving``, ``write_deadline_4k_smallest_timeout``
   * - DR-21
     - All eight non-posted write tags are quarantined after timeouts. An
       ECAM write and an I/O write park and get no B until a drain, far past
       the bound.
     - high
     - A parked write that never got a tag leaves the park at its deadline
       without a TLP and is answered SLVERR. It is never sent afterwards.
     - ``dv/unit/outbound`` ``test_parked_write_expires``; top level
       ``parked_np_write_tags_quarantined``
   * - DR-22
     - Reads to a dead device accepted back to back timed out 34 cycles after
       the timeout and were answered one per 3 to 4 cycles, so the twelfth of
       32 one-beat reads missed the bound. Storm and quarantine containment
       followed 34 to 53 cycles after the timeouts were due.
     - high
     - A read expires at acceptance plus the timeout, less 8 cycles and its
       own beats. The age pick keeps the next ready read while the planner is
       busy, and an expired read is loaded with its first piece, so timeout
       answers leave one beat per cycle.
     - ``dv/unit/outbound`` ``test_timeout_answers_back_to_back``; top level
       ``timeout_answer_bound_single_beat_reads``, ``trigger_latency_storm``,
       ``trigger_latency_quarantine``
   * - DR-23
     - Containment triggers while a 512-byte read split over four tags is half
       answered on R, or an uncorrectable ECC error hits the completion ring
       in mid-burst, or a completion of a later tag arrives in the trigger
       cycle.
     - high
     - Covered by the existing answer rules: every beat from the first failed
       one is SLVERR with all-ones data, one RLAST, no late data on R.
     - top level ``contain_split_read_err_fatal``,
       ``contain_split_read_ring_ecc``, ``contain_split_read_cpl_at_trigger``
   * - DR-24
     - ``lrc_tx_tl`` pauses inside a TLP whose data has not arrived. The
       physical layer sees a gap inside the TLP, and ACK and UpdateFC DLLPs
       wait behind it.
     - high
     - ``lrc_dl_tx`` starts a TLP only when its last beat is in the input
       register, so every following beat can leave back to back. The link
       model fails a test on a gap.
     - ``dv/unit/dl_tx`` ``test_paused_input``; link model gap check in every
       top-level test
   * - DR-25
     - With seeds 11 and 23 of the random initial state, clocked assertions
       judged random state at time 0, before the synchronized reset.
     - medium
     - Every assertion is armed by an ``lrc_reset_seen`` instance once its
       reset has been applied. No design state depends on initial values.
     - top level ``test_top_initial_state`` (ten tests on seeds 11 and 23)
   * - DR-26
     - A 64-byte read answered by one 16-DW completion finishes its tag while
       R is idle. The payload straddles two ring lines at 15 of 16 ring
       offsets, so a forward from one line register cannot serve it and the
       ring read costs a cycle more than the budget.
     - high
     - The tag tracker starts the first beat of a one-tag read in the release
       cycle, reading the ring line named by the release. Every R beat is
       now one access of two adjacent ring lines, so a beat that spans two
       lines costs no extra cycle.
     - top level ``latency_cpl_to_r``, over every ring offset
   * - DR-27
     - Reads on IDs 0 and 1 are outstanding and the device answers the
       younger first while R is idle. Its R leaves 16 cycles after the
       completion, through the three-step ready pick.
     - high
     - Fixed when the read answer path of the tag tracker was rebuilt (see
       its unit notes).
     - top level ``latency_cpl_to_r`` with the younger read completed first
       (12 cycles)
   * - DR-28
     - Three one-beat reads on three IDs are accepted in consecutive cycles.
       The third enters a non-empty NP queue, its head comes from the register
       file a cycle later, and its MRd leaves 14 cycles after its AR.
     - medium
     - Not fixed. The queue bypasses into the head register only when it is
       empty. Listed as KI-37.
     - no test yet
   * - DR-29
     - A one-beat completion brings its header and its verdict in the same
       beat, so a tag lookup started from the header gains no cycle, and a
       registered tag storage read would feed the ring positions.
     - medium
     - ``cpl_match`` answers one cycle after ``cpl_lookup`` from register
       file outputs plus small compares, and the check stage of
       ``lrc_rx_tl`` prepares both outcomes.
     - ``dv/unit/receive``; top level ``latency_cpl_to_r``
   * - DR-30
     - The ring write stage keeps the room check, the lap check and the macro
       write in one cycle.
     - medium
     - The commit stage checks room against its own copies of the ring
       pointers and a registered free pointer, which can only understate
       room. The rings never refuse an append.
     - ``dv/unit/receive`` ring pointer assertions; ``make synth``
   * - DR-31
     - The latency test issues 32-byte reads at the 64-byte size, so its
       completions take two beats, and it reports only its worst value over
       ring offsets it does not control.
     - low
     - Not changed. Listed with KI-5.
     - ``latency_cpl_to_r``
   * - DR-32
     - The completion lookup between ``lrc_rx_tl`` and the tag tracker gets a
       register stage of its own. A 32-byte read whose first beat spans two
       ring lines already takes 12 cycles from its completion to RVALID, so
       the extra receive cycle makes it 13.
     - high
     - No receive cycle is added. ``lrc_dl_rx`` forms the lookups while each
       beat waits for its LCRC verdict and sends them from a register.
     - top level ``latency_cpl_to_r`` (sizes, ring offsets and ID orders
       swept); ``make synth`` of ``lrc_dl_rx`` and ``lrc_rx_tl``
   * - DR-33
     - The release decides from one-bit flags only and checks the lower
       address of a first piece a cycle later. A device sends a completion
       twice, the tag is freed and taken again for a read at another low
       address, and the stale copy completes the new read, whose first beat
       leaves on R with OKAY before the late check marks it.
     - high
     - The lower address of every tag stays in flops, and the release cycle
       rejects a first piece whose lower address differs, as before. The
       direct load matches a first piece on all seven lower address bits.
     - no test: the receive stand-in of ``dv/unit/outbound`` releases every
       completion right after its lookup (KI-11)
   * - DR-34
     - A timeout walk that follows the piece chain of an expired read from its
       first tag runs through tags that the planner already consumed and freed,
       and times out a tag of another read that took one of them.
     - high
     - A walk that falls behind the planner jumps to the planner's piece, and
       an assertion checks that every walked tag belongs to the walked read.
     - assertion in ``lrc_tag_order``; ``test_expiry_tags_reused`` does not
       produce this order (KI-48)
   * - DR-35
     - A write deadline that counts the W beats owed to earlier writes makes a
       healthy queue of two 256-beat narrow bursts expire at a timeout of
       1,500 cycles and trigger containment.
     - medium
     - An AW is held while 64 or more beats are owed, so a deadline counts at
       most 319 beats, and the completion timeout register has a floor of
       1,024 cycles, derived in the specification.
     - ``test_queued_writes_healthy`` (1,500 cycles); ``test_cpl_timeout_floor``
   * - DR-36
     - A completion released between the timeout report of its read and the
       timeout of its tag is accepted and its tag freed, while the read is
       answered SLVERR, and no unexpected completion is logged.
     - medium
     - Exactly one response still leaves. The interface document states this
       outcome (KI-47).
     - no test
   * - DR-37
     - Every unit registers ``drain`` once at its input. ``lrc_err`` would take
       the empty and answered flags of units that have not yet seen the drain,
       and the quarantine count of the tracker is cleared a cycle late.
     - medium
     - ``lrc_err`` reads the drain status only after the drain has been high
       for two cycles and ignores the quarantine limit for two cycles after a
       drain.
     - top level ``test_top_contain.py`` (all seven triggers)
   * - DR-38
     - ARREADY from a register cannot see the length of an AR that has just
       arrived, so an AR offered less than 256 cycles after the previous AR
       handshake waits one cycle for the pacing. From ARVALID, such a read
       takes 13 cycles to its MRd with no contention.
     - medium
     - Fixed as DR-50: ARREADY is also high when no read is owed, and an AR
       that waits is copied from the port into the match register.
     - ``test_ar_pacing``, ``test_ar_to_np_from_arvalid``
       (``dv/unit/outbound``), ``latency_ar_to_tlp``
   * - DR-39
     - With the arrivals registered in ``lrc_order``, a completion released
       in the cycle after its commit takes its stamp through the requester ID
       table in that same cycle, and a posted head popped before its arrival
       is counted would let a completion pass it.
     - medium
     - The completion stamp is bypassed inside ``lrc_order`` (``cpl_head_late``)
       and compared with the arrived count of the same cycle. An assertion
       checks that a posted head is never popped before it is counted.
     - order proof; ``test_completion_behind_write_of_same_beat``
       (``dv/unit/receive``); ``latency_cpl_to_r``
   * - DR-40
     - A ready read picked while the planner is busy freezes the pick and its
       runner-up, so an older read that turns ready meanwhile, or one that
       waits behind a short read of its own ID, is passed by a younger one.
       A storm answered its worst read 3,063 cycles after its AR at a timeout
       of 3,000.
     - high
     - The pick and runner-up stay the two oldest ready reads while the offer
       waits, and same-ID chains queue behind their head. A read eligible for
       three cycles is never passed.
     - ``cocotb_outbound_pick`` (``dv/unit/outbound``), worst 2,998
   * - DR-41
     - The answer bound relies on R running one beat per cycle, but a data
       answer whose completion ring lines are not aligned to the AXI beat runs
       at half rate, and a younger read whose data is ready holds R ahead of
       an older read that times out later.
     - high
     - Fixed by the two-line completion ring reads (DR-46) and the read
       load rule (DR-45).
     - ``timeout_storm_s61`` to ``s64`` (``dv/top/test_top_timeout.py``),
       ``r_rate_after_unaligned_completion`` (``dv/top/test_top_perf.py``)
   * - DR-42
     - A memory read tag take and a park tag take land in the same cycle, and
       the tag table records one take per cycle, so the read's record is lost
       and its completion never matches.
     - high
     - A read piece waits in a cycle in which the park takes a tag, and an
       assertion covers every read take.
     - ``test_deadline_reports_together`` (``dv/unit/outbound``)
   * - DR-43
     - A drain that arrives while only the tail chunk of a TLP is pending in
       the frame stage of ``lrc_dl_tx`` drops the tail, although the TLP's
       index entry and sequence number are already written.
     - medium
     - The tail is appended during the drain, and a TLP cut before its last
       beat is taken back out of the replay ring.
     - ``test_drain_cut_without_link_reset`` (``dv/unit/dl_tx``); replay proof
   * - DR-44
     - Registering the APB request adds a wait state to bridge register
       accesses, and the register notes gave three wait states for
       configuration space accesses where the unit contracts give four.
     - low
     - Bridge registers answer with two wait states, configuration space and
       containment registers with four, as the register notes now state.
     - ``test_apb_wait_states`` (``dv/unit/ctrl``)
   * - DR-45
     - Timeout 3,000. An older one-beat read to a slow device is close to its
       expiry while a younger read of 256 beats on another ID is ready and
       held as the pick. The older read's completion arrives 15 cycles before
       its expiry, the stale pick loads the long read, and the older read
       leaves about 184 cycles past its bound. A drain that makes every read
       ready at once does the same.
     - high
     - A read is loaded only if its last beat leaves before the expiry of
       every older read not yet loaded, and a held read that turns ready is
       loaded ahead of the registered pick and of a direct load.
     - ``younger_burst_before_expiry_s71`` .. ``_s73``,
       ``younger_burst_contained_before_expiry_s71`` .. ``_s73``
       (``dv/top/test_top_timeout.py``), ``test_load_rule_long_younger``
       (``dv/unit/outbound``)
   * - DR-46
     - After a 60-byte completion leaves the ring at DW 15 of a line, three
       4 KB reads whose 64-byte completions arrive interleaved need two fresh
       ring lines for every beat, so R runs at 32 B per cycle and a read to a
       dead device queued behind them answers late.
     - high
     - The completion ring is read two adjacent lines at a time from two
       register-file banks of even and odd lines, and writes never take a
       read cycle.
     - ``r_rate_interleaved_completions`` (``dv/top/test_top_perf.py``),
       ``timeout_storm_interleaved_s81`` .. ``_s83``
   * - DR-47
     - ``lrc_order`` holds a completion in its arrival register one cycle
       before its earliest release, but resolving a release ahead of time
       takes a register and a 256-entry select, so a lookahead taken there
       slips the release by a cycle.
     - high
     - The tracker takes each completion as ``lrc_rx_tl`` queues it
       (``cpl_ahead``), two cycles before its earliest release, and resolves
       it into registers a cycle before the release. The two-line ring access
       removes the extra cycle of a first beat over two lines. The tracker
       meets the clock alone and in the full design (``make synth``).
     - ``latency_cpl_to_r``, ``latency_cpl_to_r_split``
       (``dv/top/test_top_dma.py``), 12 cycles, and
       ``test_releases_held_past_lookahead`` (``dv/unit/outbound``)
   * - DR-48
     - A 4 KB read answered in 64 completions of 64 bytes sent back to back.
       The release of the last one loads the read and reads the lines of its
       first beat at once, a cycle before that beat is planned, while the
       second beat is read only when it is planned, so R idles a cycle after
       the first beat.
     - low
     - The release only loads the read, and its first beat is planned with
       its ring read in the next cycle, like every later beat. The cycle is
       the spare of the completion to RVALID budget.
     - ``r_back_to_back_releases_aligned``, ``r_back_to_back_releases_unaligned``
       (``dv/top/test_top_perf.py``), no idle cycle
   * - DR-49
     - Default timeout. A read to a dead device is near its expiry, and a
       one-beat read to a healthy device on another ID completes 200 cycles
       before it. A fixed hold window before an expiry would leave R idle for
       those 200 cycles, and with dead reads every 200 cycles a healthy read
       would wait about a whole timeout.
     - medium
     - The hold depends on the held read's own length: it is loaded when its
       last beat leaves before the earliest expiry of an older read not yet
       loaded.
     - ``short_read_before_older_expiry`` (``dv/top/test_top_timeout.py``)
   * - DR-50
     - Read A is in flight to one device. 100 cycles later read B goes to an
       idle device. ARREADY is low because an AR was accepted less than 256
       cycles before and a beat of A is owed, so B's MRd leaves 13 cycles
       after ARVALID with nothing contending.
     - medium
     - ARREADY is also high when no read is owed. An AR that waits for the
       pacing is copied from the port and goes straight into the match
       register at its handshake, so its MRd leaves 12 cycles after ARVALID.
     - ``latency_ar_to_tlp`` (``dv/top/test_top_mmio.py``),
       ``test_ar_to_np_from_arvalid`` (``dv/unit/outbound``)
   * - DR-51
     - A completion ring line whose write waited for the previous lap to be
       released is written in the cycle in which it becomes readable. The
       register file returns the old row for a read of that row in the same
       cycle, so the reader gets stale data.
     - high
     - The banks are written a cycle after the write decision, and the
       writes of the read cycle and of the cycle before are forwarded to a
       read.
     - ``read_in_release_cycle`` and ``read_after_release_cycle``
       (``dv/unit/common/cocotb_ring.py``), which fail with the same-cycle
       and the previous-cycle forwarding removed. The ring proof harness
       simulation and the bounded ``data_pairs`` proof do not reach the
       case.
   * - DR-52
     - The replay ring is nearly full and its free position lies inside a
       line. The open line is written whole, over DWs of the previous lap that
       are not yet acknowledged, and a replay sends wrong data with a good
       LCRC.
     - high
     - Ring room is counted from the start of the free position's line, which
       costs at most 15 DWs of room.
     - ``test_ring_full_in_free_line`` (``dv/unit/dl_tx``); replay proof
   * - DR-53
     - A device that waits in FC_INIT2 for the root port's InitFC2 set never
       gets it, and leaves FC_INIT2 only on the first periodic UpdateFC.
     - medium
     - The root port sends an InitFC2 set for P, NP and Cpl in FC_INIT2 and
       enters DL_Active only after that set has left.
     - ``test_initfc2_set_in_init2`` (``dv/unit/dl_tx``),
       ``fc_init2_link_up_to_dl_active`` (``dv/top/test_top_link.py``)
   * - DR-54
     - A WRAP write whose wrap region ends at a 4 KB page end and that does
       not start at the region base. The W beat walk cuts the next beat
       address to 12 bits before the wrap compare, so the beats after the top
       of the region go to the start of the page.
     - high
     - The walk compares the last byte of the beat with the last byte of the
       region, without cutting the address.
     - ``wrap_write_page_end``, ``wrap_write_narrow_page_end``
       (``dv/top/test_top_outbound.py``); ``test_wrap_page_end``
       (``dv/unit/outbound``)
   * - DR-55
     - A WRAP read whose wrap region ends at a 4 KB page end. The planner's
       beat walk has the same 12-bit cut, so the wrapped beats are planned
       from the wrong completion ring lines, return SLVERR and trigger
       containment through the ECC check.
     - high
     - The planner compares the uncut next beat address with the wrap end.
     - ``wrap_read_page_end_32b``, ``_8b``, ``_256b``
       (``dv/top/test_top_outbound.py``); ``test_wrap_at_page_end``
       (``dv/unit/outbound``)
   * - DR-56
     - Completion Timeout Disable, or a CPL_TIMEOUT of 2^31 cycles or more.
       Deadlines are compared by the sign of a 32-bit difference, so every
       read times out at once and ten of them contain the port as a storm.
     - high
     - The timeout is capped at 0x7FFFFFFF cycles. Larger CPL_TIMEOUT writes
       store the cap and Timeout Disable selects it. Every deadline compare
       asserts an offset below 2^31.
     - ``timeout_ceiling_*``, ``cpl_timeout_readback``
       (``dv/top/test_top_outbound.py``); ``test_cpl_timeout_floor``
       (``dv/unit/ctrl``); ``test_timeout_ceiling`` (``dv/unit/outbound``)
   * - DR-57
     - A device sends posted TLPs past its credits while AWREADY is held low,
       with receiver overflow set non-fatal. The dropped TLP counts as
       received, the room of the class wraps to a large value, and every
       later TLP is written into a full header queue and posted ring.
     - high
     - Overflow is the base specification's modular check, the room after
       the TLP read as a signed value, for both classes, headers and data.
     - ``rx_overflow_posted``, ``rx_overflow_np_reads``
       (``dv/top/test_top_receive.py``); overflow tests of
       ``dv/unit/receive``
   * - DR-58
     - The host offers the W data of an accepted write 3,000 cycles after
       its AW, at a timeout of 1,024. The write deadline expires and the port
       is contained for a host that AXI4 allows to be slow.
     - high
     - A write's deadline pauses in every cycle before its last W handshake
       in which WVALID is low, and still runs while the block refuses
       offered data.
     - ``late_w_data_single_beat``, ``late_w_data_second_beat``,
       ``write_deadline_w_offered_credits_trickled``
       (``dv/top/test_top_outbound.py``); ``test_late_w_data``
       (``dv/unit/outbound``)
   * - DR-59
     - BREADY is held low and four posted writes wait in the P queue for
       credits when containment is triggered. Their B responses are loaded
       after the drain with the OKAY of their done events, although the drain
       discarded their MWr.
     - high
     - A B loaded while the drain is set is SLVERR. Only a B already on the
       channel keeps its response.
     - ``posted_b_at_trigger_d20``, ``_d40``, ``_d60``
       (``dv/top/test_top_outbound.py``); ``test_drain_b_held``
       (``dv/unit/outbound``)
   * - DR-60
     - CRS Software Visibility is advertised and its enable is writable, but a
       Vendor ID read completed with CRS returns all-ones, so enumeration takes
       a device that is still initializing for an empty slot.
     - medium
     - The enable reaches the settings. A configuration read that includes
       both Vendor ID bytes is not re-issued when the enable is set and
       returns 0001h with all-ones in its other bytes.
     - ``crs_visible_vendor_id``, ``crs_hidden_vendor_id``,
       ``crs_visible_other_bytes`` (``dv/top/test_top_outbound.py``);
       ``test_crs_visible_vendor_id`` (``dv/unit/outbound``)
   * - DR-61
     - SERR# Enable is set and every Device Control reporting enable is
       clear. A poisoned device write is logged but not reported to the root
       error status.
     - medium
     - SERR# Enable enables the reporting of the root port's own non-fatal
       and fatal errors beside the Device Control enables.
     - ``serr_enable_poisoned_write``,
       ``serr_enable_correctable_unreported``
       (``dv/top/test_top_receive.py``); ``test_error_logging_random``
       (``dv/unit/ctrl``)
   * - DR-62
     - ``LRC_FORMAL_CONFIG`` advertises the default credits against 8-entry
       header queues and a 1 KB posted ring, so legal device traffic
       overflows the queues. The completion ring lines carry bits above the
       smaller ring, and the posted data credit release compare works at the
       default width, so credits are never returned after the ring wraps.
     - medium
     - Credits, ring positions and line numbers follow the configuration
       struct. One posted data credit is held back so that the release
       compare never meets a full ring.
     - ``reduced_initfc_fits_buffers``, ``reduced_device_reads``,
       ``reduced_device_writes``, ``reduced_cpu_reads``
       (``dv/top/test_top_receive.py``); ``test_rx_tl_reduced``
       (``dv/unit/receive``); ``test_reduced_ring_lines``
       (``dv/unit/outbound``)
   * - DR-63
     - The link goes down while a TLP is half received. The CRC lanes never
       learn that the packet was abandoned, and the lane's framing assertion
       fires when the next packet starts.
     - low
     - Every CRC lane takes an abandon input from the signal that drops the
       packet upstream (link down or link reset on receive, a discarded TLP
       on transmit).
     - ``link_down_mid_tlp``, ``link_down_cut_*``
       (``dv/top/test_top_receive.py``); ``abandoned_packets``
       (``dv/unit/common``); ``link_down_in_mid_tlp`` (``dv/unit/dl_rx``)
   * - DR-64
     - The synchronized reset enters every unit as ``rst_n``, which the SDC
       false-paths, so the release of every unit's reset is timed in no run
       and layout never buffers it for recovery or removal.
     - medium
     - ``rst_n`` of a unit has port delays tied to the clock tree, recovery
       and removal are timed at both corners, and only the raw reset into
       ``lrc_rst_sync`` stays a false path.
     - ``make pnr`` (recovery and removal columns)
   * - DR-65
     - A non-posted request of 16 DWs or more that fails its checks (an
       AtomicOp answered UR) keeps its data credits in a 2-bit field of its
       UR or CA entry, so most of them are never returned.
     - medium
     - The entry holds every NP data credit of its request.
     - ``test_wide_atomic_credits`` (``dv/unit/receive``)
   * - DR-66
     - ``LRC_FORMAL_CONFIG`` has 6 read tags and an 8-entry completion
       queue. Six CPU reads of 128 bytes leave while an earlier device MWr
       waits for its B, and the device answers each with two completions
       split at the 64-byte RCB. Every completion waits behind the MWr, and
       the twelfth overflows the queue, although completions are advertised
       infinite. Nothing derived the queue depth from the tags.
     - high
     - ``cpl_hdr_depth`` must be at least twice the read tags plus the
       non-posted tags, and ``lrc_top`` stops elaboration otherwise.
       ``LRC_FORMAL_CONFIG`` has 128 entries for its 126 completions.
     - ``reduced_cpl_queue_six_reads``, ``reduced_cpl_queue_every_read_tag``,
       ``reduced_4kb_reads_every_id`` (``dv/top/test_top_reduced.py``);
       ``test_config_rules_slang``, ``test_config_rules_verilator``
       (``dv/top/test_config_rules.py``)
   * - DR-67
     - With ``LRC_FORMAL_CONFIG`` (6 read tags, 1 KB completion ring) a CPU
       read of 13 beats of 64 bytes takes all six read tags, which complete
       and wait for a seventh piece that only the read's own answer can
       free. No R beat leaves, and at the read's timeout an assertion of
       ``lrc_tag_order`` fails. Any configuration with fewer read tags or
       less ring than one 4 KB read has this deadlock.
     - high
     - Every configuration must have 32 read tags and a completion ring of
       at least 1,088 DWs with at most 48 non-posted tags, so that a 4 KB
       read alone finds room for its reservation (DR-69, DR-72). ``lrc_top`` stops
       elaboration otherwise. ``LRC_FORMAL_CONFIG`` has 62 read tags and an
       8 KB ring.
     - ``reduced_read_thirteen_beats``, ``reduced_read_4kb``,
       ``reduced_read_thirteen_beats_slow_device``
       (``dv/top/test_top_reduced.py``); ``test_config_rules_slang``,
       ``test_config_rules_verilator`` (``dv/top/test_config_rules.py``);
       ``test_reduced_ring_lines`` (``dv/unit/outbound``)
   * - DR-68
     - The host sends a FIXED read of 256 beats of 64 bytes to a live device.
       Every beat is a read piece with a tag of its own, so the read holds all
       248 read tags, waits for tags that only its own answer frees, and an
       assertion of ``lrc_tag_order`` fails at its timeout. An INCR read
       across 4 KB keeps sending MRds round its own page and stops on the
       same assertion. A read of burst type 3 is cut into pieces as INCR but
       planned as FIXED by the answer side and stalls after its first beats.
       WRAP bursts from an address off their beat size and beats of 128 bytes
       make TLPs with OKAY. FIXED bursts of more than 16 beats, WRAP bursts of
       other lengths than 2, 4, 8 and 16 or off their beat size, INCR bursts
       across 4 KB, burst type 3 and size 7 break the AXI4 rules but were
       accepted.
     - medium
     - The decode answers those bursts with SLVERR and no TLP, like a wide
       I/O access. A refused write takes its W beats before its B.
     - ``refused_fixed_read_256``, ``refused_bursts_and_limits``
       (``dv/top/test_top_refused.py``); ``test_fixed_read_past_tags``,
       ``test_bursts_outside_axi4``, ``test_reserved_unaligned_wide``
       (``dv/unit/outbound``)
   * - DR-69
     - Seven slow 4 KB reads and a 2 KB read hold 240 read tags, and a 4 KB
       read to a fast target takes the last 8. Its completions arrive first,
       so its first record is the oldest, and the slow answers queue behind
       it with their ring space still reserved. A read tag was offered only
       while at most 8,128 DWs were reserved, so the fast read stopped at 15
       of its 32 pieces and waited for its own answer until its timeout. The
       reduced configuration fails the same way with an 8 KB ring.
     - high
     - The first piece of a read reserves 32 DWs for every piece of its AR,
       and later pieces need only a free tag. A read that waits for room
       holds no tag, so no held record belongs to a read that is still
       taking pieces.
     - ``test_ring_behind_own_record``,
       ``test_ring_behind_own_record_reduced`` (``dv/unit/outbound``);
       ``partial_read_freed_before_deadline`` (``dv/top/test_top_partial.py``)
   * - DR-70
     - A 256-byte read has its first tag answered at once and its second
       8,000 cycles late. Behind it, 1,200 quick 4-byte reads are answered
       and their tags freed and taken again, but their records queue behind
       the held first record. The 1,025th record overwrote one still in use.
       The bound of two records per tag and life holds only for answers in
       order.
     - high
     - The first piece of a read also reserves two records for every piece,
       and a non-posted tag reserves one. Unused records return when the
       tag completes or is cancelled, and the rest as the free pointer
       passes them.
     - ``test_records_behind_late_tag`` (``dv/unit/outbound``)
   * - DR-71
     - With the ring reserved per read, one traffic seed of the pick test
       shows a younger 2-beat read loaded while two older 3-beat reads had
       been eligible for four cycles. The load rule's reference ticket was
       loaded 11 cycles before its expiry and stayed the reference for four
       more cycles, so the longer reads stopped fitting and left the pick
       registers. The read pick stated a bound of three cycles against the
       oldest ticket not loaded, with no such lag.
     - low
     - No design change, because the lag only holds reads back and the next
       reference expires later. The tag tracker's Load rule states the lag,
       and a ticket fits against the oldest ticket not loaded four cycles
       before.
     - ``test_pick_rule_mixed`` (``dv/unit/outbound``), whose monitor counts
       the lag, also for a reference ticket that has retired
   * - DR-72
     - Fifteen FIXED reads of 16 beats on IDs 1, 2 and 3, issued back to back
       to a device that never answers, then a 4 KB INCR read on ID 0, at a
       timeout of 3,000. Every FIXED beat is a piece of its own, and the
       planner planned a piece that followed a one-beat piece one cycle late.
       A FIXED read of L beats took 2L - 1 cycles on R against the L cycles
       of the AR pacing, and reads were answered up to 3,218 cycles after
       their AR.
     - medium
     - The planner names the next piece's tag to the table once the current
       piece has its answer, and a piece that moves on without a look tag
       follows the link of its tag in the same cycle. One-beat pieces are
       planned one per cycle, and only a piece that waits costs the one
       behind it a cycle.
     - ``test_fixed_storm_narrow``, ``_wide``, ``_one_id``, ``_spare_tags``
       and ``test_incr_storm_crossing`` (``dv/unit/outbound``), and
       ``fixed_reads_dead_device`` and ``one_beat_piece_reads_dead_device``
       (``test_top_fixed.py``)
   * - DR-73
     - In the default configuration the host gives every B 3,000 cycles
       after the last W beat, and after one earlier 4-byte write the device
       sends back to back MWrs of 16 bytes, seven of 4,096 bytes, one of
       4,048 bytes and one of 16 bytes, all 2,047 advertised posted data
       credits. The last DWs of the 4,048-byte MWr are committed in the line
       of the oldest unreleased DWs one lap on, and ``lrc_ring`` holds that
       line write back until the lap is released. ``lrc_axi_in`` reads writes
       ahead of their B, so the write reaches AXI with 7 DWs of the previous
       lap and no assertion fires. The reduced configuration does the same in
       random writes at MPS 512.
     - high
     - Neither receive ring is filled past one 64-byte line short of its
       size, so a line write never waits. Posted data credits are the ring in
       16-byte units less four, the commit stage checks room against the same
       limit, and at most 48 non-posted tags keep expected completions within
       it.
     - ``fill_to_limit_one_lap_ahead`` and the read-ahead consumer of the
       ring test (``dv/unit/common``); the ``lrc_ring`` proof, which checks
       every committed DW; ``np_tags_past_margin`` of
       ``test_config_rules_slang``; ``posted_ring_lap_default`` and
       ``posted_ring_random_s91``, ``_s92`` and ``_s94``
       (``test_top_posted_ring.py``)
   * - DR-74
     - Device Capabilities gave a Max_Payload_Size Supported of 4,096 bytes
       in every configuration. ``LRC_FORMAL_CONFIG`` advertised 63 posted
       data credits for its 1 KB posted ring, below the base specification's
       minimum for that payload. At MPS 4,096 a device could never send a
       4,096-byte MWr, and its posted traffic stopped for good.
     - medium
     - Max_Payload_Size Supported is the largest of 128 to 4,096 bytes that
       the posted data credits cover, 512 bytes in ``LRC_FORMAL_CONFIG``.
       ``lrc_top`` stops elaboration when the credits cover no 128-byte
       payload.
     - ``formal_config`` of ``test_config_rules_slang`` elaborates the rule,
       and ``payload_supported_reduced`` and ``payload_supported_default``
       (``test_top_posted_ring.py``) read the value and send writes of that
       payload
   * - DR-75
     - At a 1,024-cycle timeout, a 4 KB write of 64-byte beats with WSTRB
       0x5555555555555555 leaves as 1,024 one-DW MWrs at one TLP per cycle,
       and its deadline passed about 920 cycles after its AW, which
       triggered containment on a healthy link. A write of 256 16-byte beats
       failed the same way with those strobes, and with full strobes when 63
       beats were owed ahead of it, because the block takes a 16-byte beat
       every other cycle. The deadline counted W beats as if the block took
       one per cycle.
     - high
     - A beat that forms several TLPs is charged for one. Cycles in which no
       W beat is taken while such a beat's TLPs are sent pause the deadline
       until the write's last TLP has left, except while the P queue refuses
       the last TLP of a beat, so a write whose data cannot leave still
       expires. A chunk of one beat that forms one run leaves the emitter
       when its run is found, and a beat that arrives while a chunk waits in
       the fill buffer is held in a spare beat, so narrow beats with full
       strobes are taken one per cycle and charged one cycle each.
     - ``test_alternate_bytes_full_beats``,
       ``test_alternate_bytes_narrow_beats``,
       ``test_alternate_bytes_behind_owed_beats``,
       ``test_full_narrow_beats_behind_owed_beats``,
       ``test_random_strobes_slow_posted_queue``,
       ``test_alternate_bytes_trickled_credits_expire``
       (``dv/unit/outbound``), and ``sparse_write_64_beats_smallest_timeout``,
       ``sparse_write_256_beats_smallest_timeout`` and
       ``reduced_random_strobe_writes_s121`` to ``_s123``
       (``test_top_sparse.py``)
