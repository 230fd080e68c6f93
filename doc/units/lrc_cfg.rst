lrc_cfg
=======

``lrc_cfg`` holds the configuration space of the root port: the Type 1
header, the power management, PCI Express and MSI capabilities, and the
access path to the vendor-specific capability that ``lrc_err`` keeps. It
turns the control fields into settings for the rest of the block, tracks the
INTx virtual wires, and signals the root port's own interrupt. The layout and
reset values are given in the register map.

Access path
-----------

We serialize the two requesters in one place, so no register sees two
accesses at once.

- One access is taken per cycle. An APB access from ``lrc_regs`` goes first
  when an ECAM access from ``lrc_axi_out`` arrives in the same cycle, and the
  ECAM access is taken in the next cycle. ``ecam_ready`` is low in any cycle
  with an APB request.
- A write takes effect at the end of the cycle that takes it. A read returns
  the value before any write of the same cycle, which cannot happen because
  only one access is taken.
- The answer (``valid`` with ``rdata``) comes two cycles after the access is
  taken, for reads and writes alike. Write answers carry zero.
- DW indices from 0x040 upward go to ``lrc_err`` as ``vsec_request`` from a
  register, in the cycle after they are taken, so that no path runs from the
  APB or ECAM request through this unit into ``lrc_err``. ``lrc_err``
  registers its read data, and every other answer waits one more cycle, so
  all answers have the same two-cycle latency and never meet.
- Both ready outputs stay low while ``rst_n`` is asserted and in the first
  cycle after it.

APB always gets ``apb_ready`` because it has priority. ECAM can wait at most
one cycle per APB access, and APB cannot start accesses in back-to-back
cycles, so ECAM is never starved.

Ports
-----

====================== ====== ================= ===========================================
Port                   Dir    Type              Description
====================== ====== ================= ===========================================
clk, rst_n             in     logic             core clock, asynchronous active-low reset
ecam_request           in     cfg_access_t      ECAM access to the root port's own space
ecam_ready             out    logic             the ECAM access is taken this cycle
ecam_answer            out    cfg_answer_t      answer, two cycles after the access
intx_valid, intx_code  in     logic, [7:0]      Assert_INTx or Deassert_INTx from lrc_order
link_up                in     logic             LTSSM reports the link up
link_state, dl_state   in     enums             LTSSM and DL state for Link Status
link_retrain_req       out    logic             one-cycle pulse on a write of Retrain Link
link_hot_reset_req     out    logic             Secondary Bus Reset, level
link_control_disable   out    logic             Link Disable, level, to lrc_err
intx                   out    [3:0]             INTA to INTD levels
msi_request            out    msi_request_t     the root port's own MSI, to lrc_axi_in
msi_ready              in     logic             lrc_axi_in takes the MSI
apb_request            in     cfg_access_t      configuration access from lrc_regs
apb_ready              out    logic             the APB access is taken this cycle
apb_answer             out    cfg_answer_t      answer, two cycles after the access
cfg_settings           out    settings_t        configuration fields of the settings, registered
vsec_request           out    cfg_access_t      access to the vendor capability, to lrc_err
vsec_rdata             in     [31:0]            read data from lrc_err, one cycle later
err_control            out    err_control_t     Device Control, Command SERR# and Root Control error enables
err_detected           in     err_detected_t    Device Status set pulses from lrc_err
err_interrupt          in     logic             root error interrupt level from lrc_err
====================== ====== ================= ===========================================

``cfg_settings`` carries the bus numbers, the root port's requester ID
(primary bus, device 0, function 0), the Command enables, MPS, MRRS, the
Relaxed Ordering, IDO and 10-Bit Tag enables, the bridge windows as byte
addresses with inclusive limits, and the completion timeout chosen by Device
Control 2. Root Control CRS Software Visibility Enable goes out as
``crs_visible``. Every other field is zero, and ``lrc_regs`` fills them in.

Device Capabilities
-------------------

Every read-only value is a constant of the unit. The only one that follows
``CFG`` is Max_Payload_Size Supported (Device Capabilities bits [2:0]), taken
from ``cfg_max_payload_code`` in ``lrc_pkg``. It is the largest of 128 to
4,096 bytes that the posted data credits of the configuration cover, so a
device that uses the largest payload we support always has the credits for
it. The register map gives the value of each shipped configuration.

INTx and the root port's interrupt
----------------------------------

Assert_INTx and Deassert_INTx set and clear one wire each (INTA to INTD from
the low two bits of the message code). Other codes are ignored. The wires are
cleared while ``link_up`` is low. Command Interrupt Disable forces every
``intx`` output low but keeps the wire state.

The root port's own interrupt is the ``err_interrupt`` level from
``lrc_err``:

- With MSI Enable clear, it drives INTA (ORed with the INTA wire) and Status
  Interrupt Status.
- With MSI Enable set, each rising edge of ``err_interrupt`` raises one MSI.
  The address, and the data with the low MME bits cleared (vector 0), are
  latched at the edge and held until ``msi_ready``. The request waits while
  Bus Master Enable is clear. An edge that comes while an MSI is still
  pending is merged into it.

Assertions
----------

- APB and ECAM are never taken in the same cycle, and never answered in the
  same cycle.
- Neither ready is high while the block is in reset.
- An MSI request keeps its address and data until ``msi_ready``.

Verification
------------

The unit testbench (``dv/unit/ctrl``) reads every DW of the header and
capabilities through APB and ECAM and compares it with the cocotbext-pcie
root port model, with the MSI capability of that package registered on it.
Random writes with random byte enables go to the model and to the design, and
the read-back values are compared. The same-cycle APB and ECAM cases, the
settings, the link requests and the INTx wires have directed tests. The
testbench is built with the default configuration only, so the Device
Capabilities value of ``LRC_FORMAL_CONFIG`` is not checked here.
