/* Elektrenai-HNF slice register map */

#ifndef EHN_REGS_H
#define EHN_REGS_H

/* Identification and control */
#define EHN_ID                      0x000u
#define EHN_ID_VALUE                0x45484E01u
#define EHN_ID_REVISION_SHIFT       0u
#define EHN_ID_REVISION_MASK        0xFFu

#define EHN_CTRL                    0x004u
#define EHN_CTRL_DRAIN_REQ          (1u << 0)
/* BCAST_ALL 1: every request snoops all caching requesters as in a degraded set, and entries are rebuilt
   from the answers. 0: only degraded sets broadcast. */
#define EHN_CTRL_BCAST_ALL          (1u << 1)
#define EHN_CTRL_POISON_MODE_ERR    (1u << 2)
#define EHN_CTRL_SCRUB_EN           (1u << 3)

#define EHN_STATUS                  0x008u
#define EHN_STATUS_DRAINED          (1u << 0)
#define EHN_STATUS_INIT_DONE        (1u << 1)
#define EHN_STATUS_FENCE_ACTIVE     (1u << 2)
#define EHN_STATUS_FENCE_ALL        (1u << 3)
#define EHN_STATUS_IDLE_SHIFT       16u
#define EHN_STATUS_IDLE_MASK        0x1FFu
#define EHN_IDLE_SLC                (1u << 0)
#define EHN_IDLE_MEMIF              (1u << 1)
#define EHN_IDLE_DATABUF            (1u << 2)
#define EHN_IDLE_SNOOP              (1u << 3)
#define EHN_IDLE_SF                 (1u << 4)
#define EHN_IDLE_TAGPIPE            (1u << 5)
#define EHN_IDLE_TRACKER            (1u << 6)
#define EHN_IDLE_INGRESS            (1u << 7)
#define EHN_IDLE_DVM                (1u << 8)

#define EHN_DEGRADE_CLEAR           0x00Cu
#define EHN_DEGRADE_CLEAR_GO        (1u << 0)

#define EHN_FENCE_CLEAR             0x02Cu
#define EHN_FENCE_CLEAR_GO          (1u << 0)

#define EHN_ABSORB_CLEAR            0x038u
#define EHN_ABSORB_CLEAR_TRACKER    (1u << 0)
#define EHN_ABSORB_CLEAR_VICTIM     (1u << 1)

/* Victim-buffer absorbing records, one per TxnID 0x40 + i */
#define EHN_VB_TXN_IDS              16u
#define EHN_VB_TXN_BASE             0x40u
#define EHN_VB_ABSORBED             0x03Cu
#define EHN_VB_ABSORBED_MASK        0xFFFFu
#define EHN_VB_ABSORB_ADDR_LO(i)    (0x080u + 8u * (i))
#define EHN_VB_ABSORB_ADDR_HI(i)    (0x084u + 8u * (i))
#define EHN_VB_ABSORB_ADDR_LO_MASK  0xFFFFFFC0u
#define EHN_VB_ABSORB_ADDR_HI_MASK  0xFFFFu

/* Mode registers, writable only while drained */
#define EHN_RNF_BASE                0x010u
#define EHN_RNI_BASE                0x014u
#define EHN_NODE_ID_MASK            0x7Fu

#define EHN_HASH_CTRL               0x018u
#define EHN_HASH_CTRL_CHECK_EN      (1u << 0)

#define EHN_DIRECT_CTRL             0x01Cu
#define EHN_DIRECT_CTRL_DCT_EN      (1u << 0)
#define EHN_DIRECT_CTRL_DMT_EN      (1u << 1)
#define EHN_DIRECT_CTRL_DWT_EN      (1u << 2)

#define EHN_STASH_EN                0x020u

#define EHN_WDOG_LIMIT              0x024u
#define EHN_WDOG_LIMIT_MASK         0xFFFu
#define EHN_WDOG_LIMIT_UNIT         256u

#define EHN_SCRUB_INTERVAL          0x028u
#define EHN_SCRUB_INTERVAL_MASK     0xFFFFu

#define EHN_CLASS_FLOOR             0x030u
#define EHN_CLASS_FLOOR_SHIFT(c)    (8u * (c))
#define EHN_CLASS_FLOOR_MASK        0x7Fu

#define EHN_GROUP_POLICY            0x034u
#define EHN_GROUP_POLICY_SHIFT(g)   (2u * (g))
#define EHN_GROUP_POLICY_MASK       0x3u
#define EHN_POLICY_ALL              0x0u
#define EHN_POLICY_VICTIM           0x1u
#define EHN_POLICY_NONE             0x2u

#define EHN_WAY_MASK(g)             (0x040u + 4u * (g))
#define EHN_WAY_MASK_MASK           0xFFFFu

#define EHN_GROUP_MAP(rn)           (0x050u + 4u * ((rn) / 16u))
#define EHN_GROUP_MAP_SHIFT(rn)     (2u * ((rn) % 16u))
#define EHN_GROUP_MAP_MASK          0x3u
#define EHN_RN_INDEX_RNF(k)         (k)
#define EHN_RN_INDEX_RNI(j)         (32u + (j))

#define EHN_DVM_CTRL                0x060u
#define EHN_DVM_CTRL_EN             (1u << 0)
#define EHN_DVM_RNF_MASK            0x064u
#define EHN_DVM_RND_MASK            0x068u
#define EHN_DVM_RND_MASK_MASK       0xFFFFu

/* Address-map regions */
#define EHN_REGIONS                 8u
#define EHN_REGION_BASE_LO(n)       (0x100u + 0x10u * (n))
#define EHN_REGION_BASE_HI(n)       (0x104u + 0x10u * (n))
#define EHN_REGION_CTRL(n)          (0x108u + 0x10u * (n))
#define EHN_REGION_BASE_LO_MASK     0xFFFFF000u
#define EHN_REGION_BASE_HI_MASK     0xFFFFu
#define EHN_REGION_CTRL_SIZE_SHIFT  0u
#define EHN_REGION_CTRL_SIZE_MASK   0x3Fu
#define EHN_REGION_CTRL_SIZE_MIN    12u
#define EHN_REGION_CTRL_SIZE_MAX    47u
#define EHN_REGION_CTRL_NID_SHIFT   8u
#define EHN_REGION_CTRL_NID_MASK    0x7Fu
#define EHN_REGION_CTRL_VALID       (1u << 31)

/* Error records, one per source */
#define EHN_ERR_SRC_LINK            0u
#define EHN_ERR_SRC_REQ             1u
#define EHN_ERR_SRC_WDOG            2u
#define EHN_ERR_SRC_SF              3u
#define EHN_ERR_SRC_SLC_TAG         4u
#define EHN_ERR_SRC_SLC_DATA        5u
#define EHN_ERR_SRC_DB              6u
#define EHN_ERR_SRC_PLRU            7u
#define EHN_ERR_SRC_MEM             8u
#define EHN_ERR_SRC_PROTO           9u
#define EHN_ERR_SRC_VB_WDOG         10u
#define EHN_ERR_SRC_DVM             11u
#define EHN_ERR_SOURCES             12u

#define EHN_ERR_STATUS(s)           (0x200u + 0x10u * (s))
#define EHN_ERR_ADDR_LO(s)          (0x204u + 0x10u * (s))
#define EHN_ERR_ADDR_HI(s)          (0x208u + 0x10u * (s))
#define EHN_ERR_INFO(s)             (0x20Cu + 0x10u * (s))
#define EHN_ERR_STATUS_VALID        (1u << 0)
#define EHN_ERR_STATUS_SEV_SHIFT    1u
#define EHN_ERR_STATUS_SEV_MASK     0x3u
#define EHN_ERR_STATUS_OVF_SHIFT    8u
#define EHN_ERR_STATUS_OVF_MASK     0xFFu
#define EHN_ERR_ADDR_HI_MASK        0xFFFFu
#define EHN_ERR_SEV_CORRECTED       0u
#define EHN_ERR_SEV_UNCORR          1u
#define EHN_ERR_SEV_FATAL           2u

/* Link error INFO */
#define EHN_LINK_INFO_REQ_SHIFT     0u
#define EHN_LINK_INFO_RSP_SHIFT     8u
#define EHN_LINK_INFO_DAT_SHIFT     16u
#define EHN_LINK_INFO_CHUNKS_MASK   0xFFu
#define EHN_LINK_INFO_TXN_SHIFT     24u
#define EHN_LINK_INFO_TXN_MASK      0xFFu

/* Request error INFO */
#define EHN_REQ_INFO_TXN_SHIFT      0u
#define EHN_REQ_INFO_TXN_MASK       0xFFu
#define EHN_REQ_INFO_SRC_SHIFT      8u
#define EHN_REQ_INFO_SRC_MASK       0x7Fu
#define EHN_REQ_INFO_OPCODE_SHIFT   16u
#define EHN_REQ_INFO_OPCODE_MASK    0x3Fu
#define EHN_REQ_INFO_CAUSE_SHIFT    24u
#define EHN_REQ_INFO_CAUSE_MASK     0x3u
#define EHN_REQ_CAUSE_UNMAPPED      1u
#define EHN_REQ_CAUSE_MISROUTE      2u
#define EHN_REQ_CAUSE_ILLEGAL       3u

/* Protocol error INFO */
#define EHN_PROTO_INFO_KIND_SHIFT   28u
#define EHN_PROTO_INFO_KIND_MASK    0xFu
#define EHN_PROTO_KIND_RSP          1u
#define EHN_PROTO_KIND_DAT          2u
#define EHN_PROTO_INFO_RSP_TXN_SHIFT 8u
#define EHN_PROTO_INFO_RSP_TXN_MASK 0xFFu
#define EHN_PROTO_INFO_DAT_TXN_SHIFT 8u
#define EHN_PROTO_INFO_DAT_TXN_MASK 0x7Fu

/* Victim-buffer watchdog INFO */
#define EHN_VB_WDOG_INFO_TXN_SHIFT  0u
#define EHN_VB_WDOG_INFO_TXN_MASK   0xFFu
#define EHN_VB_WDOG_INFO_PHASE_SHIFT 8u
#define EHN_VB_WDOG_INFO_PHASE_MASK 0x7u
#define EHN_VB_WDOG_INFO_OWNER_SHIFT 16u
#define EHN_VB_WDOG_INFO_OWNER_MASK 0x1Fu
#define EHN_VB_WDOG_INFO_STATE_SHIFT 24u
#define EHN_VB_WDOG_INFO_STATE_MASK 0x3u

/* DVM INFO, with the slot IDs 0x50 + 4 * generation + slot */
#define EHN_DVM_TXN_BASE            0x50u
#define EHN_DVM_TXN_IDS             8u
#define EHN_DVM_INFO_CAUSE_SHIFT    28u
#define EHN_DVM_INFO_CAUSE_MASK     0xFu
#define EHN_DVM_INFO_OPCODE_SHIFT   24u
#define EHN_DVM_INFO_OPCODE_MASK    0xFu
#define EHN_DVM_INFO_NODE_SHIFT     16u
#define EHN_DVM_INFO_NODE_MASK      0x7Fu
#define EHN_DVM_INFO_TXN_SHIFT      8u
#define EHN_DVM_INFO_TXN_MASK       0xFFu
#define EHN_DVM_INFO_REQUESTER_SHIFT 0u
#define EHN_DVM_INFO_REQUESTER_MASK 0x7Fu
#define EHN_DVM_INFO_RESP_ERR_SHIFT 3u
#define EHN_DVM_INFO_RESP_ERR_MASK  0x3u
#define EHN_DVM_INFO_RESP_SHIFT     0u
#define EHN_DVM_INFO_RESP_MASK      0x7u
#define EHN_DVM_CAUSE_EXPIRED       1u
#define EHN_DVM_CAUSE_STRAY_ANSWER  2u
#define EHN_DVM_CAUSE_STRAY_DATA    3u
#define EHN_DVM_CAUSE_BAD_ANSWER    4u
#define EHN_DVM_CAUSE_POISON        5u
#define EHN_DVM_CAUSE_RESERVED_TYPE 6u

/* Corrected-error counters */
#define EHN_CE_SF                   0u
#define EHN_CE_SLC_TAG              1u
#define EHN_CE_SLC_DATA             2u
#define EHN_CE_DB                   3u
#define EHN_CE_PLRU                 4u
#define EHN_CE_SOURCES              5u
#define EHN_CE_COUNT(c)             (0x300u + 4u * (c))
#define EHN_CE_COUNT_MASK           0xFFFFu

/* Interrupt */
#define EHN_IRQ_ENABLE              0x380u
#define EHN_IRQ_STATUS              0x384u
#define EHN_IRQ_SRC(s)              (1u << (s))
#define EHN_IRQ_MASK                0xFFFu

#endif /* EHN_REGS_H */
