/* Hornshark-SUL register map: byte offsets on the APB port, fields and fault codes. */
#ifndef HSK_REGS_H
#define HSK_REGS_H

/* Offsets */
#define HSK_REG_ID                0x000u
#define HSK_REG_CTRL              0x004u
#define HSK_REG_OWN_PEER          0x008u
#define HSK_REG_MAC_LO            0x00Cu
#define HSK_REG_MAC_HI            0x010u
#define HSK_REG_ETYPE             0x014u
#define HSK_REG_INCARNATION       0x018u
#define HSK_REG_RTX_TIMEOUT       0x01Cu
#define HSK_REG_RETRY_LIMIT       0x020u
#define HSK_REG_BUSY_BACKOFF      0x024u
#define HSK_REG_E2E_TIMEOUT       0x028u
#define HSK_REG_PEER_RESTART      0x030u
#define HSK_REG_IRQ_STATUS        0x040u
#define HSK_REG_IRQ_ENABLE        0x044u
#define HSK_REG_FAULT_STATUS      0x050u
#define HSK_REG_FAULT_INFO        0x054u
#define HSK_REG_FAULT_ADDR_LO     0x058u
#define HSK_REG_FAULT_ADDR_HI     0x05Cu
#define HSK_REG_FAULT_POP         0x060u
#define HSK_REG_WIN_BASE_LO       0x080u
#define HSK_REG_WIN_BASE_HI       0x084u
#define HSK_REG_WIN_LIMIT_LO      0x088u
#define HSK_REG_WIN_LIMIT_HI      0x08Cu
#define HSK_REG_WIN_REMOTE_LO     0x090u
#define HSK_REG_WIN_REMOTE_HI     0x094u
#define HSK_REG_WIN_COMMIT        0x098u
#define HSK_REG_GUARD_BASE(w)     (0x100u + 16u * (unsigned)(w))
#define HSK_REG_GUARD_LIMIT(w)    (0x104u + 16u * (unsigned)(w))
#define HSK_REG_GUARD_RELOC(w)    (0x108u + 16u * (unsigned)(w))
#define HSK_REG_GUARD_CTRL(w)     (0x10Cu + 16u * (unsigned)(w))
#define HSK_REG_GUARD_COMMIT      0x180u
#define HSK_REG_SESS_UP_LO        0x200u
#define HSK_REG_SESS_UP_HI        0x204u
#define HSK_REG_ACL_READ_LO       0x300u
#define HSK_REG_ACL_READ_HI       0x304u
#define HSK_REG_ACL_WRITE_LO      0x308u
#define HSK_REG_ACL_WRITE_HI      0x30Cu
#define HSK_REG_ACL_ATOMIC_LO     0x310u
#define HSK_REG_ACL_ATOMIC_HI     0x314u
#define HSK_REG_ACL_COMMIT        0x318u
#define HSK_REG_BUCKET_RATE       0x340u
#define HSK_REG_BUCKET_BURST      0x344u
#define HSK_REG_DRR_QUANTUM       0x348u
#define HSK_REG_BUCKET_COMMIT     0x34Cu
#define HSK_REG_TAG_CAP_RD        0x380u
#define HSK_REG_TAG_CAP_WR        0x384u
#define HSK_REG_TAG_CAP_COMMIT    0x388u
#define HSK_REG_CNT_PEER_SEL      0x400u
#define HSK_REG_CNT_CLEAR         0x404u
#define HSK_REG_CNT_RTX_EXPIRE    0x410u
#define HSK_REG_CNT_NAK_RX        0x414u
#define HSK_REG_CNT_BUSY_RX       0x418u
#define HSK_REG_CNT_REPLAY        0x41Cu
#define HSK_REG_CNT_NAK_TX        0x420u
#define HSK_REG_CNT_BUSY_TX       0x424u
#define HSK_REG_CNT_DISC_FCS      0x440u
#define HSK_REG_CNT_DISC_HDR_CRC  0x444u
#define HSK_REG_CNT_DISC_ELEM_CRC 0x448u
#define HSK_REG_CNT_DISC_TRUNC    0x44Cu
#define HSK_REG_CNT_DISC_SEQ_GAP  0x450u
#define HSK_REG_CNT_DISC_DUP      0x454u
#define HSK_REG_CNT_DISC_REFUSED  0x458u
#define HSK_REG_CNT_DISC_SESSION  0x45Cu
#define HSK_REG_HBM_STRAY         0x460u

/* Sizes */
#define HSK_ID_VALUE            0x48534B01u
#define HSK_NUM_PEERS           64u
#define HSK_NUM_PARTITIONS      64u
#define HSK_NUM_FAB_WINDOWS     64u
#define HSK_NUM_GUARD_WINDOWS   8u
#define HSK_FAULT_LOG_DEPTH     16u
#define HSK_PAGE_SHIFT          12u
#define HSK_NUM_RD_TAGS         256u
#define HSK_NUM_WR_TAGS         128u

/* CTRL */
#define HSK_CTRL_LINK_EN        0x00000001u

/* OWN_PEER */
#define HSK_OWN_PEER_MASK       0x0000003Fu
#define HSK_OWN_PEER_SHIFT      0u

/* MAC_LO, MAC_HI: the prefix is {MAC_HI[15:0], MAC_LO[31:6]} */
#define HSK_MAC_LO_MASK         0xFFFFFFC0u
#define HSK_MAC_LO_SHIFT        6u
#define HSK_MAC_HI_MASK         0x0000FFFFu
#define HSK_MAC_HI_SHIFT        0u

/* ETYPE, INCARNATION */
#define HSK_ETYPE_MASK          0x0000FFFFu
#define HSK_INCARNATION_MASK    0x0000FFFFu

/* Timers, in cycles */
#define HSK_TIMER_MASK          0x00FFFFFFu
#define HSK_RETRY_LIMIT_MASK    0x0000000Fu

/* IRQ_STATUS, IRQ_ENABLE */
#define HSK_IRQ_FAULT           0x00000001u
#define HSK_IRQ_OVERFLOW        0x00000002u

/* FAULT_STATUS */
#define HSK_FAULT_STATUS_COUNT_MASK      0x000000FFu
#define HSK_FAULT_STATUS_COUNT_SHIFT     0u
#define HSK_FAULT_STATUS_OVERFLOW_MASK   0xFFFF0000u
#define HSK_FAULT_STATUS_OVERFLOW_SHIFT  16u

/* FAULT_INFO */
#define HSK_FAULT_INFO_VALID             0x80000000u
#define HSK_FAULT_INFO_CODE_MASK         0x0F000000u
#define HSK_FAULT_INFO_CODE_SHIFT        24u
#define HSK_FAULT_INFO_PEER_MASK         0x003F0000u
#define HSK_FAULT_INFO_PEER_SHIFT        16u
#define HSK_FAULT_INFO_PART_MASK         0x00003F00u
#define HSK_FAULT_INFO_PART_SHIFT        8u

/* FAULT_ADDR_HI */
#define HSK_FAULT_ADDR_HI_MASK           0x0000FFFFu

/* Fault codes */
#define HSK_FAULT_DECERR                 1u
#define HSK_FAULT_ACL                    2u
#define HSK_FAULT_GUARD                  3u
#define HSK_FAULT_TIMEOUT                4u
#define HSK_FAULT_PEER_DOWN              5u
#define HSK_FAULT_SESS_RESTART           6u

/* WIN_BASE, WIN_LIMIT, WIN_REMOTE staging */
#define HSK_WIN_LO_MASK                  0xFFFFF000u
#define HSK_WIN_HI_MASK                  0x0000FFFFu
#define HSK_WIN_REMOTE_HI_MASK           0x000000FFu

/* WIN_COMMIT */
#define HSK_WIN_COMMIT_ENTRY_MASK        0x0000003Fu
#define HSK_WIN_COMMIT_ENTRY_SHIFT       0u
#define HSK_WIN_COMMIT_PEER_MASK         0x00003F00u
#define HSK_WIN_COMMIT_PEER_SHIFT        8u
#define HSK_WIN_COMMIT_VALID             0x00010000u

/* GUARD_BASE, GUARD_LIMIT, GUARD_RELOC: page numbers, address bits 39:12 */
#define HSK_GUARD_PAGE_MASK              0x0FFFFFFFu

/* GUARD_CTRL */
#define HSK_GUARD_CTRL_VALID             0x00000001u
#define HSK_GUARD_CTRL_READ              0x00000002u
#define HSK_GUARD_CTRL_WRITE             0x00000004u
#define HSK_GUARD_CTRL_ATOMIC            0x00000008u

/* GUARD_COMMIT */
#define HSK_GUARD_COMMIT_PART_MASK       0x0000003Fu
#define HSK_GUARD_COMMIT_PART_SHIFT      0u
#define HSK_GUARD_COMMIT_BUSY            0x00000001u
#define HSK_GUARD_COMMIT_LAST_MASK       0x00003F00u
#define HSK_GUARD_COMMIT_LAST_SHIFT      8u

/* ACL_COMMIT, TAG_CAP_COMMIT */
#define HSK_COMMIT_PART_MASK             0x0000003Fu
#define HSK_COMMIT_PART_SHIFT            0u

/* BUCKET_RATE: bytes per cycle with 16 fractional bits */
#define HSK_BUCKET_RATE_MASK             0x00FFFFFFu
#define HSK_BUCKET_RATE_FRAC_BITS        16u

/* BUCKET_BURST, DRR_QUANTUM: bytes */
#define HSK_BUCKET_BURST_MASK            0x0001FFFFu
#define HSK_BUCKET_BURST_MAX             65536u
#define HSK_DRR_QUANTUM_MASK             0x00000FFFu

/* BUCKET_COMMIT */
#define HSK_BUCKET_COMMIT_PART_MASK      0x0000003Fu
#define HSK_BUCKET_COMMIT_PART_SHIFT     0u
#define HSK_BUCKET_COMMIT_ENABLE         0x00010000u

/* TAG_CAP_RD, TAG_CAP_WR */
#define HSK_TAG_CAP_RD_MASK              0x000001FFu
#define HSK_TAG_CAP_WR_MASK              0x000000FFu

/* PEER_RESTART, CNT_PEER_SEL */
#define HSK_PEER_RESTART_MASK            0x0000003Fu
#define HSK_CNT_PEER_SEL_MASK            0x0000003Fu

/* Counters: per-peer counters stop at 0xFFFF, per-node counters at 0xFFFFFFFF */
#define HSK_CNT_PEER_MASK                0x0000FFFFu
#define HSK_CNT_PEER_MAX                 0x0000FFFFu
#define HSK_CNT_NODE_MAX                 0xFFFFFFFFu

/* Reset settings */
#define HSK_BUCKET_RATE_RESET            0x00FFFFFFu
#define HSK_BUCKET_BURST_RESET           65536u
#define HSK_DRR_QUANTUM_RESET            640u

#endif /* HSK_REGS_H */
