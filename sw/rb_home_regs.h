#ifndef RB_HOME_REGS_H
#define RB_HOME_REGS_H

/* REGISTER OFFSETS */
#define RB_HOME_STATUS           0x000u
#define RB_HOME_IRQ_ENABLE       0x004u
#define RB_HOME_ERR_FIRST        0x008u
#define RB_HOME_ERR_INFO         0x00Cu
#define RB_HOME_ERR_COUNT        0x010u
#define RB_HOME_ECC_INJECT       0x014u
#define RB_HOME_SCRUB_CTRL       0x018u
#define RB_HOME_SCRUB_INTERVAL   0x01Cu
#define RB_HOME_SCRUB_SET        0x020u
#define RB_HOME_SCRUB_PASSES     0x024u
#define RB_HOME_PART_WEIGHT(p)   (0x040u + 4u * (p))
#define RB_HOME_PART_CAP(p)      (0x060u + 4u * (p))
#define RB_HOME_AGENT_MAP(w)     (0x080u + 4u * (w))
#define RB_HOME_IO_MAP           0x0C0u
#define RB_HOME_STASH_CROSS      0x0C4u
#define RB_HOME_COMPLETIONS_LO(p) (0x100u + 16u * (p))
#define RB_HOME_COMPLETIONS_HI(p) (0x104u + 16u * (p))
#define RB_HOME_WAIT_LO(p)       (0x108u + 16u * (p))
#define RB_HOME_WAIT_HI(p)       (0x10Cu + 16u * (p))
#define RB_HOME_STASH_PLACED(p)   (0x180u + 4u * (p))
#define RB_HOME_STASH_DECLINED(p) (0x1A0u + 4u * (p))
#define RB_HOME_STASH_DROPPED(p)  (0x1C0u + 4u * (p))
#define RB_HOME_BW_CTRL(p)        (0x200u + 4u * (p))
#define RB_HOME_BW_READS(p)       (0x220u + 4u * (p))
#define RB_HOME_BW_WRITES(p)      (0x240u + 4u * (p))
#define RB_HOME_BW_THROTTLED(p)   (0x260u + 4u * (p))

#define RB_HOME_PARTITIONS       8u
#define RB_HOME_AGENT_MAP_WORDS  8u
#define RB_HOME_IO_PORTS         4u

/* STATUS */
#define RB_HOME_STATUS_SWEEP_DONE_SHIFT 0
#define RB_HOME_STATUS_SWEEP_DONE_MASK  0x00000001u
#define RB_HOME_STATUS_IRQ_SHIFT        1
#define RB_HOME_STATUS_IRQ_MASK         0x00000002u
#define RB_HOME_STATUS_SLICE_ID_SHIFT   4
#define RB_HOME_STATUS_SLICE_ID_MASK    0x000000F0u

/* IRQ_ENABLE, one bit per error code */
#define RB_HOME_ERR_CODE_BIT(code)      (1u << (code))
#define RB_HOME_IRQ_ENABLE_MASK         0x00000FFEu
#define RB_HOME_IRQ_ENABLE_RESET        0x00000014u

/* ERR_FIRST AND ERR_INFO */
#define RB_HOME_ERR_CODE_SHIFT          28
#define RB_HOME_ERR_CODE_MASK           0xF0000000u
#define RB_HOME_ERR_INFO_SHIFT          0
#define RB_HOME_ERR_INFO_MASK           0x0FFFFFFFu

/* ERR_COUNT */
#define RB_HOME_ERR_COUNT_PENDING_SHIFT 1
#define RB_HOME_ERR_COUNT_PENDING_MASK  0x00000FFEu
#define RB_HOME_ERR_COUNT_COUNT_SHIFT   16
#define RB_HOME_ERR_COUNT_COUNT_MASK    0x0FFF0000u
#define RB_HOME_ERR_COUNT_COUNT_MAX     4095u
#define RB_HOME_ERR_COUNT_CLEAR_SHIFT   31
#define RB_HOME_ERR_COUNT_CLEAR_MASK    0x80000000u

/* ECC_INJECT */
#define RB_HOME_ECC_INJECT_ARM_SHIFT    0
#define RB_HOME_ECC_INJECT_ARM_MASK     0x00000001u
#define RB_HOME_ECC_INJECT_DOUBLE_SHIFT 1
#define RB_HOME_ECC_INJECT_DOUBLE_MASK  0x00000002u
#define RB_HOME_ECC_INJECT_WAY_SHIFT    4
#define RB_HOME_ECC_INJECT_WAY_MASK     0x000000F0u
#define RB_HOME_ECC_INJECT_BIT_SHIFT    8
#define RB_HOME_ECC_INJECT_BIT_MASK     0x00007F00u
#define RB_HOME_ECC_INJECT_SET_SHIFT    16
#define RB_HOME_ECC_INJECT_SET_MASK     0x07FF0000u

/* SCRUB_CTRL, SCRUB_INTERVAL, SCRUB_SET AND SCRUB_PASSES */
#define RB_HOME_SCRUB_CTRL_ENABLE_SHIFT 0
#define RB_HOME_SCRUB_CTRL_ENABLE_MASK  0x00000001u
#define RB_HOME_SCRUB_INTERVAL_SHIFT    0
#define RB_HOME_SCRUB_INTERVAL_MASK     0x0000FFFFu
#define RB_HOME_SCRUB_INTERVAL_RESET    256u
#define RB_HOME_SCRUB_INTERVAL_MIN      16u  /* smaller values act as this */
#define RB_HOME_SCRUB_SET_SHIFT         0
#define RB_HOME_SCRUB_SET_MASK          0x000007FFu
#define RB_HOME_SCRUB_PASSES_MASK       0xFFFFFFFFu

/* PART_WEIGHT AND PART_CAP */
#define RB_HOME_PART_WEIGHT_SHIFT       0
#define RB_HOME_PART_WEIGHT_MASK        0x000000FFu
#define RB_HOME_PART_WEIGHT_RESET       0x00000001u
#define RB_HOME_PART_CAP_SHIFT          0
#define RB_HOME_PART_CAP_MASK           0x000001FFu

/* AGENT_MAP AND IO_MAP */
/* Agent a sits in word a / 8 at slot a % 8, and I/O port p in slot p of IO_MAP. */
#define RB_HOME_MAP_SLOT_SHIFT(slot)    (4u * (slot))
#define RB_HOME_MAP_SLOT_MASK(slot)     (0x7u << (4u * (slot)))
#define RB_HOME_AGENT_MAP_WORD(agent)   ((agent) / 8u)
#define RB_HOME_AGENT_MAP_SLOT(agent)   ((agent) % 8u)

/* STASH_CROSS, one bit per partition */
#define RB_HOME_STASH_CROSS_BIT(p)      (1u << (p))
#define RB_HOME_STASH_CROSS_MASK        0x000000FFu

/* BW_CTRL */
/* RATE is in 1/256 line per cycle. BURST is in lines. */
#define RB_HOME_BW_CTRL_ENABLE_SHIFT    0
#define RB_HOME_BW_CTRL_ENABLE_MASK     0x00000001u
#define RB_HOME_BW_CTRL_RATE_SHIFT      4
#define RB_HOME_BW_CTRL_RATE_MASK       0x00003FF0u
#define RB_HOME_BW_CTRL_BURST_SHIFT     16
#define RB_HOME_BW_CTRL_BURST_MASK      0x03FF0000u
#define RB_HOME_BW_CTRL_RESET           0x00202000u
#define RB_HOME_BW_RATE_ONE_LINE        256u
#define RB_HOME_BW_RATE_MIN             1u    /* 0 acts as this */
#define RB_HOME_BW_RATE_MAX             512u  /* larger values act as this */
#define RB_HOME_BW_BURST_MIN            32u   /* smaller values act as this */

/* COUNTERS */
/* Read the low word first. That read captures bits [47:32], which the high word then returns. */
#define RB_HOME_COUNTER_HI_MASK         0x0000FFFFu
/* The stash and regulator counters are single 32-bit words that wrap. */

/* ERROR CODES */
#define RB_HOME_ERR_NONE                0u
#define RB_HOME_ERR_ECC_CORRECTED       1u
#define RB_HOME_ERR_ECC_FATAL           2u
#define RB_HOME_ERR_MEM_READ            3u
#define RB_HOME_ERR_MEM_WRITE           4u
#define RB_HOME_ERR_CREDIT              5u
#define RB_HOME_ERR_LINK_CREDIT         6u
#define RB_HOME_ERR_UNEXPECTED          7u
#define RB_HOME_ERR_WRONG_SLICE         8u
#define RB_HOME_ERR_BAD_ATOMIC          9u
#define RB_HOME_ERR_IO                  10u
#define RB_HOME_ERR_BAD_STASH           11u

/* INFO FIELDS */
#define RB_HOME_INFO_ECC_SET_MASK       0x0000FFFFu
#define RB_HOME_INFO_ECC_WAY_SHIFT      16
#define RB_HOME_INFO_ECC_WAY_MASK       0x00FF0000u
#define RB_HOME_INFO_ECC_SCRUB_MASK     0x01000000u
#define RB_HOME_INFO_HTID_MASK          0x000000FFu
#define RB_HOME_INFO_AGENT_MASK         0x000000FFu
#define RB_HOME_INFO_UNEXPECTED_AGENT_SHIFT  8
#define RB_HOME_INFO_UNEXPECTED_AGENT_MASK   0x0000FF00u
#define RB_HOME_INFO_UNEXPECTED_OPCODE_SHIFT 16
#define RB_HOME_INFO_UNEXPECTED_OPCODE_MASK  0x00070000u
#define RB_HOME_INFO_UNEXPECTED_DAT_MASK     0x00080000u
#define RB_HOME_INFO_UNEXPECTED_REQ_MASK     0x00100000u
#define RB_HOME_INFO_BAD_ATOMIC_TXN_SHIFT    8
#define RB_HOME_INFO_BAD_ATOMIC_TXN_MASK     0x0000FF00u
#define RB_HOME_INFO_IO_PORT_MASK       0x00000003u
#define RB_HOME_INFO_IO_REASON_SHIFT    2
#define RB_HOME_INFO_IO_REASON_MASK     0x0000001Cu
#define RB_HOME_INFO_IO_ID_SHIFT        8
#define RB_HOME_INFO_IO_ID_MASK         0x0000FF00u
#define RB_HOME_INFO_IO_WRITE_MASK      0x00010000u
#define RB_HOME_INFO_BAD_STASH_AGENT_MASK    0x000000FFu
#define RB_HOME_INFO_BAD_STASH_PORT_MASK     0x00000003u
#define RB_HOME_INFO_BAD_STASH_ID_SHIFT      8
#define RB_HOME_INFO_BAD_STASH_ID_MASK       0x0000FF00u
#define RB_HOME_INFO_BAD_STASH_TARGET_SHIFT  16
#define RB_HOME_INFO_BAD_STASH_TARGET_MASK   0x01FF0000u
#define RB_HOME_INFO_BAD_STASH_IO_MASK       0x08000000u

/* link-credit error channels */
#define RB_HOME_CHANNEL_REQ             0x01u
#define RB_HOME_CHANNEL_RSP_IN          0x02u
#define RB_HOME_CHANNEL_DAT_IN          0x04u
#define RB_HOME_CHANNEL_SNP             0x08u
#define RB_HOME_CHANNEL_RSP_OUT         0x10u
#define RB_HOME_CHANNEL_DAT_OUT         0x20u

/* I/O refusal reasons */
#define RB_HOME_IO_REASON_BURST         1u
#define RB_HOME_IO_REASON_4K            2u
#define RB_HOME_IO_REASON_SIZE          3u
#define RB_HOME_IO_REASON_WRAP          4u
#define RB_HOME_IO_REASON_SLICE         5u

#endif
