lrc_regs
========

``lrc_regs`` is the APB4 subordinate of the block. It holds the bridge
registers, forwards the 4 KB configuration space to ``lrc_cfg``, and merges
its own fields with those of ``lrc_cfg`` into the ``settings`` that every
unit reads. The offsets and fields are in the register map and in
``sw/include/lrc_regs.h``.

APB sequence
------------

The unit handles one transfer at a time in five states:

=========== ===============================================================
State       Action
=========== ===============================================================
IDLE        waits for an access phase (PSEL and PENABLE) and registers the
            request
DECODE      reads or writes a bridge register from the registered request
CFG_SEND    presents the access to lrc_cfg until it is taken
CFG_WAIT    waits for the answer of lrc_cfg
RESPOND     PREADY high for one cycle with PRDATA and PSLVERR
=========== ===============================================================

- Every access phase loads PADDR, PWRITE, PWDATA and PSTRB into a request
  register. A bridge register access goes to DECODE, where the address
  decode, the read mux and the byte strobe merge run from that register, and
  the write takes effect at the end of DECODE. The transfer ends in the next
  cycle, two wait states.
- The APB inputs arrive half a cycle late, so no bridge register is written
  straight from them. With the wires of a placed unit, the decode and merge
  take longer than the half cycle that is left.
- A configuration space access and the four containment registers go from
  IDLE to CFG_SEND, with ``cfg_request`` loaded from the inputs in the first
  cycle of the access phase. ``lrc_cfg`` takes it at once and answers two
  cycles later, so the transfer has four wait states.
- PREADY comes from the state register, so it is low while ``rst_n`` is
  asserted.
- PSLVERR is given for addresses from 0x1000 upward that hold no register and
  for addresses above 16 bits. A write with PSLVERR changes nothing.
- PADDR[1:0] and PPROT are ignored. PSTRB applies to every write. A read
  forwarded to ``lrc_cfg`` carries zero byte enables.

The containment registers at 0x1040 to 0x104C are forwarded to the vendor
capability (DW 0x04D to 0x050) rather than kept twice, so both views always
agree and their accesses are ordered with ECAM accesses.

Ports
-----

================= ====== ========================== =================================================
Port              Dir    Type                       Description
================= ====== ========================== =================================================
clk, rst_n        in     logic                      core clock, asynchronous active-low reset
apb_req           in     apb_req_t                  APB4 request (type parameter)
apb_resp          out    apb_resp_t                 APB4 response (type parameter)
link_up           in     logic                      for LINK_STATUS
link_state        in     link_state_e               for LINK_STATUS
dl_state          in     dl_state_e                 for LINK_STATUS
ecc               in     ecc_event_t [NUM_RAMS]     corrected and uncorrectable events per RAM
settings          out    settings_t                 merged settings, registered
cfg_request       out    cfg_access_t               configuration access to lrc_cfg
cfg_ready         in     logic                      lrc_cfg takes the access
cfg_answer        in     cfg_answer_t               answer of lrc_cfg
cfg_settings      in     settings_t                 configuration fields from lrc_cfg
ecc_report        out    err_report_t               ECC events as internal errors, to lrc_err
================= ====== ========================== =================================================

Settings
--------

``settings`` is registered once more here, so a register write reaches the
units two cycles after the write is taken (three for a field held in
``lrc_cfg``). The merge takes every field from ``cfg_settings`` and replaces:

- ``strict_posted`` and ``ecrc_check_enable`` from CONTROL,
- the eight windows and the MSI window, as byte addresses with inclusive
  limits (low 12 bits of a limit all ones),
- ``cpl_timeout_cycles`` by CPL_TIMEOUT when that register is nonzero,
- ``crs_retry_count`` and the three DL timer overrides,
- ``ecc_inject``, which is high for exactly one cycle per ECC_INJECT write.

ECC events
----------

A corrected event adds one to the RAM's CORRECTED count, which saturates at
0xFFFF. An uncorrectable event sets UNCORRECTABLE. An event in the same cycle
as a clearing write wins. ``ecc_report`` carries corrected internal error and
uncorrectable internal error for any RAM, one cycle after the event, and
takes one reporter slot of ``lrc_err``. Uncorrectable internal error is fatal
by default, so it triggers containment.

Assertions
----------

- APB address, direction and write data are stable through the access
  phase, and PENABLE rises only after a setup phase.
- PREADY is high only in an access phase, and never in reset.
- DECODE is entered only from an access phase, and the access phase is
  still on while the unit is in DECODE.
- At most one configuration access is outstanding, and it is stable until
  taken.
- CPL_TIMEOUT is zero or at least 1,024, and ``settings.cpl_timeout_cycles``
  never exceeds 0x7FFFFFFF.

Verification
------------

The unit testbench reads every offset, mask and reset value from
``sw/include/lrc_regs.h`` with a small parser, so a header that disagrees
with the design fails the test. Every bridge register is checked for its
reset value and for random byte-strobed writes against a shadow model, and
the settings outputs are compared with the shadow afterwards. Unmapped
addresses are checked for PSLVERR and for having no effect. The wait states
of bridge, PSLVERR, configuration and containment accesses are checked
against the register map, back to back and with ECAM accesses started up to
four cycles either side of the APB setup phase.
