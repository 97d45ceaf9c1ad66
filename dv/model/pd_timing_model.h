#ifndef PD_TIMING_MODEL_H
#define PD_TIMING_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* command codes, as in pd_pkg::pd_cmd_e */
enum {
  PDTM_CMD_NONE = 0,
  PDTM_CMD_ACT = 1,
  PDTM_CMD_RD = 2,
  PDTM_CMD_WR = 3,
  PDTM_CMD_PREAB = 4,
  PDTM_CMD_PRESB = 5,
  PDTM_CMD_PREPB = 6,
  PDTM_CMD_REFAB = 7,
  PDTM_CMD_REFSB = 8,
  PDTM_CMD_RFMAB = 9,
  PDTM_CMD_RFMSB = 10,
  PDTM_CMD_MRW = 11,
  PDTM_CMD_MRR = 12,
  PDTM_CMD_SRE = 13,
  PDTM_CMD_SRX = 14,
  PDTM_CMD_PDE = 15,
  PDTM_CMD_PDX = 16
};

/* timing registers, as in pd_pkg::pd_tparam_e */
enum {
  PDTM_T_RCD = 0,
  PDTM_T_RP = 1,
  PDTM_T_RAS = 2,
  PDTM_T_RC = 3,
  PDTM_T_RTP = 4,
  PDTM_T_WRPRE = 5,
  PDTM_T_CCD_L = 6,
  PDTM_T_CCD_S = 7,
  PDTM_T_CCD_L_WR = 8,
  PDTM_T_CCD_S_WR = 9,
  PDTM_T_RRD_L = 10,
  PDTM_T_RRD_S = 11,
  PDTM_T_FAW = 12,
  PDTM_T_WTR_L = 13,
  PDTM_T_WTR_S = 14,
  PDTM_T_RTW = 15,
  PDTM_T_RR_RANK = 16,
  PDTM_T_WW_RANK = 17,
  PDTM_T_RW_RANK = 18,
  PDTM_T_WR_RANK = 19,
  PDTM_T_PPD = 20,
  PDTM_T_RFC = 21,
  PDTM_T_RFCSB = 22,
  PDTM_T_REFSBRD = 23,
  PDTM_T_REFI = 24,
  PDTM_T_REF_POSTPONE = 25,
  PDTM_T_REF_PULLIN = 26,
  PDTM_T_RFM = 27,
  PDTM_T_RFMSB = 28,
  PDTM_T_RAAIMT = 29,
  PDTM_T_RAAMMT = 30,
  PDTM_T_RAA_REF_DEC = 31,
  PDTM_T_MRD = 32,
  PDTM_T_MRR = 33,
  PDTM_T_XP = 34,
  PDTM_T_PD = 35,
  PDTM_T_XS = 36,
  PDTM_T_CSL = 37,
  PDTM_NUM_REGS = 38
};

/* rules in priority order, as in pd_pkg::pd_rule_e */
enum {
  PDTM_R_ILL_SR = 0,
  PDTM_R_ILL_PD = 1,
  PDTM_R_ILL_EXIT = 2,
  PDTM_R_ILL_ACT_OPEN = 3,
  PDTM_R_ILL_CAS_CLOSED = 4,
  PDTM_R_ILL_REF_OPEN = 5,
  PDTM_R_ILL_REFSB_SET = 6,
  PDTM_R_REF_POSTPONE = 7,
  PDTM_R_REF_PULLIN = 8,
  PDTM_R_RAA_MMT = 9,
  PDTM_R_RFC = 10,
  PDTM_R_RFCSB = 11,
  PDTM_R_REFSBRD = 12,
  PDTM_R_RFM = 13,
  PDTM_R_RFMSB = 14,
  PDTM_R_RC = 15,
  PDTM_R_RAS = 16,
  PDTM_R_RP = 17,
  PDTM_R_RP_AP = 18,
  PDTM_R_RCD = 19,
  PDTM_R_RTP = 20,
  PDTM_R_WRPRE = 21,
  PDTM_R_CCD_L = 22,
  PDTM_R_CCD_L_WR = 23,
  PDTM_R_RRD_L = 24,
  PDTM_R_WTR_L = 25,
  PDTM_R_CCD_S = 26,
  PDTM_R_CCD_S_WR = 27,
  PDTM_R_RRD_S = 28,
  PDTM_R_WTR_S = 29,
  PDTM_R_RTW = 30,
  PDTM_R_FAW = 31,
  PDTM_R_PPD = 32,
  PDTM_R_RR_RANK = 33,
  PDTM_R_WW_RANK = 34,
  PDTM_R_RW_RANK = 35,
  PDTM_R_WR_RANK = 36,
  PDTM_R_MRD = 37,
  PDTM_R_MRR = 38,
  PDTM_R_XP = 39,
  PDTM_R_PD = 40,
  PDTM_R_XS = 41,
  PDTM_R_CSL = 42,
  PDTM_NUM_RULES = 43
};

#define PDTM_MAX_SUBCH 8
#define PDTM_MAX_RANKS 16
#define PDTM_MAX_GROUPS 8
#define PDTM_MAX_BANKS 4
#define PDTM_NUM_LANES 5
#define PDTM_SPACING_MAX 0xFFFFFFLL
#define PDTM_HORIZON 0xFFFFFFLL
#define PDTM_MARGIN_MAX 0xFFFFFFLL
#define PDTM_MARGIN_MIN (-0x1000000LL)

/* instances */
int pdtm_new(int num_subch, int num_ranks, int num_groups, int num_banks, int ts_width);
void pdtm_free(int handle);

/* configuration */
void pdtm_reset(int handle);
void pdtm_set_timing(int handle, int reg, int value);
void pdtm_set_rule_enable(int handle, long long mask);
void pdtm_set_margin_mask(int handle, long long mask);
void pdtm_set_enable(int handle, int enable);

/* one clock of stimulus: begin, loads, drops, lanes in time order, released, end */
void pdtm_clock_begin(int handle);
void pdtm_load(int handle, long long load_itime, long long load_ts);
/* a drop of several ranks is given one call per rank, each with that rank's own times */
void pdtm_drop(int handle, int subch, int ranks, long long first_itime, long long last_itime);
int pdtm_command(int handle, int subch, int lane, int cmd, int ap, int rank, int group, int bank,
                 int addr, long long itime, long long ts, int *row_known, int *row);
void pdtm_released(int handle, int subch, long long released);
void pdtm_clock_end(int handle);

/* events of the clock */
int pdtm_event_count(int handle);
void pdtm_event(int handle, int index, int *subch, int *lane, int *rule, long long *others,
                int *rank, int *group, int *bank, int *first_cmd, int *second_cmd,
                long long *first_itime, long long *second_itime, long long *first_ts,
                long long *second_ts, int *straddle, int *measured, int *programmed);

/* counts of the clock and since reset */
int pdtm_viol_inc(int handle, int rule);
int pdtm_skipped_inc(int handle);
long long pdtm_viol_total(int handle, int rule);
long long pdtm_skipped_total(int handle);
long long pdtm_checked_total(int handle, int rule);
long long pdtm_error_count(int handle);

/* margins */
int pdtm_min_margin(int handle, int rule, int *margin, int *subch, int *rank, int *group,
                    int *bank, long long *ts);
void pdtm_min_clear(int handle, int rule);
int pdtm_margin_sample(int handle, int *margin, int *rule, int *subch, int *rank, int *group,
                       int *bank, long long *ts, int *ties);
int pdtm_margin_sample_tie(int handle, int index, long long *ts);
int pdtm_last_check(int handle, int rule, int *margin);
long long pdtm_last_skips(int handle);

/* state read-back for self-checks */
int pdtm_debt(int handle, int subch, int rank, long long *debt);
int pdtm_debt_bounds(int handle, int subch, int rank, long long *low, int *skip, long long *high,
                     int *held);
int pdtm_raa(int handle, int subch, int rank, int group, int bank);

#ifdef __cplusplus
}
#endif

#endif
