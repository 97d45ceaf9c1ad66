#ifndef PD_REGS_H
#define PD_REGS_H

/*
 * Perdido-DTC registers. Offsets are byte offsets from the block's APB base,
 * and every register is 32 bits wide. A field is read as
 * (value & PD_<REG>_<FIELD>_MASK) >> PD_<REG>_<FIELD>_SHIFT.
 */

/* identification */
#define PD_ID                              0x0000u
#define PD_ID_VALUE                        0x50440001u

#define PD_FEATURE0                        0x0004u
#define PD_FEATURE0_NUM_SUBCH_SHIFT        0u
#define PD_FEATURE0_NUM_SUBCH_MASK         0x0000000Fu
#define PD_FEATURE0_NUM_RANKS_SHIFT        4u
#define PD_FEATURE0_NUM_RANKS_MASK         0x000000F0u
#define PD_FEATURE0_NUM_BANK_GROUPS_SHIFT  8u
#define PD_FEATURE0_NUM_BANK_GROUPS_MASK   0x00000700u
#define PD_FEATURE0_FOUR_BANKS_SHIFT       11u
#define PD_FEATURE0_FOUR_BANKS_MASK        0x00000800u
#define PD_FEATURE0_TS_WIDTH_SHIFT         12u
#define PD_FEATURE0_TS_WIDTH_MASK          0x0007F000u
#define PD_FEATURE0_TRIG_STATES_SHIFT      19u
#define PD_FEATURE0_TRIG_STATES_MASK       0x00780000u
#define PD_FEATURE0_TRIG_COMPARATORS_SHIFT 23u
#define PD_FEATURE0_TRIG_COMPARATORS_MASK  0x0F800000u
#define PD_FEATURE0_CODEC_SHIFT            28u
#define PD_FEATURE0_CODEC_MASK             0x10000000u
#define PD_FEATURE0_CHECKER_SHIFT          29u
#define PD_FEATURE0_CHECKER_MASK           0x20000000u
#define PD_FEATURE0_STATS_SHIFT            30u
#define PD_FEATURE0_STATS_MASK             0x40000000u
#define PD_FEATURE0_AXI_DRAIN_SHIFT        31u
#define PD_FEATURE0_AXI_DRAIN_MASK         0x80000000u

#define PD_FEATURE1                        0x0008u
#define PD_FEATURE1_TOP_K_SHIFT            0u
#define PD_FEATURE1_TOP_K_MASK             0x0000007Fu
#define PD_FEATURE1_VICTIM_DEPTH_SHIFT     7u
#define PD_FEATURE1_VICTIM_DEPTH_MASK      0x00000780u
#define PD_FEATURE1_BUFFER_KIB_SHIFT       11u
#define PD_FEATURE1_BUFFER_KIB_MASK        0x003FF800u
#define PD_FEATURE1_AXI_WIDTH_SHIFT        22u
#define PD_FEATURE1_AXI_WIDTH_MASK         0x00C00000u
#define PD_FEATURE1_AXI_WIDTH_128          0u
#define PD_FEATURE1_AXI_WIDTH_256          1u
#define PD_FEATURE1_AXI_WIDTH_512          2u
#define PD_FEATURE1_RECORD_LANES_SHIFT     24u
#define PD_FEATURE1_RECORD_LANES_MASK      0x0F000000u

/* control and status */
#define PD_CTRL                            0x0010u
#define PD_CTRL_CAPTURE_SHIFT              0u
#define PD_CTRL_CAPTURE_MASK               0x00000001u
#define PD_CTRL_CODEC_SHIFT                1u
#define PD_CTRL_CODEC_MASK                 0x00000002u
#define PD_CTRL_CHECKER_SHIFT              2u
#define PD_CTRL_CHECKER_MASK               0x00000004u
#define PD_CTRL_STATS_SHIFT                3u
#define PD_CTRL_STATS_MASK                 0x00000008u
#define PD_CTRL_MODE_SHIFT                 4u
#define PD_CTRL_MODE_MASK                  0x00000010u
#define PD_CTRL_MODE_STOP                  0u
#define PD_CTRL_MODE_TRIGGER               1u
#define PD_CTRL_AXI_MODE_SHIFT             5u
#define PD_CTRL_AXI_MODE_MASK              0x00000020u
#define PD_CTRL_AXI_MODE_ON_CHIP           0u
#define PD_CTRL_AXI_MODE_SYSTEM_MEMORY     1u

#define PD_STATUS                          0x0014u
#define PD_STATUS_CAPTURING_SHIFT          0u
#define PD_STATUS_CAPTURING_MASK           0x00000001u
#define PD_STATUS_TRIGGERED_SHIFT          1u
#define PD_STATUS_TRIGGERED_MASK           0x00000002u
#define PD_STATUS_DONE_SHIFT               2u
#define PD_STATUS_DONE_MASK                0x00000004u
#define PD_STATUS_WRAPPED_SHIFT            3u
#define PD_STATUS_WRAPPED_MASK             0x00000008u
#define PD_STATUS_FROZEN_SHIFT             4u
#define PD_STATUS_FROZEN_MASK              0x00000010u

/* interrupts, the same bits in IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define PD_IRQ_STATUS                      0x0018u
#define PD_IRQ_ENABLE                      0x001Cu
#define PD_IRQ_TRIGGER_SHIFT               0u
#define PD_IRQ_TRIGGER_MASK                0x00000001u
#define PD_IRQ_DONE_SHIFT                  1u
#define PD_IRQ_DONE_MASK                   0x00000002u
#define PD_IRQ_GAP_SHIFT                   2u
#define PD_IRQ_GAP_MASK                    0x00000004u
#define PD_IRQ_VIOLATION_SHIFT             3u
#define PD_IRQ_VIOLATION_MASK              0x00000008u
#define PD_IRQ_WINDOW_SHIFT                4u
#define PD_IRQ_WINDOW_MASK                 0x00000010u
#define PD_IRQ_DRAIN_ERROR_SHIFT           5u
#define PD_IRQ_DRAIN_ERROR_MASK            0x00000020u
#define PD_IRQ_RING_THRESHOLD_SHIFT        6u
#define PD_IRQ_RING_THRESHOLD_MASK         0x00000040u
#define PD_IRQ_ALL_MASK                    0x0000007Fu

#define PD_SW_TRIGGER                      0x0020u
#define PD_SW_TRIGGER_FIRE_SHIFT           0u
#define PD_SW_TRIGGER_FIRE_MASK            0x00000001u

#define PD_PRETRIG_DEPTH                   0x0024u
#define PD_PRETRIG_DEPTH_RECORDS_SHIFT     0u
#define PD_PRETRIG_DEPTH_RECORDS_MASK      0x00FFFFFFu

/* trace buffer */
#define PD_WRITE_LINE                      0x0030u
#define PD_OLDEST_LINE                     0x0034u
#define PD_TRIG_LINE                       0x0038u
#define PD_TRIG_COUNT                      0x003Cu
#define PD_READ_LINE                       0x0040u
#define PD_RECORDS                         0x0044u
#define PD_BLOCK_SEQ                       0x0048u
#define PD_TIME_OFFSET_LO                  0x0050u
#define PD_TIME_OFFSET_HI                  0x0054u

#define PD_LINE_DATA_COUNT                 16u
#define PD_LINE_DATA(n)                    (0x0080u + 4u * (unsigned)(n))

/* loss counters, cleared by writing any value */
#define PD_SKID_DROPS(subch)               (0x0100u + 4u * (unsigned)(subch))
#define PD_TRACE_DROPS(subch)              (0x0120u + 4u * (unsigned)(subch))
#define PD_SIDE_DROPS                      0x0140u
#define PD_COUNTER_MAX                     0xFFFFFFFFu

/* timing checker settings */
#define PD_TIMING_COUNT                    38u
#define PD_TIMING(n)                       (0x0200u + 4u * (unsigned)(n))
#define PD_TIMING_VALUE_SHIFT              0u
#define PD_TIMING_VALUE_MASK               0x0000FFFFu

#define PD_TIMING_TRCD                     0u
#define PD_TIMING_TRP                      1u
#define PD_TIMING_TRAS                     2u
#define PD_TIMING_TRC                      3u
#define PD_TIMING_TRTP                     4u
#define PD_TIMING_TWRPRE                   5u
#define PD_TIMING_TCCD_L                   6u
#define PD_TIMING_TCCD_S                   7u
#define PD_TIMING_TCCD_L_WR                8u
#define PD_TIMING_TCCD_S_WR                9u
#define PD_TIMING_TRRD_L                   10u
#define PD_TIMING_TRRD_S                   11u
#define PD_TIMING_TFAW                     12u
#define PD_TIMING_TWTR_L                   13u
#define PD_TIMING_TWTR_S                   14u
#define PD_TIMING_TRTW                     15u
#define PD_TIMING_TRR_RANK                 16u
#define PD_TIMING_TWW_RANK                 17u
#define PD_TIMING_TRW_RANK                 18u
#define PD_TIMING_TWR_RANK                 19u
#define PD_TIMING_TPPD                     20u
#define PD_TIMING_TRFC                     21u
#define PD_TIMING_TRFCSB                   22u
#define PD_TIMING_TREFSBRD                 23u
#define PD_TIMING_TREFI                    24u
#define PD_TIMING_REF_POSTPONE             25u
#define PD_TIMING_REF_PULLIN               26u
#define PD_TIMING_TRFM                     27u
#define PD_TIMING_TRFMSB                   28u
#define PD_TIMING_RAAIMT                   29u
#define PD_TIMING_RAAMMT                   30u
#define PD_TIMING_RAA_REF_DEC              31u
#define PD_TIMING_TMRD                     32u
#define PD_TIMING_TMRR                     33u
#define PD_TIMING_TXP                      34u
#define PD_TIMING_TPD                      35u
#define PD_TIMING_TXS                      36u
#define PD_TIMING_TCSL                     37u

/* rules, one bit each in the rule masks (LO holds rules 31:0, HI rules 42:32) */
#define PD_RULE_ENABLE_LO                  0x0300u
#define PD_RULE_ENABLE_HI                  0x0304u
#define PD_MARGIN_MASK_LO                  0x0308u
#define PD_MARGIN_MASK_HI                  0x030Cu
#define PD_RULE_MASK_LO_MASK               0xFFFFFFFFu
#define PD_RULE_MASK_HI_MASK               0x000007FFu
#define PD_SKIPPED_CHECKS                  0x0310u

#define PD_RULE_COUNT                      43u
#define PD_RULE_ILL_SR                     0u
#define PD_RULE_ILL_PD                     1u
#define PD_RULE_ILL_EXIT                   2u
#define PD_RULE_ILL_ACT_OPEN               3u
#define PD_RULE_ILL_CAS_CLOSED             4u
#define PD_RULE_ILL_REF_OPEN               5u
#define PD_RULE_ILL_REFSB_SET              6u
#define PD_RULE_REF_POSTPONE               7u
#define PD_RULE_REF_PULLIN                 8u
#define PD_RULE_RAA_MMT                    9u
#define PD_RULE_RFC                        10u
#define PD_RULE_RFCSB                      11u
#define PD_RULE_REFSBRD                    12u
#define PD_RULE_RFM                        13u
#define PD_RULE_RFMSB                      14u
#define PD_RULE_RC                         15u
#define PD_RULE_RAS                        16u
#define PD_RULE_RP                         17u
#define PD_RULE_RP_AP                      18u
#define PD_RULE_RCD                        19u
#define PD_RULE_RTP                        20u
#define PD_RULE_WRPRE                      21u
#define PD_RULE_CCD_L                      22u
#define PD_RULE_CCD_L_WR                   23u
#define PD_RULE_RRD_L                      24u
#define PD_RULE_WTR_L                      25u
#define PD_RULE_CCD_S                      26u
#define PD_RULE_CCD_S_WR                   27u
#define PD_RULE_RRD_S                      28u
#define PD_RULE_WTR_S                      29u
#define PD_RULE_RTW                        30u
#define PD_RULE_FAW                        31u
#define PD_RULE_PPD                        32u
#define PD_RULE_RR_RANK                    33u
#define PD_RULE_WW_RANK                    34u
#define PD_RULE_RW_RANK                    35u
#define PD_RULE_WR_RANK                    36u
#define PD_RULE_MRD                        37u
#define PD_RULE_MRR                        38u
#define PD_RULE_XP                         39u
#define PD_RULE_PD                         40u
#define PD_RULE_XS                         41u
#define PD_RULE_CSL                        42u

/* violation counters, cleared by writing any value */
#define PD_VIOL_COUNT(rule)                (0x0400u + 4u * (unsigned)(rule))

/* smallest margin per rule, four words each; writing word 0 resets it */
#define PD_MIN_MARGIN(rule)                (0x0600u + 16u * (unsigned)(rule))
#define PD_MIN_MARGIN_VALUE(rule)          (PD_MIN_MARGIN(rule) + 0x0u)
#define PD_MIN_MARGIN_LOCATION(rule)       (PD_MIN_MARGIN(rule) + 0x4u)
#define PD_MIN_MARGIN_TS_LO(rule)          (PD_MIN_MARGIN(rule) + 0x8u)
#define PD_MIN_MARGIN_TS_HI(rule)          (PD_MIN_MARGIN(rule) + 0xCu)
#define PD_MIN_MARGIN_NONE                 0x7FFFFFFFu
#define PD_MIN_MARGIN_SUBCH_SHIFT          0u
#define PD_MIN_MARGIN_SUBCH_MASK           0x00000007u
#define PD_MIN_MARGIN_RANK_SHIFT           3u
#define PD_MIN_MARGIN_RANK_MASK            0x00000078u
#define PD_MIN_MARGIN_BG_SHIFT             7u
#define PD_MIN_MARGIN_BG_MASK              0x00000380u
#define PD_MIN_MARGIN_BANK_SHIFT           10u
#define PD_MIN_MARGIN_BANK_MASK            0x00000C00u

/* register windows of the units, 4 KiB each */
#define PD_TRIGGER_BASE                    0x1000u
#define PD_TRACE_PATH_BASE                 0x2000u
#define PD_STATS_BASE                      0x3000u
#define PD_DRAIN_BASE                      0x4000u


/* statistics window */
#define PD_STATS_CMD                       0x3000u
#define PD_STATS_CMD_FREEZE_SHIFT          0u
#define PD_STATS_CMD_FREEZE_MASK           0x00000001u
#define PD_STATS_CMD_CLEAR_SHIFT           1u
#define PD_STATS_CMD_CLEAR_MASK            0x00000002u

#define PD_STATS_STATUS                    0x3004u
#define PD_STATS_STATUS_MARGIN_FROZEN_SHIFT  0u
#define PD_STATS_STATUS_MARGIN_FROZEN_MASK   0x00000001u
#define PD_STATS_STATUS_MARGIN_READY_SHIFT   1u
#define PD_STATS_STATUS_MARGIN_READY_MASK    0x00000002u
#define PD_STATS_STATUS_MARGIN_INEXACT_SHIFT 2u
#define PD_STATS_STATUS_MARGIN_INEXACT_MASK  0x00000004u
#define PD_STATS_STATUS_HOTROW_READY_SHIFT   3u
#define PD_STATS_STATUS_HOTROW_READY_MASK    0x00000008u
#define PD_STATS_STATUS_HOTROW_INEXACT_SHIFT 4u
#define PD_STATS_STATUS_HOTROW_INEXACT_MASK  0x00000010u
#define PD_STATS_STATUS_DUMP_BUSY_SHIFT      5u
#define PD_STATS_STATUS_DUMP_BUSY_MASK       0x00000020u

#define PD_WINDOW                          0x3008u
#define PD_WINDOW_CLOCKS_SHIFT             0u
#define PD_WINDOW_CLOCKS_MASK              0x003FFFFFu
#define PD_WINDOW_MIN                      1024u
#define PD_WINDOW_RESET                    65536u
#define PD_WINDOW_COUNT                    0x300Cu

/* statistics counters, cleared by writing any value */
#define PD_DUMP_SKIPS                      0x3010u
#define PD_MARGIN_BUSY                     0x3014u
#define PD_MARGIN_MISSED                   0x3018u
#define PD_HOTROW_BUSY                     0x301Cu
#define PD_ACT_DROPS(subch)                (0x3040u + 4u * (unsigned)(subch))

/* top-k reports, two words per entry: value, then tag */
#define PD_MARGIN_FILL                     0x3020u
#define PD_HOTROW_FILL                     0x3024u
#define PD_TOPK_FILL_MASK                  0x0000007Fu
#define PD_MARGIN_TOPK_VALUE(n)            (0x3400u + 8u * (unsigned)(n))
#define PD_MARGIN_TOPK_TAG(n)              (0x3404u + 8u * (unsigned)(n))
#define PD_HOTROW_TOPK_COUNT(n)            (0x3600u + 8u * (unsigned)(n))
#define PD_HOTROW_TOPK_TAG(n)              (0x3604u + 8u * (unsigned)(n))
#define PD_MARGIN_TAG_RULE_SHIFT           12u
#define PD_MARGIN_TAG_RULE_MASK            0x0003F000u
#define PD_MARGIN_TAG_SUBCH_SHIFT          9u
#define PD_MARGIN_TAG_SUBCH_MASK           0x00000E00u
#define PD_MARGIN_TAG_RANK_SHIFT           5u
#define PD_MARGIN_TAG_RANK_MASK            0x000001E0u
#define PD_MARGIN_TAG_BG_SHIFT             2u
#define PD_MARGIN_TAG_BG_MASK              0x0000001Cu
#define PD_MARGIN_TAG_BANK_SHIFT           0u
#define PD_MARGIN_TAG_BANK_MASK            0x00000003u
#define PD_HOTROW_TAG_SUBCH_SHIFT          27u
#define PD_HOTROW_TAG_SUBCH_MASK           0x38000000u
#define PD_HOTROW_TAG_RANK_SHIFT           23u
#define PD_HOTROW_TAG_RANK_MASK            0x07800000u
#define PD_HOTROW_TAG_BG_SHIFT             20u
#define PD_HOTROW_TAG_BG_MASK              0x00700000u
#define PD_HOTROW_TAG_BANK_SHIFT           18u
#define PD_HOTROW_TAG_BANK_MASK            0x000C0000u
#define PD_HOTROW_TAG_ROW_SHIFT            0u
#define PD_HOTROW_TAG_ROW_MASK             0x0003FFFFu

/* trigger sequencer window */
#define PD_SEQ_CTRL                        (PD_TRIGGER_BASE + 0x000u)
#define PD_SEQ_CTRL_ARM_MASK               0x00000001u
#define PD_SEQ_STATUS                      (PD_TRIGGER_BASE + 0x004u)
#define PD_SEQ_STATUS_STATE_SHIFT          0u
#define PD_SEQ_STATUS_STATE_MASK           0x0000000Fu
#define PD_SEQ_STATUS_ARMED_MASK           0x00000010u
#define PD_SEQ_STATUS_IGNORED_MASK         0x00000020u
#define PD_SEQ_FIRES                       (PD_TRIGGER_BASE + 0x008u)
#define PD_SEQ_RECORDS_LOST                (PD_TRIGGER_BASE + 0x00Cu)
#define PD_SEQ_VIOL_SEL_LO(v)              (PD_TRIGGER_BASE + 0x010u + 8u * (unsigned)(v))
#define PD_SEQ_VIOL_SEL_HI(v)              (PD_TRIGGER_BASE + 0x014u + 8u * (unsigned)(v))
#define PD_SEQ_CROSS(x)                    (PD_TRIGGER_BASE + 0x030u + 4u * (unsigned)(x))
#define PD_SEQ_CROSS_CMP_A_SHIFT           0u
#define PD_SEQ_CROSS_CMP_A_MASK            0x0000001Fu
#define PD_SEQ_CROSS_CMP_B_SHIFT           8u
#define PD_SEQ_CROSS_CMP_B_MASK            0x00001F00u
#define PD_SEQ_COUNTER_CFG(k)              (PD_TRIGGER_BASE + 0x040u + 4u * (unsigned)(k))
#define PD_SEQ_COUNTER_CFG_CMP_SHIFT       0u
#define PD_SEQ_COUNTER_CFG_CMP_MASK        0x0000001Fu
#define PD_SEQ_COUNTER_CFG_CLOCKS_MASK     0x00000100u
#define PD_SEQ_COUNTER_THRESHOLD(k)        (PD_TRIGGER_BASE + 0x050u + 4u * (unsigned)(k))
#define PD_SEQ_COUNTER(k)                  (PD_TRIGGER_BASE + 0x060u + 4u * (unsigned)(k))
#define PD_SEQ_NUM_COUNTERS                4u

#define PD_SEQ_CMP(c)                      (PD_TRIGGER_BASE + 0x100u + 32u * (unsigned)(c))
#define PD_SEQ_CMP_MASK(c, w)              (PD_SEQ_CMP(c) + 4u * (unsigned)(w))
#define PD_SEQ_CMP_MATCH(c, w)             (PD_SEQ_CMP(c) + 0xCu + 4u * (unsigned)(w))
#define PD_SEQ_CMP_SUBCH(c)                (PD_SEQ_CMP(c) + 0x18u)
#define PD_SEQ_CMP_SUBCH_SUBCH_SHIFT       0u
#define PD_SEQ_CMP_SUBCH_SUBCH_MASK        0x00000007u
#define PD_SEQ_CMP_SUBCH_ANY_MASK          0x00000008u

#define PD_SEQ_STATE(s)                    (PD_TRIGGER_BASE + 0x800u + 64u * (unsigned)(s))
#define PD_SEQ_SELECT(s, b)                (PD_SEQ_STATE(s) + 0x00u + 16u * (unsigned)(b))
#define PD_SEQ_COND(s, b)                  (PD_SEQ_STATE(s) + 0x04u + 16u * (unsigned)(b))
#define PD_SEQ_COUNT(s, b)                 (PD_SEQ_STATE(s) + 0x08u + 16u * (unsigned)(b))
#define PD_SEQ_ACTION(s, b)                (PD_SEQ_STATE(s) + 0x0Cu + 16u * (unsigned)(b))
#define PD_SEQ_TIMEOUT(s)                  (PD_SEQ_STATE(s) + 0x20u)
#define PD_SEQ_TIMEOUT_ACTION(s)           (PD_SEQ_STATE(s) + 0x24u)
#define PD_SEQ_COND_CMP_MASK               0x00000001u
#define PD_SEQ_COND_VIOL_MASK              0x00000002u
#define PD_SEQ_COND_VIOL_SEL_SHIFT         2u
#define PD_SEQ_COND_VIOL_SEL_MASK          0x0000000Cu
#define PD_SEQ_COND_CROSS_MASK             0x00000010u
#define PD_SEQ_COND_CROSS_SEL_SHIFT        5u
#define PD_SEQ_COND_CROSS_SEL_MASK         0x00000060u
#define PD_SEQ_COND_COUNTER_MASK           0x00000080u
#define PD_SEQ_COND_COUNTER_SEL_SHIFT      8u
#define PD_SEQ_COND_COUNTER_SEL_MASK       0x00000300u
#define PD_SEQ_COND_EXTERNAL_MASK          0x00000400u
#define PD_SEQ_COUNT_MASK                  0x0000FFFFu
#define PD_SEQ_TIMEOUT_MASK                0x00FFFFFFu
#define PD_SEQ_ACTION_TARGET_SHIFT         0u
#define PD_SEQ_ACTION_TARGET_MASK          0x0000000Fu
#define PD_SEQ_ACTION_FIRE_MASK            0x00000010u
#define PD_SEQ_ACTION_RECORD_MASK          0x00000020u
#define PD_SEQ_ACTION_START_SHIFT          8u
#define PD_SEQ_ACTION_START_MASK           0x00000F00u
#define PD_SEQ_ACTION_STOP_SHIFT           12u
#define PD_SEQ_ACTION_STOP_MASK            0x0000F000u
#define PD_SEQ_ACTION_CLEAR_SHIFT          16u
#define PD_SEQ_ACTION_CLEAR_MASK           0x000F0000u

/* trigger record sources (byte 1) */
#define PD_TRIG_SOURCE_SOFTWARE            0u
#define PD_TRIG_SOURCE_SEQ_FIRE            1u
#define PD_TRIG_SOURCE_SEQ_RECORD          2u

/* store-qualify filters, four per subchannel, and the trace path counters */
#define PD_FILTERS_PER_SUBCH               4u
#define PD_FILTER(subch, filter)           (0x2000u + 0x80u * (unsigned)(subch) + 0x20u * (unsigned)(filter))
#define PD_FILTER_CTRL(subch, filter)      (PD_FILTER(subch, filter) + 0x00u)
#define PD_FILTER_MASK(subch, filter, n)   (PD_FILTER(subch, filter) + 0x04u + 4u * (unsigned)(n))
#define PD_FILTER_MATCH(subch, filter, n)  (PD_FILTER(subch, filter) + 0x10u + 4u * (unsigned)(n))
#define PD_FILTER_CTRL_ENABLE_SHIFT        0u
#define PD_FILTER_CTRL_ENABLE_MASK         0x00000001u
#define PD_FILTER_CTRL_EXCLUDE_SHIFT       1u
#define PD_FILTER_CTRL_EXCLUDE_MASK        0x00000002u

/* counters, cleared by writing any value */
#define PD_FILTERED(subch)                 (0x2400u + 4u * (unsigned)(subch))
#define PD_CODEC_CMDS(subch)               (0x2420u + 4u * (unsigned)(subch))
#define PD_CODEC_BYTES(subch)              (0x2440u + 4u * (unsigned)(subch))

/* AXI drain: ring in system memory and drain status */
#define PD_DRAIN_BASE                      0x4000u
#define PD_DRAIN_CTRL                      (PD_DRAIN_BASE + 0x00u)
#define PD_DRAIN_CTRL_FIFO_MASK            0x00000001u
#define PD_RING_BASE_LO                    (PD_DRAIN_BASE + 0x04u)
#define PD_RING_BASE_LO_MASK               0xFFFFF000u
#define PD_RING_BASE_HI                    (PD_DRAIN_BASE + 0x08u)
#define PD_RING_BASE_HI_MASK               0x0000FFFFu
#define PD_RING_SIZE                       (PD_DRAIN_BASE + 0x0Cu)
#define PD_RING_SIZE_MASK                  0x3FFFF000u
#define PD_WRITE_PTR                       (PD_DRAIN_BASE + 0x10u)
#define PD_READ_PTR                        (PD_DRAIN_BASE + 0x14u)
#define PD_RING_PTR_OFFSET_SHIFT           0u
#define PD_RING_PTR_OFFSET_MASK            0x3FFFFFFFu
#define PD_RING_PTR_LAP_MASK               0x80000000u
#define PD_READ_PTR_MASK                   0xBFFFFFC0u
#define PD_DRAIN_TIMEOUT                   (PD_DRAIN_BASE + 0x18u)
#define PD_DRAIN_TIMEOUT_MASK              0x00FFFFFFu
#define PD_DRAIN_THRESHOLD                 (PD_DRAIN_BASE + 0x1Cu)
#define PD_DRAIN_THRESHOLD_MASK            0x3FFFFFC0u
#define PD_DRAIN_STATUS                    (PD_DRAIN_BASE + 0x20u)
#define PD_DRAIN_STATUS_BUSY_MASK          0x00000001u
#define PD_DRAIN_STATUS_ERROR_MASK         0x00000002u
#define PD_DRAIN_STATUS_RESP_SHIFT         2u
#define PD_DRAIN_STATUS_RESP_MASK          0x0000000Cu
#define PD_DRAIN_STATUS_SIZE_ERROR_MASK    0x00000010u
#define PD_DRAIN_STATUS_CLAMPED_MASK       0x00000020u
#define PD_DRAIN_STATUS_WAITING_MASK       0x00000040u
#define PD_DRAIN_STATUS_WRAPPED_MASK       0x00000080u
#define PD_DRAIN_STATUS_HELD_MASK          0x00000100u
#define PD_DRAIN_OUTSTANDING               (PD_DRAIN_BASE + 0x24u)
#define PD_DRAIN_OUTSTANDING_MASK          0x0000003Fu
#define PD_DRAIN_ERROR_PTR                 (PD_DRAIN_BASE + 0x28u)
#define PD_DRAIN_LINES_SENT                (PD_DRAIN_BASE + 0x2Cu)
/* counter, cleared by writing any value */
#define PD_DRAIN_HOLD_CLOCKS               (PD_DRAIN_BASE + 0x30u)

#endif
