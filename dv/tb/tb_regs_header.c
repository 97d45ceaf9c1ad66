/* The register header as the testbench sees it. The testbench compares every
   offset and field mask here with its own register model. */

#include <string.h>

#include "../../sw/pd_regs.h"

#define NOT_FOUND 0xFFFFFFFFu

struct header_register {
  const char *name;
  unsigned offset;
  unsigned stride;
  unsigned count;
  unsigned fields;
};

static const struct header_register registers[] = {
  {"ID", PD_ID, 0u, 1u, 0u},
  {"FEATURE0", PD_FEATURE0, 0u, 1u,
   PD_FEATURE0_NUM_SUBCH_MASK | PD_FEATURE0_NUM_RANKS_MASK | PD_FEATURE0_NUM_BANK_GROUPS_MASK |
   PD_FEATURE0_FOUR_BANKS_MASK | PD_FEATURE0_TS_WIDTH_MASK | PD_FEATURE0_TRIG_STATES_MASK |
   PD_FEATURE0_TRIG_COMPARATORS_MASK | PD_FEATURE0_CODEC_MASK | PD_FEATURE0_CHECKER_MASK |
   PD_FEATURE0_STATS_MASK | PD_FEATURE0_AXI_DRAIN_MASK},
  {"FEATURE1", PD_FEATURE1, 0u, 1u,
   PD_FEATURE1_TOP_K_MASK | PD_FEATURE1_VICTIM_DEPTH_MASK | PD_FEATURE1_BUFFER_KIB_MASK |
   PD_FEATURE1_AXI_WIDTH_MASK | PD_FEATURE1_RECORD_LANES_MASK},
  {"CTRL", PD_CTRL, 0u, 1u,
   PD_CTRL_CAPTURE_MASK | PD_CTRL_CODEC_MASK | PD_CTRL_CHECKER_MASK | PD_CTRL_STATS_MASK |
   PD_CTRL_MODE_MASK | PD_CTRL_AXI_MODE_MASK},
  {"STATUS", PD_STATUS, 0u, 1u,
   PD_STATUS_CAPTURING_MASK | PD_STATUS_TRIGGERED_MASK | PD_STATUS_DONE_MASK |
   PD_STATUS_WRAPPED_MASK | PD_STATUS_FROZEN_MASK},
  {"IRQ_STATUS", PD_IRQ_STATUS, 0u, 1u,
   PD_IRQ_TRIGGER_MASK | PD_IRQ_DONE_MASK | PD_IRQ_GAP_MASK | PD_IRQ_VIOLATION_MASK |
   PD_IRQ_WINDOW_MASK | PD_IRQ_DRAIN_ERROR_MASK | PD_IRQ_RING_THRESHOLD_MASK},
  {"IRQ_ENABLE", PD_IRQ_ENABLE, 0u, 1u, PD_IRQ_ALL_MASK},
  {"SW_TRIGGER", PD_SW_TRIGGER, 0u, 1u, PD_SW_TRIGGER_FIRE_MASK},
  {"PRETRIG_DEPTH", PD_PRETRIG_DEPTH, 0u, 1u, PD_PRETRIG_DEPTH_RECORDS_MASK},
  {"WRITE_LINE", PD_WRITE_LINE, 0u, 1u, 0u},
  {"OLDEST_LINE", PD_OLDEST_LINE, 0u, 1u, 0u},
  {"TRIG_LINE", PD_TRIG_LINE, 0u, 1u, 0u},
  {"TRIG_COUNT", PD_TRIG_COUNT, 0u, 1u, 0u},
  {"READ_LINE", PD_READ_LINE, 0u, 1u, 0u},
  {"RECORDS", PD_RECORDS, 0u, 1u, 0u},
  {"BLOCK_SEQ", PD_BLOCK_SEQ, 0u, 1u, 0u},
  {"TIME_OFFSET_LO", PD_TIME_OFFSET_LO, 0u, 1u, 0u},
  {"TIME_OFFSET_HI", PD_TIME_OFFSET_HI, 0u, 1u, 0u},
  {"LINE_DATA", PD_LINE_DATA(0), PD_LINE_DATA(1) - PD_LINE_DATA(0), PD_LINE_DATA_COUNT, 0u},
  {"SKID_DROPS", PD_SKID_DROPS(0), PD_SKID_DROPS(1) - PD_SKID_DROPS(0), 8u, PD_COUNTER_MAX},
  {"TRACE_DROPS", PD_TRACE_DROPS(0), PD_TRACE_DROPS(1) - PD_TRACE_DROPS(0), 8u, PD_COUNTER_MAX},
  {"SIDE_DROPS", PD_SIDE_DROPS, 0u, 1u, PD_COUNTER_MAX},
  {"TIMING", PD_TIMING(0), PD_TIMING(1) - PD_TIMING(0), PD_TIMING_COUNT, PD_TIMING_VALUE_MASK},
  {"RULE_ENABLE_LO", PD_RULE_ENABLE_LO, 0u, 1u, PD_RULE_MASK_LO_MASK},
  {"RULE_ENABLE_HI", PD_RULE_ENABLE_HI, 0u, 1u, PD_RULE_MASK_HI_MASK},
  {"MARGIN_MASK_LO", PD_MARGIN_MASK_LO, 0u, 1u, PD_RULE_MASK_LO_MASK},
  {"MARGIN_MASK_HI", PD_MARGIN_MASK_HI, 0u, 1u, PD_RULE_MASK_HI_MASK},
  {"SKIPPED_CHECKS", PD_SKIPPED_CHECKS, 0u, 1u, PD_COUNTER_MAX},
  {"VIOL_COUNT", PD_VIOL_COUNT(0), PD_VIOL_COUNT(1) - PD_VIOL_COUNT(0), PD_RULE_COUNT,
   PD_COUNTER_MAX},
  {"MIN_MARGIN_VALUE", PD_MIN_MARGIN_VALUE(0), PD_MIN_MARGIN(1) - PD_MIN_MARGIN(0), PD_RULE_COUNT,
   0u},
  {"MIN_MARGIN_LOCATION", PD_MIN_MARGIN_LOCATION(0), PD_MIN_MARGIN(1) - PD_MIN_MARGIN(0),
   PD_RULE_COUNT,
   PD_MIN_MARGIN_SUBCH_MASK | PD_MIN_MARGIN_RANK_MASK | PD_MIN_MARGIN_BG_MASK |
   PD_MIN_MARGIN_BANK_MASK},
  {"MIN_MARGIN_TS_LO", PD_MIN_MARGIN_TS_LO(0), PD_MIN_MARGIN(1) - PD_MIN_MARGIN(0), PD_RULE_COUNT,
   0u},
  {"MIN_MARGIN_TS_HI", PD_MIN_MARGIN_TS_HI(0), PD_MIN_MARGIN(1) - PD_MIN_MARGIN(0), PD_RULE_COUNT,
   0u},
};

static const struct header_register *find(const char *name) {
  size_t i;
  for (i = 0; i < sizeof registers / sizeof registers[0]; i++) {
    if (strcmp(registers[i].name, name) == 0) {
      return &registers[i];
    }
  }
  return 0;
}

/* offset of element index of a register, or NOT_FOUND */
unsigned tb_regs_header_offset(const char *name, int index) {
  const struct header_register *entry = find(name);
  if (entry == 0 || index < 0 || (unsigned)index >= entry->count) {
    return NOT_FOUND;
  }
  return entry->offset + entry->stride * (unsigned)index;
}

/* the bits that the header's fields cover, zero where it names no field */
unsigned tb_regs_header_fields(const char *name) {
  const struct header_register *entry = find(name);
  return entry == 0 ? 0u : entry->fields;
}

/* named constants */
unsigned tb_regs_header_constant(const char *name) {
  if (strcmp(name, "ID_VALUE") == 0) return PD_ID_VALUE;
  if (strcmp(name, "MIN_MARGIN_NONE") == 0) return PD_MIN_MARGIN_NONE;
  if (strcmp(name, "RULE_COUNT") == 0) return PD_RULE_COUNT;
  if (strcmp(name, "TIMING_COUNT") == 0) return PD_TIMING_COUNT;
  if (strcmp(name, "RULE_CSL") == 0) return PD_RULE_CSL;
  if (strcmp(name, "TIMING_TCSL") == 0) return PD_TIMING_TCSL;
  return NOT_FOUND;
}
