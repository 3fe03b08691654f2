/* Markab-NTB register map */

#ifndef MKB_REGS_H
#define MKB_REGS_H

/* Configuration space offsets (each function, Type 0) */
#define MKB_CFG_ID                 0x000u
#define MKB_CFG_COMMAND            0x004u
#define MKB_CFG_CLASS_REV          0x008u
#define MKB_CFG_HEADER             0x00Cu
#define MKB_CFG_BAR(n)             (0x010u + 4u * (n))
#define MKB_CFG_SUBSYS             0x02Cu
#define MKB_CFG_CAP_PTR            0x034u
#define MKB_CFG_INTERRUPT          0x03Cu

#define MKB_CMD_MSE                (1u << 1)
#define MKB_CMD_BME                (1u << 2)
#define MKB_CMD_PERR_RESP          (1u << 6)
#define MKB_CMD_SERR_EN            (1u << 8)
#define MKB_CMD_INTX_DISABLE       (1u << 10)
#define MKB_STS_CAP_LIST           (1u << 20)
#define MKB_STS_SIG_TARGET_ABORT   (1u << 27)
#define MKB_STS_SIG_SYSTEM_ERROR   (1u << 30)
#define MKB_STS_DET_PARITY_ERROR   (1u << 31)

#define MKB_BAR_PREFETCH           0x8u
#define MKB_BAR_TYPE_64            0x4u
#define MKB_BAR0_SIZE_LOG2         14u

/* Power Management capability */
#define MKB_CFG_PM_CAP             0x040u
#define MKB_CFG_PMCSR              0x044u
#define MKB_PMCSR_STATE_MASK       0x3u
#define MKB_PMCSR_D0               0x0u
#define MKB_PMCSR_D3HOT            0x3u
#define MKB_PMCSR_NO_SOFT_RESET    (1u << 3)

/* MSI-X capability */
#define MKB_CFG_MSIX_CAP           0x050u
#define MKB_CFG_MSIX_TABLE         0x054u
#define MKB_CFG_MSIX_PBA           0x058u
#define MKB_MSIX_TABLE_SIZE_MASK   (0x7FFu << 16)
#define MKB_MSIX_FUNCTION_MASK     (1u << 30)
#define MKB_MSIX_ENABLE            (1u << 31)

/* PCI Express capability */
#define MKB_CFG_PCIE_CAP           0x060u
#define MKB_CFG_DEV_CAP            0x064u
#define MKB_CFG_DEV_CTL            0x068u
#define MKB_CFG_LINK_CAP           0x06Cu
#define MKB_CFG_LINK_CTL           0x070u
#define MKB_CFG_DEV_CAP2           0x084u
#define MKB_CFG_DEV_CTL2           0x088u
#define MKB_CFG_LINK_CAP2          0x08Cu

#define MKB_DEVCAP_SPL_VALUE_SHIFT 18u
#define MKB_DEVCAP_SPL_VALUE_MASK  (0xFFu << 18)
#define MKB_DEVCAP_SPL_SCALE_SHIFT 26u
#define MKB_DEVCAP_SPL_SCALE_MASK  (0x3u << 26)
#define MKB_DEVCTL_RO_EN           (1u << 4)
#define MKB_DEVCTL_MPS_SHIFT       5u
#define MKB_DEVCTL_MPS_MASK        (0x7u << 5)
#define MKB_DEVCTL_EXT_TAG_EN      (1u << 8)
#define MKB_DEVCTL_NS_EN           (1u << 11)
#define MKB_DEVCTL_MRRS_SHIFT      12u
#define MKB_DEVCTL_MRRS_MASK       (0x7u << 12)
#define MKB_DEVCTL_COR_REP         (1u << 0)
#define MKB_DEVCTL_NF_REP          (1u << 1)
#define MKB_DEVCTL_FATAL_REP       (1u << 2)
#define MKB_DEVCTL_UR_REP          (1u << 3)
#define MKB_DEVSTS_SHIFT           16u
#define MKB_DEVSTS_COR_DETECTED    (1u << 16)
#define MKB_DEVSTS_NF_DETECTED     (1u << 17)
#define MKB_DEVSTS_FATAL_DETECTED  (1u << 18)
#define MKB_DEVSTS_UR_DETECTED     (1u << 19)
#define MKB_LINKCTL_RCB            (1u << 3)
#define MKB_LINKSTS_SPEED_SHIFT    16u
#define MKB_LINKSTS_SPEED_MASK     (0xFu << 16)
#define MKB_LINKSTS_WIDTH_SHIFT    20u
#define MKB_LINKSTS_WIDTH_MASK     (0x3Fu << 20)
#define MKB_DEVCTL2_IDO_REQ_EN     (1u << 8)
#define MKB_DEVCTL2_IDO_CPL_EN     (1u << 9)
#define MKB_DEVCTL2_TAG10_REQ_EN   (1u << 12)

/* AER extended capability */
#define MKB_CFG_AER_CAP            0x100u
#define MKB_CFG_AER_UNCOR_STATUS   0x104u
#define MKB_CFG_AER_UNCOR_MASK     0x108u
#define MKB_CFG_AER_UNCOR_SEVERITY 0x10Cu
#define MKB_CFG_AER_CORR_STATUS    0x110u
#define MKB_CFG_AER_CORR_MASK      0x114u
#define MKB_CFG_AER_CTL            0x118u
#define MKB_CFG_AER_HEADER_LOG(n)  (0x11Cu + 4u * (n))

#define MKB_AER_DL_PROTOCOL        (1u << 4)
#define MKB_AER_SURPRISE_DOWN      (1u << 5)
#define MKB_AER_POISONED           (1u << 12)
#define MKB_AER_FC_PROTOCOL        (1u << 13)
#define MKB_AER_CPL_TIMEOUT        (1u << 14)
#define MKB_AER_COMPLETER_ABORT    (1u << 15)
#define MKB_AER_UNEXP_CPL          (1u << 16)
#define MKB_AER_RX_OVERFLOW        (1u << 17)
#define MKB_AER_MALFORMED          (1u << 18)
#define MKB_AER_UNSUPPORTED        (1u << 20)
#define MKB_AER_UNCOR_INTERNAL     (1u << 22)
#define MKB_AER_ADVISORY_NONFATAL  (1u << 13)
#define MKB_AER_CORR_INTERNAL      (1u << 14)
#define MKB_AER_UNCOR_MASK_RESET   0x00400000u
#define MKB_AER_UNCOR_SEV_RESET    0x00462030u
#define MKB_AER_CORR_MASK_RESET    0x00006000u
#define MKB_AER_FIRST_ERROR_MASK   0x1Fu

/* BAR0, 16 KiB, DW or aligned QW accesses */
#define MKB_BAR0_BRIDGE_STATUS     0x0000u
#define MKB_BAR0_WIN_CTRL          0x0004u
#define MKB_BAR0_XLAT2_LO          0x0010u
#define MKB_BAR0_XLAT2_HI          0x0014u
#define MKB_BAR0_XLAT4_LO          0x0018u
#define MKB_BAR0_XLAT4_HI          0x001Cu
#define MKB_BAR0_ALLOW1(n)         (0x0100u + 4u * (n))
#define MKB_BAR0_ALLOW2(n)         (0x0180u + 4u * (n))
#define MKB_BAR0_ALLOW4(n)         (0x0200u + 4u * (n))
#define MKB_BAR0_DB_STATUS         0x0400u
#define MKB_BAR0_DB_MASK           0x0404u
#define MKB_BAR0_DB_PEER_SET       0x0408u
#define MKB_BAR0_SPAD(n)           (0x0500u + 4u * (n))
#define MKB_BAR0_PEER_SPAD(n)      (0x0540u + 4u * (n))
#define MKB_BAR0_VECTOR_MAP(n)     (0x0600u + 4u * (n))
#define MKB_BAR0_LUT_LO(n)         (0x0800u + 8u * (n))
#define MKB_BAR0_LUT_HI(n)         (0x0804u + 8u * (n))
#define MKB_BAR0_MSIX_TABLE        0x2000u
#define MKB_BAR0_MSIX_ENTRY(n)     (0x2000u + 16u * (n))
#define MKB_BAR0_MSIX_ADDR_LO(n)   (0x2000u + 16u * (n))
#define MKB_BAR0_MSIX_ADDR_HI(n)   (0x2004u + 16u * (n))
#define MKB_BAR0_MSIX_DATA(n)      (0x2008u + 16u * (n))
#define MKB_BAR0_MSIX_CTRL(n)      (0x200Cu + 16u * (n))
#define MKB_BAR0_MSIX_PBA          0x3000u

#define MKB_STATUS_SIDE_B          (1u << 0)
#define MKB_STATUS_PEER_USABLE     (1u << 1)
#define MKB_STATUS_PEER_LINK_UP    (1u << 2)
#define MKB_WIN_LUT                (1u << 0)
#define MKB_WIN_BAR2               (1u << 1)
#define MKB_WIN_BAR4               (1u << 2)
#define MKB_ALLOW_VALID            (1u << 31)
#define MKB_ALLOW_RID_MASK         0xFFFFu
#define MKB_LUT_VALID              (1u << 0)
#define MKB_LUT_LO_ADDR_MASK       0xFFFFF000u
#define MKB_ALLOW_N                32u
#define MKB_LUT_N                  256u

/* Doorbells, scratchpads and MSI-X */
#define MKB_DB_BITS                32u
#define MKB_SPAD_N                 16u
#define MKB_MSIX_N                 32u
#define MKB_VECTOR_MAP_N           34u
#define MKB_VECTOR_MAP_MASK        0x1Fu
#define MKB_VECTOR_PEER_LINK       32u
#define MKB_VECTOR_ERROR           33u
#define MKB_MSIX_ADDR_LO_MASK      0xFFFFFFFCu
#define MKB_MSIX_CTRL_MASKED       (1u << 0)

/* APB, bridge-wide and per side (0 = A, 1 = B) */
#define MKB_APB_BRIDGE_ID          0x0000u
#define MKB_APB_BRIDGE_ID_VALUE    0x4D4B4201u
#define MKB_APB_VID_DID(s)         (0x0010u + 0x40u * (s))
#define MKB_APB_SUBSYS(s)          (0x0014u + 0x40u * (s))
#define MKB_APB_CLASS_REV(s)       (0x0018u + 0x40u * (s))
#define MKB_APB_BAR1_SIZE(s)       (0x001Cu + 0x40u * (s))
#define MKB_APB_BAR2_SIZE(s)       (0x0020u + 0x40u * (s))
#define MKB_APB_BAR4_SIZE(s)       (0x0024u + 0x40u * (s))
#define MKB_APB_LINK_STATUS(s)     (0x0028u + 0x40u * (s))
#define MKB_APB_CPL_TIMEOUT        0x0100u
#define MKB_APB_QUARANTINE         0x0104u
#define MKB_APB_CPL_MODE           0x0108u
#define MKB_APB_OCC_TAGS(d)        (0x0180u + 0x10u * (d))
#define MKB_APB_OCC_QUEUES(d)      (0x0184u + 0x10u * (d))
#define MKB_APB_OCC_PBUF(d)        (0x0188u + 0x10u * (d))
#define MKB_APB_ERR_FIRST(s)       (0x0200u + 0x100u * (s))
#define MKB_APB_ERR_FIRST_HDR(s, n) (0x0204u + 0x100u * (s) + 4u * (n))
#define MKB_APB_ERR_LAST(s)        (0x0214u + 0x100u * (s))
#define MKB_APB_ERR_LAST_HDR(s, n) (0x0218u + 0x100u * (s) + 4u * (n))
#define MKB_APB_COUNTER(s, e)      (0x0280u + 0x100u * (s) + 4u * (e))
#define MKB_APB_BAR0(s)            (0x4000u + 0x4000u * (s))

/* BAR sizes are log2 bytes in bits [7:0], and bits [31:8] are ignored and
   read 0. A nonzero value below the range reads back as the smallest size
   and one above it as the largest. */
#define MKB_BAR_SIZE_MASK          0xFFu
#define MKB_BAR1_SIZE_MIN          20u
#define MKB_BAR1_SIZE_MAX          31u
#define MKB_BAR2_SIZE_MIN          12u
#define MKB_BAR2_SIZE_MAX          63u
#define MKB_CPL_TIMEOUT_MIN_US     10u
#define MKB_CPL_TIMEOUT_MAX_US     64000u
#define MKB_CPL_MODE_A2B_ONES      (1u << 0)
#define MKB_CPL_MODE_B2A_ONES      (1u << 1)
#define MKB_ERR_VALID              (1u << 31)
#define MKB_ERR_CODE_MASK          0xFu
#define MKB_LINK_SPEED_MASK        0xFu
#define MKB_LINK_WIDTH_SHIFT       4u
#define MKB_LINK_WIDTH_MASK        (0x3Fu << 4)

/* Occupancy fields, direction 0 = A2B, 1 = B2A */
#define MKB_OCC_DIR_A2B            0u
#define MKB_OCC_DIR_B2A            1u
#define MKB_OCC_TAGS_BUSY_MASK     0x1FFu
#define MKB_OCC_TAGS_QUAR_SHIFT    16u
#define MKB_OCC_TAGS_QUAR_MASK     (0x1FFu << 16)
#define MKB_OCC_QUEUES_READS_MASK  0x3Fu
#define MKB_OCC_QUEUES_HDRS_SHIFT  16u
#define MKB_OCC_QUEUES_HDRS_MASK   (0x7Fu << 16)
#define MKB_OCC_PBUF_UNITS_MASK    0x7FFu
#define MKB_OCC_PBUF_UNIT_BYTES    16u

/* Event indices of the counters and error codes */
#define MKB_EVT_RX_MALFORMED       0u
#define MKB_EVT_RX_NULLIFIED       1u
#define MKB_EVT_RX_OVERFLOW        2u
#define MKB_EVT_HDR_PARITY         3u
#define MKB_EVT_UR                 4u
#define MKB_EVT_CA                 5u
#define MKB_EVT_PEER_DROP          6u
#define MKB_EVT_BAR0_DROP          7u
#define MKB_EVT_ECC_COR            8u
#define MKB_EVT_ECC_UNCOR          9u
#define MKB_EVT_TX_NULLIFIED       10u
#define MKB_EVT_CPL_UNEXP          11u
#define MKB_EVT_CPL_TIMEOUT        12u
#define MKB_EVT_MSG_DROPPED        13u
#define MKB_EVT_RX_POISONED        14u
#define MKB_EVT_N                  16u

#endif
