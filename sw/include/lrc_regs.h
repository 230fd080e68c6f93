#ifndef LRC_REGS_H
#define LRC_REGS_H

/* APB byte offsets. 0x0000-0x0FFF is the configuration space of the root
   port, the same view as ECAM. Bridge registers start at 0x1000. */

/* CONFIGURATION SPACE */
#define LRC_CFG_BASE                 0x0000u
#define LRC_CFG_SIZE                 0x1000u

#define LRC_CFG_ID                   0x000u
#define LRC_CFG_COMMAND              0x004u
#define LRC_CFG_CLASS                0x008u
#define LRC_CFG_HEADER               0x00Cu
#define LRC_CFG_BAR0                 0x010u
#define LRC_CFG_BAR1                 0x014u
#define LRC_CFG_BUS                  0x018u
#define LRC_CFG_IO_BASE_LIMIT        0x01Cu
#define LRC_CFG_MEM_BASE_LIMIT       0x020u
#define LRC_CFG_PREF_BASE_LIMIT      0x024u
#define LRC_CFG_PREF_BASE_UPPER      0x028u
#define LRC_CFG_PREF_LIMIT_UPPER     0x02Cu
#define LRC_CFG_IO_UPPER             0x030u
#define LRC_CFG_CAP_PTR              0x034u
#define LRC_CFG_ROM_BASE             0x038u
#define LRC_CFG_BRIDGE_CONTROL       0x03Cu

#define LRC_CFG_COMMAND_IO_EN        0x00000001u
#define LRC_CFG_COMMAND_MEM_EN       0x00000002u
#define LRC_CFG_COMMAND_BUS_MASTER   0x00000004u
#define LRC_CFG_COMMAND_PARITY_RESP  0x00000040u
#define LRC_CFG_COMMAND_SERR_EN      0x00000100u
#define LRC_CFG_COMMAND_INTX_DISABLE 0x00000400u
#define LRC_CFG_STATUS_INTX          0x00080000u
#define LRC_CFG_STATUS_CAP_LIST      0x00100000u

#define LRC_CFG_BUS_PRIMARY_SHIFT     0
#define LRC_CFG_BUS_PRIMARY_MASK      0x000000FFu
#define LRC_CFG_BUS_SECONDARY_SHIFT   8
#define LRC_CFG_BUS_SECONDARY_MASK    0x0000FF00u
#define LRC_CFG_BUS_SUBORDINATE_SHIFT 16
#define LRC_CFG_BUS_SUBORDINATE_MASK  0x00FF0000u

#define LRC_CFG_BRIDGE_INT_LINE_MASK  0x000000FFu
#define LRC_CFG_BRIDGE_INT_PIN_MASK   0x0000FF00u
#define LRC_CFG_BRIDGE_PARITY_RESP    0x00010000u
#define LRC_CFG_BRIDGE_SERR_EN        0x00020000u
#define LRC_CFG_BRIDGE_SEC_BUS_RESET  0x00400000u

/* Power management capability */
#define LRC_CFG_PM_CAP               0x040u
#define LRC_CFG_PM_CONTROL           0x044u
#define LRC_CFG_PM_CONTROL_STATE_MASK 0x00000003u

/* PCI Express capability */
#define LRC_CFG_PCIE_CAP             0x048u
#define LRC_CFG_DEVICE_CAP           0x04Cu
#define LRC_CFG_DEVICE_CONTROL       0x050u
#define LRC_CFG_LINK_CAP             0x054u
#define LRC_CFG_LINK_CONTROL         0x058u
#define LRC_CFG_SLOT_CAP             0x05Cu
#define LRC_CFG_SLOT_CONTROL         0x060u
#define LRC_CFG_ROOT_CONTROL         0x064u
#define LRC_CFG_ROOT_STATUS          0x068u
#define LRC_CFG_DEVICE_CAP2          0x06Cu
#define LRC_CFG_DEVICE_CONTROL2      0x070u
#define LRC_CFG_LINK_CAP2            0x074u
#define LRC_CFG_LINK_CONTROL2        0x078u
#define LRC_CFG_SLOT_CAP2            0x07Cu
#define LRC_CFG_SLOT_CONTROL2        0x080u

#define LRC_CFG_DEVCTL_COR_REPORT      0x00000001u
#define LRC_CFG_DEVCTL_NONFATAL_REPORT 0x00000002u
#define LRC_CFG_DEVCTL_FATAL_REPORT    0x00000004u
#define LRC_CFG_DEVCTL_UR_REPORT       0x00000008u
#define LRC_CFG_DEVCTL_RELAXED_ORDER   0x00000010u
#define LRC_CFG_DEVCTL_MPS_SHIFT       5
#define LRC_CFG_DEVCTL_MPS_MASK        0x000000E0u
#define LRC_CFG_DEVCTL_EXT_TAG         0x00000100u
#define LRC_CFG_DEVCTL_NO_SNOOP        0x00000800u
#define LRC_CFG_DEVCTL_MRRS_SHIFT      12
#define LRC_CFG_DEVCTL_MRRS_MASK       0x00007000u
#define LRC_CFG_DEVSTA_COR_DETECTED      0x00010000u
#define LRC_CFG_DEVSTA_NONFATAL_DETECTED 0x00020000u
#define LRC_CFG_DEVSTA_FATAL_DETECTED    0x00040000u
#define LRC_CFG_DEVSTA_UR_DETECTED       0x00080000u

#define LRC_CFG_LINKCTL_DISABLE        0x00000010u
#define LRC_CFG_LINKCTL_RETRAIN        0x00000020u
#define LRC_CFG_LINKSTA_SPEED_SHIFT    16
#define LRC_CFG_LINKSTA_SPEED_MASK     0x000F0000u
#define LRC_CFG_LINKSTA_WIDTH_SHIFT    20
#define LRC_CFG_LINKSTA_WIDTH_MASK     0x03F00000u
#define LRC_CFG_LINKSTA_TRAINING       0x08000000u
#define LRC_CFG_LINKSTA_DL_ACTIVE      0x20000000u

#define LRC_CFG_ROOTCTL_SERR_COR       0x00000001u
#define LRC_CFG_ROOTCTL_SERR_NONFATAL  0x00000002u
#define LRC_CFG_ROOTCTL_SERR_FATAL     0x00000004u
#define LRC_CFG_ROOTCTL_PME_INT_EN     0x00000008u
#define LRC_CFG_ROOTCTL_CRS_VISIBLE    0x00000010u

#define LRC_CFG_DEVCTL2_CTO_VALUE_SHIFT 0
#define LRC_CFG_DEVCTL2_CTO_VALUE_MASK  0x0000000Fu
#define LRC_CFG_DEVCTL2_CTO_DISABLE     0x00000010u
#define LRC_CFG_DEVCTL2_IDO_REQUEST     0x00000100u
#define LRC_CFG_DEVCTL2_IDO_COMPLETION  0x00000200u
#define LRC_CFG_DEVCTL2_TEN_BIT_TAG     0x00001000u

/* MSI capability, 64-bit address */
#define LRC_CFG_MSI_CAP              0x084u
#define LRC_CFG_MSI_ADDRESS_LO       0x088u
#define LRC_CFG_MSI_ADDRESS_HI       0x08Cu
#define LRC_CFG_MSI_DATA             0x090u
#define LRC_CFG_MSI_CAP_ENABLE       0x00010000u
#define LRC_CFG_MSI_CAP_MME_SHIFT    20
#define LRC_CFG_MSI_CAP_MME_MASK     0x00700000u

/* Vendor-specific extended capability: error logging and containment */
#define LRC_VSEC                     0x100u
#define LRC_VSEC_HEADER              0x104u
#define LRC_VSEC_ERR_STATUS          0x108u
#define LRC_VSEC_ERR_MASK            0x10Cu
#define LRC_VSEC_ERR_SEVERITY        0x110u
#define LRC_VSEC_FIRST_ERR           0x114u
#define LRC_VSEC_HEADER_LOG0         0x118u
#define LRC_VSEC_HEADER_LOG1         0x11Cu
#define LRC_VSEC_HEADER_LOG2         0x120u
#define LRC_VSEC_HEADER_LOG3         0x124u
#define LRC_VSEC_ROOT_ERR_COMMAND    0x128u
#define LRC_VSEC_ROOT_ERR_STATUS     0x12Cu
#define LRC_VSEC_ERR_SOURCE_ID       0x130u
#define LRC_VSEC_CONTAIN_STATUS      0x134u
#define LRC_VSEC_CONTAIN_CONTROL     0x138u
#define LRC_VSEC_STORM_THRESHOLD     0x13Cu
#define LRC_VSEC_STORM_WINDOW        0x140u
#define LRC_VSEC_LENGTH              0x044u

#define LRC_VSEC_CAP_RESET           0x0001000Bu
#define LRC_VSEC_HEADER_RESET        0x04410001u

/* Error kinds: bit positions in ERR_STATUS, ERR_MASK and ERR_SEVERITY */
#define LRC_ERR_BAD_TLP              0
#define LRC_ERR_BAD_DLLP             1
#define LRC_ERR_REPLAY_TIMEOUT       2
#define LRC_ERR_REPLAY_ROLLOVER      3
#define LRC_ERR_RECEIVER             4
#define LRC_ERR_CORRECTED_INT        5
#define LRC_ERR_DL_PROTOCOL          6
#define LRC_ERR_SURPRISE_DOWN        7
#define LRC_ERR_POISONED             8
#define LRC_ERR_FC_PROTOCOL          9
#define LRC_ERR_CPL_TIMEOUT          10
#define LRC_ERR_COMPLETER_ABORT      11
#define LRC_ERR_UNEXPECTED_CPL       12
#define LRC_ERR_RX_OVERFLOW          13
#define LRC_ERR_MALFORMED            14
#define LRC_ERR_ECRC                 15
#define LRC_ERR_UNSUPPORTED          16
#define LRC_ERR_UNCORRECTABLE_INT    17
#define LRC_ERR_KINDS_MASK           0x0003FFFFu
#define LRC_ERR_CORRECTABLE_MASK     0x0000003Fu
#define LRC_ERR_SEVERITY_RESET       0x000262C0u

#define LRC_VSEC_FIRST_ERR_PTR_SHIFT 0
#define LRC_VSEC_FIRST_ERR_PTR_MASK  0x0000001Fu
#define LRC_VSEC_FIRST_ERR_VALID     0x00000100u
#define LRC_VSEC_FIRST_ERR_HDR_VALID 0x00000200u

#define LRC_VSEC_ROOT_CMD_COR_INT      0x00000001u
#define LRC_VSEC_ROOT_CMD_NONFATAL_INT 0x00000002u
#define LRC_VSEC_ROOT_CMD_FATAL_INT    0x00000004u

#define LRC_VSEC_ROOT_STA_COR            0x00000001u
#define LRC_VSEC_ROOT_STA_MULTI_COR      0x00000002u
#define LRC_VSEC_ROOT_STA_UNCOR          0x00000004u
#define LRC_VSEC_ROOT_STA_MULTI_UNCOR    0x00000008u
#define LRC_VSEC_ROOT_STA_FIRST_FATAL    0x00000010u
#define LRC_VSEC_ROOT_STA_NONFATAL       0x00000020u
#define LRC_VSEC_ROOT_STA_FATAL          0x00000040u

#define LRC_VSEC_SOURCE_COR_SHIFT      0
#define LRC_VSEC_SOURCE_COR_MASK       0x0000FFFFu
#define LRC_VSEC_SOURCE_UNCOR_SHIFT    16
#define LRC_VSEC_SOURCE_UNCOR_MASK     0xFFFF0000u

#define LRC_CONTAIN_STA_ACTIVE         0x00000001u
#define LRC_CONTAIN_STA_DRAIN          0x00000002u
#define LRC_CONTAIN_STA_LINK_DOWN      0x00000004u
#define LRC_CONTAIN_STA_READY          0x00000008u
#define LRC_CONTAIN_STA_REFUSED        0x00000010u
#define LRC_CONTAIN_STA_CAUSE_FATAL    0x00000100u
#define LRC_CONTAIN_STA_CAUSE_MESSAGE  0x00000200u
#define LRC_CONTAIN_STA_CAUSE_STORM    0x00000400u
#define LRC_CONTAIN_STA_CAUSE_SOFTWARE 0x00000800u
#define LRC_CONTAIN_STA_CAUSE_DEADLINE 0x00001000u

#define LRC_CONTAIN_CTL_TRIGGER        0x00000001u
#define LRC_CONTAIN_CTL_RELEASE        0x00000002u

#define LRC_STORM_THRESHOLD_MASK       0x0000FFFFu
#define LRC_STORM_THRESHOLD_RESET      0x00000008u
#define LRC_STORM_WINDOW_RESET         0x00010000u

/* BRIDGE REGISTERS */
#define LRC_ID                       0x1000u
#define LRC_CONTROL                  0x1004u
#define LRC_CPL_TIMEOUT              0x1008u
#define LRC_CRS_RETRY                0x100Cu
#define LRC_REPLAY_TIMER             0x1010u
#define LRC_ACKNAK_LATENCY           0x1014u
#define LRC_UPDATEFC_PERIOD          0x1018u
#define LRC_LINK_STATUS              0x101Cu
#define LRC_MSI_BASE_LO              0x1020u
#define LRC_MSI_BASE_HI              0x1024u
#define LRC_MSI_LIMIT_LO             0x1028u
#define LRC_MSI_LIMIT_HI             0x102Cu

#define LRC_ID_RESET                 0x4C520100u

#define LRC_CONTROL_STRICT_POSTED    0x00000001u
#define LRC_CONTROL_ECRC_CHECK       0x00000002u

#define LRC_CPL_TIMEOUT_MIN          1024u
#define LRC_CPL_TIMEOUT_MAX          0x7FFFFFFFu

#define LRC_CRS_RETRY_MASK           0x000000FFu
#define LRC_CRS_RETRY_RESET          0x00000008u
#define LRC_DL_TIMER_MASK            0x0000FFFFu

#define LRC_LINK_STATUS_UP           0x00000001u
#define LRC_LINK_STATUS_STATE_SHIFT  4
#define LRC_LINK_STATUS_STATE_MASK   0x00000030u
#define LRC_LINK_STATUS_DL_SHIFT     8
#define LRC_LINK_STATUS_DL_MASK      0x00000300u

#define LRC_GRANULE_MASK             0xFFFFF000u
#define LRC_MSI_BASE_LO_RESET        0xFFFFF000u
#define LRC_MSI_BASE_HI_RESET        0xFFFFFFFFu
#define LRC_MSI_LIMIT_LO_RESET       0x00000FFFu

/* Containment registers, a second view of the vendor capability */
#define LRC_CONTAIN_STATUS           0x1040u
#define LRC_CONTAIN_CONTROL          0x1044u
#define LRC_STORM_THRESHOLD          0x1048u
#define LRC_STORM_WINDOW             0x104Cu

/* ECC status and injection, one register per RAM */
#define LRC_NUM_RAMS                 6
#define LRC_RAM_REPLAY               0
#define LRC_RAM_REPLAY_INDEX         1
#define LRC_RAM_POSTED_RING          2
#define LRC_RAM_CPL_RING             3
#define LRC_RAM_READ_BUFFER          4
#define LRC_RAM_TX_POSTED            5

#define LRC_ECC_STATUS_BASE          0x1080u
#define LRC_ECC_INJECT_BASE          0x10C0u
#define LRC_ECC_STATUS(ram)          (LRC_ECC_STATUS_BASE + 4u * (ram))
#define LRC_ECC_INJECT(ram)          (LRC_ECC_INJECT_BASE + 4u * (ram))

#define LRC_ECC_STATUS_CORRECTED_SHIFT 0
#define LRC_ECC_STATUS_CORRECTED_MASK  0x0000FFFFu
#define LRC_ECC_STATUS_UNCORRECTABLE   0x00010000u
#define LRC_ECC_INJECT_SINGLE          0x00000001u
#define LRC_ECC_INJECT_DOUBLE          0x00000002u

/* Outbound windows */
#define LRC_NUM_WINDOWS              8
#define LRC_WIN_BASE                 0x1100u
#define LRC_WIN_STRIDE               0x20u
#define LRC_WIN_CTRL_OFS             0x00u
#define LRC_WIN_BASE_LO_OFS          0x04u
#define LRC_WIN_BASE_HI_OFS          0x08u
#define LRC_WIN_LIMIT_LO_OFS         0x0Cu
#define LRC_WIN_LIMIT_HI_OFS         0x10u
#define LRC_WIN_TARGET_LO_OFS        0x14u
#define LRC_WIN_TARGET_HI_OFS        0x18u
#define LRC_WIN_CTRL(n)      (LRC_WIN_BASE + LRC_WIN_STRIDE * (n) + LRC_WIN_CTRL_OFS)
#define LRC_WIN_BASE_LO(n)   (LRC_WIN_BASE + LRC_WIN_STRIDE * (n) + LRC_WIN_BASE_LO_OFS)
#define LRC_WIN_BASE_HI(n)   (LRC_WIN_BASE + LRC_WIN_STRIDE * (n) + LRC_WIN_BASE_HI_OFS)
#define LRC_WIN_LIMIT_LO(n)  (LRC_WIN_BASE + LRC_WIN_STRIDE * (n) + LRC_WIN_LIMIT_LO_OFS)
#define LRC_WIN_LIMIT_HI(n)  (LRC_WIN_BASE + LRC_WIN_STRIDE * (n) + LRC_WIN_LIMIT_HI_OFS)
#define LRC_WIN_TARGET_LO(n) (LRC_WIN_BASE + LRC_WIN_STRIDE * (n) + LRC_WIN_TARGET_LO_OFS)
#define LRC_WIN_TARGET_HI(n) (LRC_WIN_BASE + LRC_WIN_STRIDE * (n) + LRC_WIN_TARGET_HI_OFS)

#define LRC_WIN_CTRL_ENABLE          0x00000001u
#define LRC_WIN_CTRL_KIND_SHIFT      4
#define LRC_WIN_CTRL_KIND_MASK       0x00000030u
#define LRC_WIN_KIND_MEM             0
#define LRC_WIN_KIND_IO              1
#define LRC_WIN_KIND_CFG             2
#define LRC_WIN_LIMIT_LO_RESET       0x00000FFFu

#endif
