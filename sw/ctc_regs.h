#ifndef CTC_REGS_H
#define CTC_REGS_H

#define CTC_NUM_CTX 8u
#define CTC_NUM_SLOTS 1024u

/* global registers */
#define CTC_ID 0x0000u
#define CTC_STATUS 0x0004u
#define CTC_CONTROL 0x0008u
#define CTC_ERR_STATUS 0x000Cu
#define CTC_ERR_IRQ_EN 0x0010u
#define CTC_BEAT_CAP 0x0014u
#define CTC_SCRUB_RATE 0x0018u
#define CTC_STATS_CTRL 0x001Cu
#define CTC_XLATE_INVAL 0x0020u
#define CTC_XLATE_FAULT 0x0024u

#define CTC_ID_VALUE 0x43544331u

#define CTC_STATUS_INIT_DONE (1u << 0)
#define CTC_STATUS_COMMIT_HELD (1u << 1)

#define CTC_CONTROL_PART_MODE_SHIFT 0u
#define CTC_CONTROL_PART_MODE_MASK 0x00000003u
#define CTC_CONTROL_STEREO_A_SHIFT 4u
#define CTC_CONTROL_STEREO_A_MASK 0x00000070u
#define CTC_CONTROL_STEREO_B_SHIFT 8u
#define CTC_CONTROL_STEREO_B_MASK 0x00000700u

#define CTC_PART_SHARED 0u
#define CTC_PART_PARTITIONED 1u
#define CTC_PART_STEREO 2u

/* ERR_STATUS and ERR_IRQ_EN bits; ERR_STATUS is write-one-to-clear */
#define CTC_ERR_SLOT_DISABLED (1u << 0)
#define CTC_ERR_BAD_FORMAT (1u << 1)
#define CTC_ERR_DECODE (1u << 2)
#define CTC_ERR_READ (1u << 3)
#define CTC_ERR_META_READ (1u << 4)
#define CTC_ERR_CONFIG (1u << 5)
#define CTC_ERR_XLATE (1u << 6)
#define CTC_ERR_ALL 0x0000007Fu

#define CTC_BEAT_CAP_MASK 0x000003FFu
#define CTC_BEAT_CAP_RESET 128u
#define CTC_BEAT_CAP_MIN 8u
#define CTC_BEAT_CAP_MAX 512u
/* beats of BEAT_CAP that each memory port holds for contexts with a nonzero FLOOR, while any has one */
#define CTC_BEAT_RESERVE(cap) ((cap) / 4u < (cap) - 8u ? (cap) / 4u : (cap) - 8u)

#define CTC_SCRUB_RATE_MASK 0x000001FFu
#define CTC_SCRUB_RATE_RESET 16u
#define CTC_SCRUB_RATE_MIN 1u
#define CTC_SCRUB_RATE_MAX 256u

#define CTC_STATS_CTRL_CLEAR (1u << 0)

/* XLATE_INVAL takes a context mask; its B response waits until every slice has dropped those
   translations and every read translated before the write has returned. A zero mask returns at once. */
#define CTC_XLATE_INVAL_MASK 0x000000FFu

/* XLATE_FAULT holds the first translation fault after ERR_STATUS.XLATE was last clear;
   clearing ERR_STATUS.XLATE clears VALID */
#define CTC_XLATE_FAULT_PAGE_SHIFT 0u
#define CTC_XLATE_FAULT_PAGE_MASK 0x00FFFFFFu
#define CTC_XLATE_FAULT_CTX_SHIFT 24u
#define CTC_XLATE_FAULT_CTX_MASK 0x07000000u
#define CTC_XLATE_FAULT_KIND_SHIFT 28u
#define CTC_XLATE_FAULT_KIND_MASK 0x30000000u
#define CTC_XLATE_FAULT_VALID (1u << 31)

#define CTC_XLATE_KIND_L1_INVALID 0u
#define CTC_XLATE_KIND_L2_INVALID 1u
#define CTC_XLATE_KIND_READ_ERROR 2u

/* per-context registers, context c at 0x0100 + 32 * c */
#define CTC_CTX_BASE 0x0100u
#define CTC_CTX_STRIDE 0x20u
#define CTC_CTX_REG(c, offset) (CTC_CTX_BASE + CTC_CTX_STRIDE * (unsigned)(c) + (offset))

#define CTC_CTX_WAY_MASK 0x00u
#define CTC_CTX_WEIGHT 0x04u
#define CTC_CTX_QUOTA 0x08u
#define CTC_CTX_FLOOR 0x0Cu
#define CTC_CTX_TB_RATE 0x10u
#define CTC_CTX_TB_DEPTH 0x14u
#define CTC_CTX_XLATE 0x18u
#define CTC_CTX_XLATE_HI 0x1Cu

#define CTC_WAY_MASK(c) CTC_CTX_REG(c, CTC_CTX_WAY_MASK)
#define CTC_WEIGHT(c) CTC_CTX_REG(c, CTC_CTX_WEIGHT)
#define CTC_QUOTA(c) CTC_CTX_REG(c, CTC_CTX_QUOTA)
#define CTC_FLOOR(c) CTC_CTX_REG(c, CTC_CTX_FLOOR)
#define CTC_TB_RATE(c) CTC_CTX_REG(c, CTC_CTX_TB_RATE)
#define CTC_TB_DEPTH(c) CTC_CTX_REG(c, CTC_CTX_TB_DEPTH)
#define CTC_XLATE(c) CTC_CTX_REG(c, CTC_CTX_XLATE)
#define CTC_XLATE_HI(c) CTC_CTX_REG(c, CTC_CTX_XLATE_HI)

#define CTC_WAY_MASK_MASK 0x0000FFFFu
#define CTC_WAY_MASK_RESET 0xFFFFu
#define CTC_WEIGHT_MASK 0x0000000Fu
#define CTC_WEIGHT_RESET 1u
#define CTC_WEIGHT_MIN 1u
#define CTC_WEIGHT_MAX 15u
#define CTC_QUOTA_MASK 0x0000007Fu
#define CTC_QUOTA_RESET 64u
#define CTC_QUOTA_MIN 1u
#define CTC_QUOTA_MAX 64u
#define CTC_FLOOR_MASK 0x0000007Fu
#define CTC_FLOOR_RESET 0u
/* the sum over contexts of max(FLOOR, 1) may not exceed this */
#define CTC_FLOOR_RESERVE_MAX 64u
#define CTC_TB_RATE_MASK 0x000001FFu
#define CTC_TB_RATE_RESET 256u
#define CTC_TB_RATE_MIN 1u
#define CTC_TB_RATE_MAX 256u
#define CTC_TB_DEPTH_MASK 0x0000FFFFu
#define CTC_TB_DEPTH_RESET 1024u
#define CTC_TB_DEPTH_MIN 8u

/* a write to XLATE or XLATE_HI, whatever its strobes, invalidates the context as XLATE_INVAL does */
#define CTC_XLATE_ENABLE (1u << 0)
#define CTC_XLATE_BASE_LO_MASK 0xFFFFF000u
#define CTC_XLATE_BASE_HI_MASK 0x000000FFu
#define CTC_XLATE_TABLE_ALIGN 4096u

/* statistics, eight 48-bit counters per context at 0x1000 + 64 * c */
#define CTC_STATS_BASE 0x1000u
#define CTC_STATS_STRIDE 0x40u

#define CTC_STAT_L1_HITS 0u
#define CTC_STAT_L1_MISSES 1u
#define CTC_STAT_L2_HITS 2u
#define CTC_STAT_L2_MISSES 3u
#define CTC_STAT_FILL_BYTES 4u
#define CTC_STAT_STALL_CYCLES 5u
#define CTC_STAT_XLATE_WALKS 6u
#define CTC_STAT_XLATE_FAULTS 7u
#define CTC_STAT_COUNT 8u

/* reading LO captures HI for the next read of HI of the same counter */
#define CTC_STAT_LO(c, i) (CTC_STATS_BASE + CTC_STATS_STRIDE * (unsigned)(c) + 8u * (unsigned)(i))
#define CTC_STAT_HI(c, i) (CTC_STAT_LO(c, i) + 4u)
#define CTC_STAT_HI_MASK 0x0000FFFFu
#define CTC_STAT_MAX 0x0000FFFFFFFFFFFFull

/* descriptor window, slot s at 0x8000 + 32 * s */
#define CTC_DESC_WINDOW 0x8000u
#define CTC_DESC_STRIDE 0x20u
#define CTC_DESC_REG(s, offset) (CTC_DESC_WINDOW + CTC_DESC_STRIDE * (unsigned)(s) + (offset))

/* words 0x00 to 0x18 are staged; writing VERSION commits the slot */
#define CTC_DESC_BASE_LO 0x00u
#define CTC_DESC_BASE_HI 0x04u
#define CTC_DESC_PITCH 0x08u
#define CTC_DESC_FORMAT 0x0Cu
#define CTC_DESC_META_LO 0x10u
#define CTC_DESC_META_HI 0x14u
#define CTC_DESC_CLEAR 0x18u
#define CTC_DESC_VERSION 0x1Cu

#define CTC_DESC_BASE_LO_MASK 0xFFFFF000u
#define CTC_DESC_BASE_HI_MASK 0x000000FFu
#define CTC_DESC_PITCH_MASK 0x0000FFFFu
#define CTC_DESC_PITCH_UNIT 512u
#define CTC_DESC_META_LO_MASK 0xFFFFF000u
#define CTC_DESC_META_HI_MASK 0x000000FFu
#define CTC_DESC_VERSION_MASK 0x000000FFu

#define CTC_FORMAT_ENABLE (1u << 0)
#define CTC_FORMAT_TEXEL_SHIFT 1u
#define CTC_FORMAT_TEXEL_MASK 0x00000006u
#define CTC_FORMAT_COMPRESSED (1u << 4)
#define CTC_FORMAT_CTX_SHIFT 8u
#define CTC_FORMAT_CTX_MASK 0x00000700u

/* texel size codes, log2 of bytes */
#define CTC_TEXEL_1B 0u
#define CTC_TEXEL_2B 1u
#define CTC_TEXEL_4B 2u
#define CTC_TEXEL_8B 3u

#define CTC_SURFACE_ALIGN 4096u

/* AXI4-Lite responses */
#define CTC_RESP_OKAY 0u
#define CTC_RESP_SLVERR 2u

#endif
