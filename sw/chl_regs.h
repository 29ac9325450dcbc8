/* Chilwa-SPS register map */

#ifndef CHL_REGS_H
#define CHL_REGS_H

/* Register offsets from the block base, 32-bit words */
#define CHL_ID                 0x000u
#define CHL_CONFIG             0x004u
#define CHL_CTRL               0x008u
#define CHL_STATUS             0x00Cu
#define CHL_IRQ_STATUS         0x010u
#define CHL_IRQ_ENABLE         0x014u
#define CHL_FAULTS             0x018u
#define CHL_BEAM_ID            0x01Cu
#define CHL_RESYNC_LIMIT       0x020u
#define CHL_STALE_LIMIT        0x024u
#define CHL_SPECTRUM_PERIOD    0x028u
#define CHL_NORM_CTRL          0x02Cu
#define CHL_SEED_VAR           0x030u
#define CHL_RFI_CTRL           0x034u
#define CHL_TM_BASE_LO         0x038u
#define CHL_TM_BASE_HI         0x03Cu
#define CHL_TM_TILES           0x040u
#define CHL_S1_BASE_LO         0x044u
#define CHL_S1_BASE_HI         0x048u
#define CHL_S1_BLOCKS          0x04Cu
#define CHL_CAND_BASE_LO       0x050u
#define CHL_CAND_BASE_HI       0x054u
#define CHL_CAND_RECORDS       0x058u
#define CHL_CAND_READ_INDEX    0x05Cu
#define CHL_CAND_WRITE_INDEX   0x060u
#define CHL_CAND_SEQUENCE      0x064u
#define CHL_STARVE_LIMIT       0x068u
#define CHL_MEM_TIMEOUT        0x06Cu
#define CHL_BXS_CTRL           0x070u
#define CHL_BXS_CTRL2          0x074u
#define CHL_CLU_CTRL           0x078u
#define CHL_IRQ_COAL           0x07Cu
#define CHL_TBL_SEL            0x080u
#define CHL_TBL_ADDR           0x084u
#define CHL_TBL_DATA           0x088u
#define CHL_TIER_CTRL          0x08Cu
#define CHL_COUNT(k)           (0x100u + 4u * (unsigned)(k))

/* Ring registers of tier k (1 to 3), at 0x090 + 0x18 (k - 1) */
#define CHL_NUM_TIERS          3u
#define CHL_TIER_REGS(k)       (0x090u + 0x18u * ((unsigned)(k) - 1u))
#define CHL_TIER_TM_BASE_LO(k) (CHL_TIER_REGS(k) + 0x00u)
#define CHL_TIER_TM_BASE_HI(k) (CHL_TIER_REGS(k) + 0x04u)
#define CHL_TIER_TM_TILES(k)   (CHL_TIER_REGS(k) + 0x08u)
#define CHL_TIER_S1_BASE_LO(k) (CHL_TIER_REGS(k) + 0x0Cu)
#define CHL_TIER_S1_BASE_HI(k) (CHL_TIER_REGS(k) + 0x10u)
#define CHL_TIER_S1_BLOCKS(k)  (CHL_TIER_REGS(k) + 0x14u)

/* Reset values */
#define CHL_ID_VALUE                 0x43484C31u
#define CHL_STATUS_RESET             0x00000001u
#define CHL_RESYNC_LIMIT_RESET       1024u
#define CHL_STALE_LIMIT_RESET        64u
#define CHL_NORM_CTRL_RESET          0x00FF4006u
#define CHL_SEED_VAR_RESET           25600u
#define CHL_TM_TILES_RESET           64u
#define CHL_S1_BLOCKS_RESET          36u
#define CHL_CAND_RECORDS_RESET       16u
#define CHL_STARVE_LIMIT_RESET       64u
#define CHL_MEM_TIMEOUT_RESET        65535u
#define CHL_BXS_CTRL_RESET           0x00300080u
#define CHL_BXS_CTRL2_RESET          0x0000801Au
#define CHL_CLU_CTRL_RESET           0x00101008u
#define CHL_IRQ_COAL_RESET           0x00000001u
#define CHL_TIER1_TM_TILES_RESET     40u
#define CHL_TIER2_TM_TILES_RESET     28u
#define CHL_TIER3_TM_TILES_RESET     22u
#define CHL_TIER_S1_BLOCKS_RESET     36u

/* CONFIG */
#define CHL_CONFIG_NUM_CHANNELS_SHIFT    0
#define CHL_CONFIG_NUM_CHANNELS_MASK     0x0000FFFFu
#define CHL_CONFIG_NUM_COARSE_SHIFT      16
#define CHL_CONFIG_NUM_COARSE_MASK       0x00FF0000u
#define CHL_CONFIG_TIERS                 (1u << 24)

/* CTRL */
#define CHL_CTRL_ENABLE                  (1u << 0)
#define CHL_CTRL_SWAP                    (1u << 1)
#define CHL_CTRL_CLEAR_COUNTERS          (1u << 2)

/* STATUS */
#define CHL_STATUS_IDLE                  (1u << 0)
#define CHL_STATUS_SWAP_BUSY             (1u << 1)
#define CHL_STATUS_ACTIVE_BANK           (1u << 2)
#define CHL_STATUS_RUNNING               (1u << 3)

/* IRQ_STATUS and IRQ_ENABLE */
#define CHL_IRQ_CAND                     (1u << 0)
#define CHL_IRQ_FAULT                    (1u << 1)
#define CHL_IRQ_SWAP_DONE                (1u << 2)
#define CHL_IRQ_VETO                     (1u << 3)

/* FAULTS */
#define CHL_FAULT_RRESP                  (1u << 0)
#define CHL_FAULT_BRESP                  (1u << 1)
#define CHL_FAULT_TIMEOUT                (1u << 2)
#define CHL_FAULT_STRAY                  (1u << 3)
#define CHL_FAULT_TABLE                  (1u << 4)
#define CHL_FAULT_QUARANTINE             (1u << 5)

/* Single-field registers */
#define CHL_BEAM_ID_MASK                 0x0000FFFFu
#define CHL_RESYNC_LIMIT_MASK            0x0000FFFFu
#define CHL_STALE_LIMIT_MASK             0x0000FFFFu
#define CHL_SPECTRUM_PERIOD_MASK         0x00FFFFFFu
#define CHL_SEED_VAR_MASK                0x00FFFFFFu
#define CHL_TM_TILES_MASK                0x0000FFFFu
#define CHL_S1_BLOCKS_MASK               0x0000FFFFu
#define CHL_CAND_RECORDS_MASK            0x0000FFFFu
#define CHL_CAND_READ_INDEX_MASK         0x0000FFFFu
#define CHL_CAND_WRITE_INDEX_MASK        0x0000FFFFu
#define CHL_STARVE_LIMIT_MASK            0x0000FFFFu
#define CHL_MEM_TIMEOUT_MASK             0x00FFFFFFu
#define CHL_TBL_SEL_MASK                 0x00000037u
#define CHL_TBL_ADDR_MASK                0x000003FFu
#define CHL_TBL_DATA_MASK                0x0000FFFFu

/* NORM_CTRL */
#define CHL_NORM_ALPHA_SHIFT_SHIFT       0
#define CHL_NORM_ALPHA_SHIFT_MASK        0x0000000Fu
#define CHL_NORM_CLIP_SQ_SHIFT           8
#define CHL_NORM_CLIP_SQ_MASK            0x0000FF00u
#define CHL_NORM_SAT_LEVEL_SHIFT         16
#define CHL_NORM_SAT_LEVEL_MASK          0x00FF0000u

/* RFI_CTRL */
#define CHL_RFI_KURT_LOW_SHIFT           0
#define CHL_RFI_KURT_LOW_MASK            0x000000FFu
#define CHL_RFI_KURT_HIGH_SHIFT          8
#define CHL_RFI_KURT_HIGH_MASK           0x0000FF00u
#define CHL_RFI_ZERO_DM_SQ_SHIFT         16
#define CHL_RFI_ZERO_DM_SQ_MASK          0x00FF0000u

/* Ring bases: LO holds address bits 31:12, HI holds bits 39:32 */
#define CHL_BASE_LO_MASK                 0xFFFFF000u
#define CHL_BASE_HI_MASK                 0x000000FFu
#define CHL_BASE_ALIGN                   4096u

/* BXS_CTRL */
#define CHL_BXS_MIN_COUNT_SHIFT          0
#define CHL_BXS_MIN_COUNT_MASK           0x000001FFu
#define CHL_BXS_CLIP_SHIFT               16
#define CHL_BXS_CLIP_MASK                0x00FF0000u

/* BXS_CTRL2 */
#define CHL_BXS_OUT_FRAC_SHIFT           0
#define CHL_BXS_OUT_FRAC_MASK            0x000000FFu
#define CHL_BXS_MASK_FRAC_SHIFT          8
#define CHL_BXS_MASK_FRAC_MASK           0x0000FF00u

/* CLU_CTRL */
#define CHL_CLU_DELTA_DM_SHIFT           0
#define CHL_CLU_DELTA_DM_MASK            0x000000FFu
#define CHL_CLU_DELTA_T_SHIFT            8
#define CHL_CLU_DELTA_T_MASK             0x0000FF00u
#define CHL_CLU_STORM_LIMIT_SHIFT        16
#define CHL_CLU_STORM_LIMIT_MASK         0xFFFF0000u

/* IRQ_COAL */
#define CHL_IRQ_COUNT_SHIFT              0
#define CHL_IRQ_COUNT_MASK               0x000000FFu
#define CHL_IRQ_TIME_SHIFT               8
#define CHL_IRQ_TIME_MASK                0xFFFFFF00u

/* Table identifiers for TBL_SEL */
#define CHL_TBL_CHMASK                   0u
#define CHL_TBL_K1                       1u
#define CHL_TBL_K2                       2u
#define CHL_TBL_DMC                      3u
#define CHL_TBL_DMF                      4u
#define CHL_TBL_THRESH                   5u
#define CHL_TBL_THRESH_ENTRIES           7u

/* TBL_SEL: the table in bits 2:0 and the tier in bits 5:4 (0 for the base tables) */
#define CHL_TBL_SEL_TABLE_MASK           0x00000007u
#define CHL_TBL_SEL_TIER_SHIFT           4
#define CHL_TBL_SEL_TIER_MASK            0x00000030u
#define CHL_TBL_SELECT(table, tier)      ((unsigned)(table) | ((unsigned)(tier) << 4))

/* Tier tables: DMC, DMF and thresholds only, by the base NUM_COARSE */
#define CHL_TIER_DMC_ENTRIES(num_coarse) ((unsigned)(num_coarse) / 2u)
#define CHL_TIER_DMF_ENTRIES(num_coarse) (8u * (unsigned)(num_coarse))

/* TIER_CTRL */
#define CHL_TIER_CTRL_ENABLE_SHIFT       0
#define CHL_TIER_CTRL_ENABLE_MASK        0x00000007u
#define CHL_TIER_CTRL_ENABLE(k)          (1u << ((unsigned)(k) - 1u))
#define CHL_TIER_CTRL_ACTIVE_SHIFT       8
#define CHL_TIER_CTRL_ACTIVE_MASK        0x00000700u

/* Event counter indices for CHL_COUNT(k) */
#define CHL_CNT_CRC_ERROR                0
#define CHL_CNT_BEAM_ERROR               1
#define CHL_CNT_RANGE_ERROR              2
#define CHL_CNT_LENGTH_ERROR             3
#define CHL_CNT_DUPLICATE                4
#define CHL_CNT_STALE                    5
#define CHL_CNT_OVERFLOW                 6
#define CHL_CNT_INCOMPLETE               7
#define CHL_CNT_MISSING                  8
#define CHL_CNT_RESYNC                   9
#define CHL_CNT_PACKETS                  10
#define CHL_CNT_SATURATED                11
#define CHL_CNT_CLIPPED                  12
#define CHL_CNT_RESEED                   13
#define CHL_CNT_KURTOSIS                 14
#define CHL_CNT_ZERO_DM                  15
#define CHL_CNT_RRESP_ERROR              16
#define CHL_CNT_BRESP_ERROR              17
#define CHL_CNT_TIMEOUT                  18
#define CHL_CNT_STRAY                    19
#define CHL_CNT_HITS                     20
#define CHL_CNT_ABSORBED                 21
#define CHL_CNT_VETO                     22
#define CHL_CNT_CANDIDATES               23
#define CHL_CNT_RING_FULL                24
#define CHL_CNT_TRIGGER_DROP             25
#define CHL_CNT_BLOCKS                   26
#define CHL_CNT_TABLE_CLAMP              27
#define CHL_CNT_SPAN                     28

/* Own counters of tier k (1 to 3): CHL_COUNT(CHL_CNT_TIER(k, n)) at 0x174 + 0x18 (k - 1) + 4 n */
#define CHL_TIER_CNT_HITS                0
#define CHL_TIER_CNT_ABSORBED            1
#define CHL_TIER_CNT_VETO                2
#define CHL_TIER_CNT_CANDIDATES          3
#define CHL_TIER_CNT_BLOCKS              4
#define CHL_TIER_CNT_TABLE_CLAMP         5
#define CHL_TIER_COUNTERS                6
#define CHL_CNT_TIER(k, n)               (29 + 6 * ((int)(k) - 1) + (int)(n))
#define CHL_CNT_TIER1_HITS               29
#define CHL_CNT_TIER1_ABSORBED           30
#define CHL_CNT_TIER1_VETO               31
#define CHL_CNT_TIER1_CANDIDATES         32
#define CHL_CNT_TIER1_BLOCKS             33
#define CHL_CNT_TIER1_TABLE_CLAMP        34
#define CHL_CNT_TIER2_HITS               35
#define CHL_CNT_TIER2_ABSORBED           36
#define CHL_CNT_TIER2_VETO               37
#define CHL_CNT_TIER2_CANDIDATES         38
#define CHL_CNT_TIER2_BLOCKS             39
#define CHL_CNT_TIER2_TABLE_CLAMP        40
#define CHL_CNT_TIER3_HITS               41
#define CHL_CNT_TIER3_ABSORBED           42
#define CHL_CNT_TIER3_VETO               43
#define CHL_CNT_TIER3_CANDIDATES         44
#define CHL_CNT_TIER3_BLOCKS             45
#define CHL_CNT_TIER3_TABLE_CLAMP        46
#define CHL_NUM_COUNTERS                 47

/* Candidate record in the host ring, little-endian byte offsets */
#define CHL_RECORD_BYTES                 32u
#define CHL_REC_PEAK_INDEX               0u
#define CHL_REC_DM                       8u
#define CHL_REC_WIDTH                    10u
#define CHL_REC_FLAGS                    11u
#define CHL_REC_SNR                      12u
#define CHL_REC_HITS                     14u
#define CHL_REC_DM_LOW                   16u
#define CHL_REC_DM_HIGH                  18u
#define CHL_REC_TIME_LOW                 20u
#define CHL_REC_TIME_HIGH                22u
#define CHL_REC_SEQUENCE                 24u

/* Record flags */
#define CHL_FLAG_VETO                    (1u << 0)
#define CHL_FLAG_CARRIED                 (1u << 1)
#define CHL_FLAG_FAULT                   (1u << 2)
#define CHL_FLAG_STORM                   (1u << 3)
#define CHL_FLAG_OVERFLOW                (1u << 4)
#define CHL_FLAG_TIER_SHIFT              5
#define CHL_FLAG_TIER_MASK               0x60u

#endif /* CHL_REGS_H */
