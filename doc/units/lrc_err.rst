lrc_err
=======

``lrc_err`` collects the errors that every unit detects and the error
messages received from below, logs them in the vendor-specific capability,
drives the error lines and the root error interrupt, and runs the one drain
that both link down and containment use. It owns the vendor capability
registers, which ``lrc_cfg`` reaches through ``vsec_request``.

Error kinds
-----------

Every unit reports an ``err_report_t`` per cycle: one bit per error kind and
at most one header to log. Bit positions in ERR_STATUS, ERR_MASK and
ERR_SEVERITY are the ``err_kind_e`` values. Correctable kinds have no
severity bit. Uncorrectable kinds are fatal when their severity bit is set.

==== ======================== ============= ==================
Bit  Kind                     Class         Default severity
==== ======================== ============= ==================
0    Bad TLP                  correctable
1    Bad DLLP                 correctable
2    Replay timer timeout     correctable
3    REPLAY_NUM rollover      correctable
4    Receiver error           correctable
5    Corrected internal error correctable
6    DL protocol error        uncorrectable fatal
7    Surprise down            uncorrectable fatal
8    Poisoned TLP             uncorrectable non-fatal
9    FC protocol error        uncorrectable fatal
10   Completion timeout       uncorrectable non-fatal
11   Completer abort          uncorrectable non-fatal
12   Unexpected completion    uncorrectable non-fatal
13   Receiver overflow        uncorrectable fatal
14   Malformed TLP            uncorrectable fatal
15   ECRC error               uncorrectable non-fatal
16   Unsupported request      uncorrectable non-fatal
17   Uncorrectable internal   uncorrectable fatal
==== ======================== ============= ==================

``lrc_err`` detects surprise down itself. It is a fall of ``link_up`` while
neither the disable request nor the hot-reset request is asserted, and no such
request has been made since the link last came up. We remember the request
until the link is up again because the LTSSM can report the fall after
software has cleared Secondary Bus Reset. Surprise down is reported as the
last source, after every unit, and logs no header. At its default severity it
triggers containment, so the port stays disabled until software releases it.

Logging
-------

Reports are registered on entry, and every rule below acts on the registered
reports of one cycle.

- ERR_STATUS records every reported kind, masked or not. Device Status
  (through ``err_detected``) does the same, by class and severity, and sets
  Unsupported Request Detected for kind 16.
- The first error pointer takes the first unmasked uncorrectable error while
  it is not valid. Within one cycle the lowest reporter index wins. Within a
  reporter the kind it logs a header for wins when that kind is an unmasked
  uncorrectable error, otherwise the lowest such kind wins without a header.
- The header log is written only with the first error pointer, so it always
  belongs to the error the pointer names. HDR_VALID tells whether it does.
- Clearing the status bit that the pointer names re-arms the pointer. The
  header log keeps its old contents with HDR_VALID clear.

Reporting
---------

An own error is reported when it is unmasked and the Device Control
reporting enable of its class is set, or, for a non-fatal or fatal error, when
Command SERR# Enable is set. Unsupported Request also needs the UR reporting
enable. A reported own error counts as an error message from the root port's
own requester ID. Own errors and received ERR_COR, ERR_NONFATAL and
ERR_FATAL messages set ROOT_ERR_STATUS and the source IDs in the usual way of
a root port: the first message of a class records its source ID, and a later
one sets the matching multiple bit. An own error and a message in the same
cycle record the own ID and set the multiple bit.

=============== ======================================================
Output          Condition
=============== ======================================================
err_cor         ROOT_ERR_STATUS COR and Root Control SERR on correctable
err_nonfatal    ROOT_ERR_STATUS NONFATAL and Root Control SERR on non-fatal
err_fatal       ROOT_ERR_STATUS FATAL and Root Control SERR on fatal
err_interrupt   any of COR, NONFATAL, FATAL with its ROOT_ERR_COMMAND enable
=============== ======================================================

The outputs are levels and drop when software clears the status bit.
``lrc_cfg`` turns ``err_interrupt`` into an MSI or INTA.

Drain and containment
---------------------

One state machine holds the link disable request and sequences the drain.

============ ====================================================================
State        Outputs and exit
============ ====================================================================
RESET_HOLD   disable request high, no drain. Left for RUN once the LTSSM reports
             link down after the request
RUN          disable request follows Link Control Link Disable, registered at the
             input so that no path runs from that port to the request. Link up falling
             goes to DRAIN, a trigger goes to CONTAIN
DRAIN        ``drain.drain`` and the disable request high. Left for LINK_RESET
             when the drain is complete
CONTAIN      ``drain.contain``, ``drain.drain`` and the disable request high. Left
             for LINK_RESET on a release write while the drain is complete
LINK_RESET   one cycle of ``drain.link_reset``, drain and disable request still
             high. Then RUN, so the disable request drops in the next cycle
============ ====================================================================

Every unit registers ``drain`` at its input and acts on it one cycle later,
so the status flags from the units are read only once the drain has been high
for two cycles. The drain is complete when the drain has been high that long,
``outbound_answered`` and ``manager_idle`` are both high and the LTSSM has
reported link down (``link_up`` low with link
state down or disabled) in a cycle after the disable request was already
asserted. A report that came before the request does not count, so the
LTSSM must acknowledge this request. ``transmit_empty`` and
``receive_empty`` are not waited for, because those queues return to reset at
``link_reset`` whatever they hold.

A containment trigger is any of:

- an unmasked uncorrectable error whose severity is fatal, whatever the
  Device Control enables,
- a received ERR_FATAL,
- a completion timeout storm: STORM_THRESHOLD timeouts counted within
  STORM_WINDOW cycles of the first one (a window opens at a timeout while
  none is counted and closes STORM_WINDOW cycles later, so a storm that
  straddles two windows can need up to twice the threshold), with zero in
  STORM_THRESHOLD disabling it,
- STORM_THRESHOLD or more tags held in quarantine by ``lrc_tag_tracker``
  (timed-out tags whose completion has not arrived), also reported as a storm.
  Only the crossing outside a drain counts, and not in the two cycles after a
  drain, because the tracker sees ``link_reset`` a cycle late and clears its
  count a cycle after that,
- ``write_stalled`` from ``lrc_tag_tracker``: an AW deadline passed while the
  write's data could not leave, recorded as CAUSE_DEADLINE,
- a write of TRIGGER to CONTAIN_CONTROL.

A trigger in any state but CONTAIN goes to CONTAIN. ``drain.contain`` and the
disable request are high two cycles after the cycle the report, message or
timeout is presented at the ports (four cycles after the APB setup phase
of a software trigger, because lrc_cfg registers the request), against the
16 cycles allowed. The trigger cause
bits record every trigger until a release is accepted.

A release write while the drain is incomplete, or in the same cycle as a new
trigger, is refused and sets CONTAIN_STATUS REFUSED. A release outside
CONTAIN is ignored. The block leaves reset in RESET_HOLD, so the link is
disabled until the LTSSM confirms it is down and both ends restart from
DL_Inactive.

Ports
-----

================= ====== =================================== ==========================================
Port              Dir    Type                                Description
================= ====== =================================== ==========================================
clk, rst_n        in     logic                               core clock, asynchronous active-low reset
settings          in     settings_t                          only ``requester_id`` is read
report            in     err_report_t [NUM_REPORTERS]        error events of every unit
err_message       in     err_message_t                       ERR_COR, ERR_NONFATAL, ERR_FATAL received
drain_status      in     drain_status_t                      outbound answered, manager idle
link_up           in     logic                               from the LTSSM model
link_state        in     link_state_e                        from the LTSSM model
drain             out    drain_t                             contain, drain, link_reset
link_disable_req  out    logic                               to the LTSSM model
err_cor           out    logic                               error line
err_nonfatal      out    logic                               error line
err_fatal         out    logic                               error line
vsec_request      in     cfg_access_t                        vendor capability access from lrc_cfg
vsec_rdata        out    [31:0]                              read data, one cycle after the access
err_control       in     err_control_t                       Device Control, Command SERR# and Root Control enables
err_detected      out    err_detected_t                      Device Status set pulses
err_interrupt     out    logic                               root error interrupt level
cfg_link_disable  in     logic                               Link Control Link Disable from lrc_cfg
================= ====== =================================== ==========================================

``NUM_REPORTERS`` defaults to 8. ``lrc_top`` assigns the slots, one of which is
``lrc_regs.ecc_report``.

Assertions
----------

- ``link_reset`` only follows a cycle with outbound answered, manager idle
  and link down seen, and lasts one cycle.
- ``drain`` implies the disable request, and ``contain`` implies ``drain``.
- The disable request is high in reset.

Verification
------------

The unit testbench checks the error registers against a Python reference in
120 random steps of reports from two units, messages, status and root status
clears, mask, severity, Device Control and Command SERR# Enable changes.
Directed tests cover the error lines, INTA and MSI for the root interrupt, a surprise link down with
late answers, a hot reset with a slow link-down report, reset with the link
up and a 300-cycle link-down report, and every containment trigger with its
latency, the refused early releases and the accepted release. A monitor checks
every ``link_reset`` against the drain rule in every test.
