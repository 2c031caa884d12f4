#ifndef LPW_REGS_H
#define LPW_REGS_H

/* Lithophone-PUPPI register map, byte addresses on the APB slave */

#define LPW_ID 0x000u
#define LPW_CONTROL 0x004u
#define LPW_STATUS 0x008u
#define LPW_APPLY_EVENT 0x00Cu
#define LPW_R0_SQ 0x010u
#define LPW_RMIN_SQ 0x014u
#define LPW_REGIONS 0x018u
#define LPW_ETA_BOUND01 0x01Cu
#define LPW_ETA_BOUND2 0x020u
#define LPW_WINDOW 0x024u
#define LPW_CHI_SCALE 0x028u
#define LPW_CDF_SELECT 0x02Cu
#define LPW_STAT_EVENT 0x030u

/* per region r, 0 to 3 */
#define LPW_REGION_STRIDE 0x20u
#define LPW_HIST(r) (0x040u + LPW_REGION_STRIDE * (r))
#define LPW_MIN_ENTRIES(r) (0x044u + LPW_REGION_STRIDE * (r))
#define LPW_FALLBACK(r) (0x048u + LPW_REGION_STRIDE * (r))
#define LPW_RMS_FLOOR(r) (0x04Cu + LPW_REGION_STRIDE * (r))
#define LPW_CUTS(r) (0x050u + LPW_REGION_STRIDE * (r))
#define LPW_STAT_TOTAL(r) (0x054u + LPW_REGION_STRIDE * (r))
#define LPW_STAT_MEDIAN(r) (0x058u + LPW_REGION_STRIDE * (r))

/* counters */
#define LPW_EVENTS_IN 0x100u
#define LPW_EVENTS_OUT 0x104u
#define LPW_EVENTS_DROPPED 0x108u
#define LPW_EVENTS_OVERLONG 0x10Cu
#define LPW_EVENTS_TRUNCATED 0x110u
#define LPW_BAD_TYPE 0x114u
#define LPW_SNAPSHOT_SEQ 0x118u
#define LPW_CH_IN 0x120u
#define LPW_CH_DISCARD 0x124u
#define LPW_CH_TRUNCATED 0x128u
#define LPW_CH_BAD_PHI 0x12Cu
#define LPW_CH_PILEUP 0x130u
#define LPW_CH_DROPPED 0x134u
#define LPW_CH_SENT 0x138u
#define LPW_NE_IN 0x140u
#define LPW_NE_DISCARD 0x144u
#define LPW_NE_TRUNCATED 0x148u
#define LPW_NE_BAD_PHI 0x14Cu
#define LPW_NE_CUT 0x150u
#define LPW_NE_DROPPED 0x154u
#define LPW_NE_SENT 0x158u

/* CDF tables, entry j of 256 */
#define LPW_CDF_ENTRIES 256u
#define LPW_CDF0(j) (0x400u + 4u * (j))
#define LPW_CDF1(j) (0x800u + 4u * (j))

/* values and fields */
#define LPW_ID_VALUE 0x4C500100u

#define LPW_CONTROL_APPLY (1u << 0)
#define LPW_CONTROL_CLEAR (1u << 1)
#define LPW_CONTROL_SNAPSHOT (1u << 2)

#define LPW_STATUS_APPLY_PENDING (1u << 0)
#define LPW_STATUS_ACTIVE_BANK (1u << 1)
#define LPW_STATUS_BANK_VALID(b) (1u << (2 + (b)))
#define LPW_STATUS_BANK_IN_FLIGHT(b) (1u << (4 + (b)))

#define LPW_EVENT_SEQ_MASK 0xFFFFu
#define LPW_EVENT_SEEN (1u << 16)

#define LPW_R0_SQ_MASK 0x1FFFFu
#define LPW_RMIN_SQ_MASK 0x1FFFFu
#define LPW_REGION_LAST_MASK 0x3u
#define LPW_ETA_BOUND_MASK 0xFFFu
#define LPW_ETA_BOUND1_SHIFT 16
#define LPW_WINDOW_MASK 0x7Fu
#define LPW_WINDOW_MAX 64u
#define LPW_CHI_SCALE_MASK 0xFFFFu
#define LPW_CDF_SELECT_MASK 0x1u

#define LPW_HIST_OFFSET_MASK 0xFFFFu
#define LPW_HIST_WIDTH_SHIFT_SHIFT 16
#define LPW_HIST_WIDTH_SHIFT_MASK 0x7u
#define LPW_MIN_ENTRIES_MASK 0x1FFFu
#define LPW_FALLBACK_MEDIAN_MASK 0xFFFFu
#define LPW_FALLBACK_RMS_SHIFT 16
#define LPW_RMS_FLOOR_MASK 0xFFFFu
#define LPW_CUTS_WEIGHT_MASK 0xFFFFu
#define LPW_CUTS_PT_SHIFT 16

#define LPW_STAT_TOTAL_MASK 0x1FFFu
#define LPW_STAT_TOTAL_FALLBACK (1u << 16)
#define LPW_STAT_TOTAL_FLOORED (1u << 17)

#define LPW_CDF_ONE 0x8000u

/* reset values */
#define LPW_R0_SQ_RESET 4727u
#define LPW_RMIN_SQ_RESET 5u
#define LPW_REGIONS_RESET 0u
#define LPW_ETA_BOUND01_RESET ((573u << 16) | 344u)
#define LPW_ETA_BOUND2_RESET 688u
#define LPW_WINDOW_RESET 16u
#define LPW_CHI_SCALE_RESET 4096u
#define LPW_CDF_SELECT_RESET 0u
#define LPW_HIST_RESET ((6u << 16) | 0xF800u)
#define LPW_MIN_ENTRIES_RESET 16u
#define LPW_FALLBACK_RESET ((512u << 16) | 2048u)
#define LPW_RMS_FLOOR_RESET 64u
#define LPW_CUTS_RESET 0u

#endif
