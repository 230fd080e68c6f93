Register map
============

The APB port decodes a 64 KB byte address space. The first 4 KB is the
configuration space of the root port, the same view that ECAM gives to the
host, and the bridge registers start at 0x1000. Every register is 32 bits wide
and byte strobes apply to writes. ``sw/include/lrc_regs.h`` defines every
offset, field mask and reset value named here, and the unit testbench reads
its offsets from that header.

Access types:

- RW: read and write.
- RO: read only, writes are ignored.
- W1C: read, and a written one clears the bit.
- W1P: write one to start an action, reads return zero.

Access order
------------

We serialize configuration space accesses from APB and from ECAM in
``lrc_cfg``. It takes at most one access per cycle. When an APB access and an
ECAM access arrive in the same cycle, the APB access goes first and the ECAM
access is taken in the next cycle. An access is complete (its write has taken
effect and its read data is captured) before the next one is taken, so a read
that follows a write to the same register returns the written value whatever
port either came from.

Bridge register accesses do not touch the configuration space, except the
containment registers at 0x1040-0x104F, which are forwarded to the vendor
capability and take their place in the order above.

APB timing
----------

- PREADY stays low while the block is in reset.
- A bridge register access, and an access that gives PSLVERR, completes
  with two wait states. The request is registered in the first cycle of the
  access phase and decoded in the second.
- A configuration space access, and an access to the containment registers,
  completes with four wait states. ECAM traffic does not lengthen it,
  because ``lrc_cfg`` takes the APB access first.
- PSLVERR is asserted on an access between 0x1000 and 0xFFFF that hits no
  register below. A write with PSLVERR changes nothing. Addresses inside the
  4 KB configuration space never give PSLVERR, and unimplemented locations
  read zero.

Configuration space
-------------------

The Type 1 header, the power management capability and the PCI Express
capability have the layout and reset values of the cocotbext-pcie root port
model. The MSI capability has the layout of that package's MSI capability
with a 64-bit address and no per-vector masking, placed where the model's
capability list places the next capability. We differ from the model in the
read-only values below, because they describe this port (x8 at 32 GT/s,
10-bit tags, programmable completion timeout, its own INTA).

=========================== ========== ============ ==============
Register                    Offset     Model value  Our value
=========================== ========== ============ ==============
Interrupt Pin (byte 1)      0x03C      0x00         0x01
Link Capabilities           0x054      0x00000000   0x00180085
Device Capabilities 2       0x06C      0x00000000   0x00030017
Link Capabilities 2         0x074      0x00000000   0x0000003E
=========================== ========== ============ ==============

Reset values:

=========== ============================ ============ =========================================
Offset      Register                     Reset        Writable fields
=========== ============================ ============ =========================================
0x000       Vendor ID, Device ID         0x00021234   none
0x004       Command, Status              0x00100000   Command bits 0, 1, 2, 6, 8, 10
0x008       Revision, Class Code         0x06040000   none
0x00C       Cache Line, Header Type      0x00010000   Cache Line Size (byte 0)
0x010-0x014 BAR0, BAR1                   0x00000000   none
0x018       Bus numbers                  0x00000000   Primary, Secondary, Subordinate
0x01C       I/O Base, Limit, Sec. Status 0x00000101   I/O Base [7:4], I/O Limit [15:12]
0x020       Memory Base, Limit           0x00000000   [15:4], [31:20]
0x024       Prefetchable Base, Limit     0x00010001   [15:4], [31:20]
0x028       Prefetchable Base Upper      0x00000000   all
0x02C       Prefetchable Limit Upper     0x00000000   all
0x030       I/O Base, Limit Upper        0x00000000   all
0x034       Capabilities Pointer         0x00000040   none
0x038       Expansion ROM                0x00000000   none
0x03C       Interrupt, Bridge Control    0x00000100   Line [7:0], bits 16, 17, 22
0x040       PM Capability                0x00034801   none
0x044       PM Control/Status            0x00000000   Power State [1:0]
0x048       PCIe Capabilities            0x00428410   none
0x04C       Device Capabilities          0x00008FE5   none
0x050       Device Control, Status       0x00002810   Control [14:0] but 15, Status W1C 16-19
0x054       Link Capabilities            0x00180085   none
0x058       Link Control, Status         0x00000000   Control bits 0, 1, 4, 6-11, 14, 15
0x05C-0x060 Slot Capabilities, Control   0x00000000   none
0x064       Root Control, Capabilities   0x00010000   Control [4:0]
0x068       Root Status                  0x00000000   none
0x06C       Device Capabilities 2        0x00030017   none
0x070       Device Control 2             0x00000000   bits [3:0], 4, 8, 9, 12
0x074       Link Capabilities 2          0x0000003E   none
0x078       Link Control 2, Status 2     0x00000000   bits [3:0], 4, 5
0x07C-0x080 Slot Capabilities 2, Control 0x00000000   none
0x084       MSI Control                  0x00800005   Enable (16), MME [22:20]
0x088       MSI Address                  0x00000000   [31:2]
0x08C       MSI Upper Address            0x00000000   all
0x090       MSI Data                     0x00000000   [15:0]
0x100       Vendor capability header     0x0001000B   none
=========== ============================ ============ =========================================

The reset values are those of the default configuration. Max_Payload_Size
Supported (Device Capabilities bits [2:0]) is the largest payload that the
posted data credits cover (see Flow control in the specification), so Device
Capabilities reads 0x00008FE5 (4,096 bytes) there and 0x00008FE2 (512 bytes)
in ``LRC_FORMAL_CONFIG``.

Fields with an effect on the block:

- Command Bus Master Enable goes to the settings, where ``lrc_rx_tl``
  refuses device requests while it is clear, and it holds back the root
  port's own MSI. Interrupt Disable masks the INTx outputs.
- Command SERR# Enable (bit 8) enables the reporting of the root port's own
  non-fatal and fatal errors (to ROOT_ERR_STATUS and the error lines) alongside
  the Device Control enables. Correctable errors follow Device Control alone.
- Memory Space Enable and I/O Space Enable gate nothing. The windows alone
  route CPU requests.
- Bridge Control Secondary Bus Reset (bit 22) drives the hot-reset request
  while it is set.
- Link Control Retrain Link (bit 5) gives a one-cycle retrain request and
  reads zero. Link Disable (bit 4) holds the link disable request.
- Link Status reports 32 GT/s and x8 while the link is up, Link Training
  while the LTSSM trains, and Data Link Layer Link Active in DL_Active.
- Device Control MPS, MRRS and Relaxed Ordering, and Device Control 2
  completion timeout, IDO and 10-Bit Tag Requester enables go to the settings.
- Device Status error bits are set by ``lrc_err`` (see below). Root Control
  bits 0-2 enable the error lines.
- Root Control CRS Software Visibility Enable (bit 4) goes to the settings
  (``crs_visible``), where it selects how a configuration read completed with
  CRS is answered.
- The root port's own requester ID is the primary bus number with device and
  function zero.

Completion timeout. A nonzero CPL_TIMEOUT bridge register gives the timeout
in cycles. A nonzero write below the specification's floor of 1,024 cycles
stores 1,024, and reads return the stored value. When it is zero, Device
Control 2 selects the timeout, and every range it offers is far above the
floor:

========================= ======================
Device Control 2 setting  Timeout (cycles)
========================= ======================
value 0x0                 5,330,000 (10 ms)
value 0x1                 39,975 (75 us)
value 0x2                 2,665,000 (5 ms)
value 0x5                 15,990,000 (30 ms)
value 0x6                 53,300,000 (100 ms)
value 0x9                 266,500,000 (500 ms)
value 0xA                 1,066,000,000 (2 s)
other values              5,330,000 (10 ms)
Timeout Disable set       0x7FFFFFFF (4.03 s)
========================= ======================

A CPL_TIMEOUT write above 0x7FFFFFFF stores 0x7FFFFFFF, and Timeout Disable
selects the same value. Deadlines are compared by the sign of a 32-bit
difference, and a longer timeout would read as already passed. The cap also
keeps every request's answer bound finite, because Timeout Disable would
otherwise let a dead device hold a request forever.

Vendor-specific capability
--------------------------

The vendor-specific extended capability at 0x100 (VSEC ID 0x0001, revision
1, length 0x44) holds error logging and containment. The bit positions in
ERR_STATUS, ERR_MASK and ERR_SEVERITY are the error kinds of the
specification, listed in the error table of ``lrc_err``.

======= ================ ====== ============ ================================================
Offset  Name             Access Reset        Fields
======= ================ ====== ============ ================================================
0x104   VSEC_HEADER      RO     0x04410001   VSEC ID [15:0], revision [19:16], length [31:20]
0x108   ERR_STATUS       W1C    0x00000000   one bit per error kind [17:0]
0x10C   ERR_MASK         RW     0x00000000   one bit per error kind [17:0]
0x110   ERR_SEVERITY     RW     0x000262C0   [17:6] RW, 1 is fatal. [5:0] RO zero (correctable)
0x114   FIRST_ERR        RO     0x00000000   pointer [4:0], VALID (8), HDR_VALID (9)
0x118   HEADER_LOG0      RO     0x00000000   header DW 0, byte 0 in [31:24]
0x11C   HEADER_LOG1      RO     0x00000000   header DW 1
0x120   HEADER_LOG2      RO     0x00000000   header DW 2
0x124   HEADER_LOG3      RO     0x00000000   header DW 3
0x128   ROOT_ERR_COMMAND RW     0x00000000   interrupt enables: COR (0), NONFATAL (1), FATAL (2)
0x12C   ROOT_ERR_STATUS  W1C    0x00000000   see below
0x130   ERR_SOURCE_ID    RO     0x00000000   ERR_COR source [15:0], uncorrectable source [31:16]
0x134   CONTAIN_STATUS   mixed  0x00000000   see below
0x138   CONTAIN_CONTROL  W1P    0x00000000   TRIGGER (0), RELEASE (1)
0x13C   STORM_THRESHOLD  RW     0x00000008   timeouts per window, and quarantined tags [15:0], zero disables
0x140   STORM_WINDOW     RW     0x00010000   window in cycles [31:0]
======= ================ ====== ============ ================================================

ROOT_ERR_STATUS bits, all W1C:

=== ================= =====================================================
Bit Name              Set when
=== ================= =====================================================
0   COR               an ERR_COR is received or reported by the root port
1   MULTI_COR         an ERR_COR arrives while COR is set
2   UNCOR             an ERR_NONFATAL or ERR_FATAL arrives
3   MULTI_UNCOR       an uncorrectable message arrives while UNCOR is set
4   FIRST_FATAL       the message that set UNCOR was ERR_FATAL
5   NONFATAL          an ERR_NONFATAL arrives
6   FATAL             an ERR_FATAL arrives
=== ================= =====================================================

CONTAIN_STATUS bits:

===== ============== ====== ===================================================
Bit   Name           Access Meaning
===== ============== ====== ===================================================
0     ACTIVE         RO     containment is active
1     DRAIN          RO     a drain (containment or link down) is in progress
2     LINK_DOWN      RO     the LTSSM reported link down after the disable request
3     READY          RO     a release written now is accepted
4     REFUSED        W1C    a release was written while READY was clear
8     CAUSE_FATAL    RO     triggered by an unmasked fatal error
9     CAUSE_MESSAGE  RO     triggered by a received ERR_FATAL
10    CAUSE_STORM    RO     triggered by a completion timeout storm
11    CAUSE_SOFTWARE RO     triggered by a write of TRIGGER
12    CAUSE_DEADLINE RO     an AW deadline passed before its data could leave
===== ============== ====== ===================================================

The cause bits are cleared by an accepted release.

Bridge registers
----------------

======================== ====================== ====== ============ ==========================================
Offset                   Name                   Access Reset        Fields
======================== ====================== ====== ============ ==========================================
0x1000                   ID                     RO     0x4C520100   block code [31:16], major [15:8], minor [7:0]
0x1004                   CONTROL                RW     0x00000000   STRICT_POSTED (0), ECRC_CHECK (1)
0x1008                   CPL_TIMEOUT            RW     0x00000000   cycles [31:0], zero selects Device Control 2, 1 to 1023 store 1024, above 0x7FFFFFFF stores 0x7FFFFFFF
0x100C                   CRS_RETRY              RW     0x00000008   re-issues after CRS [7:0]
0x1010                   REPLAY_TIMER           RW     0x00000000   cycles [15:0], zero selects the default
0x1014                   ACKNAK_LATENCY         RW     0x00000000   cycles [15:0], zero selects the default
0x1018                   UPDATEFC_PERIOD        RW     0x00000000   cycles [15:0], zero selects the default
0x101C                   LINK_STATUS            RO     0x00000000   UP (0), link state [5:4], DL state [9:8]
0x1020                   MSI_BASE_LO            RW     0xFFFFF000   address [31:12], [11:0] RO zero
0x1024                   MSI_BASE_HI            RW     0xFFFFFFFF   address [63:32]
0x1028                   MSI_LIMIT_LO           RW     0x00000FFF   address [31:12], [11:0] RO ones
0x102C                   MSI_LIMIT_HI           RW     0x00000000   address [63:32]
0x1040                   CONTAIN_STATUS         mixed  0x00000000   view of VSEC CONTAIN_STATUS
0x1044                   CONTAIN_CONTROL        W1P    0x00000000   view of VSEC CONTAIN_CONTROL
0x1048                   STORM_THRESHOLD        RW     0x00000008   view of VSEC STORM_THRESHOLD
0x104C                   STORM_WINDOW           RW     0x00010000   view of VSEC STORM_WINDOW
0x1080 + 4 * ram         ECC_STATUS(ram)        mixed  0x00000000   CORRECTED [15:0], UNCORRECTABLE (16)
0x10C0 + 4 * ram         ECC_INJECT(ram)        W1P    0x00000000   SINGLE (0), DOUBLE (1)
0x1100 + 0x20 * n        WIN_CTRL(n)            RW     0x00000000   ENABLE (0), KIND [5:4]
0x1104 + 0x20 * n        WIN_BASE_LO(n)         RW     0x00000000   address [31:12], [11:0] RO zero
0x1108 + 0x20 * n        WIN_BASE_HI(n)         RW     0x00000000   address [63:32]
0x110C + 0x20 * n        WIN_LIMIT_LO(n)        RW     0x00000FFF   address [31:12], [11:0] RO ones
0x1110 + 0x20 * n        WIN_LIMIT_HI(n)        RW     0x00000000   address [63:32]
0x1114 + 0x20 * n        WIN_TARGET_LO(n)       RW     0x00000000   address [31:12], [11:0] RO zero
0x1118 + 0x20 * n        WIN_TARGET_HI(n)       RW     0x00000000   address [63:32]
======================== ====================== ====== ============ ==========================================

Notes on the bridge registers:

- The RAM index ``ram`` is the RAM identifier of the specification: replay
  buffer 0, replay index 1, posted ring 2, completion ring 3, read buffer 4,
  transmit posted data 5. The window index ``n`` runs from 0 to 7.
- ECC_STATUS CORRECTED counts corrected errors and saturates at 0xFFFF.
  Writing ones to any of its bits clears the count. UNCORRECTABLE is W1C.
- ECC_INJECT gives a one-cycle injection request to the RAM, which flips one
  bit (SINGLE) or two bits (DOUBLE) of the next line it writes.
- Window KIND is 0 for memory, 1 for I/O and 2 for configuration. A window
  covers base to limit inclusive, in 4 KB granules, and the target is the PCIe
  address of its base.
- The MSI window resets empty (base above limit).
- LINK_STATUS link state is 0 down, 1 training, 2 up, 3 disabled. DL state is
  0 inactive, 1 FC init 1, 2 FC init 2, 3 active.
- The four containment registers are the same registers as in the vendor
  capability, so a write through either view is seen by both.
