// Host-scheduler model: legal DDR5 traffic at the programmed minimum spacings.
//
//   pd_host_sched_pkg::team_timing()    team test values of the timing registers
//   new(cfg, timing, seed)               geometry from cfg, registers, seed of the private generator
//   next_clock(slots)                    the eight slots of every subchannel for the next clock
//   inject(rule, subch)                  break the rule once (by one CK for a timing rule)
//   exact(rule, subch)                   meet the rule once exactly at its limit
//   directed_busy()                      an inject or exact is still running
//   directed_ok, directed_message        outcome of the last inject or exact
//   final_time, final_rank, final_cmd    its checked command (CK time since new)
//   final_first_time, final_measured,
//   final_programmed                     the reference and spacing it produced
//   random_traffic                       0 leaves only refresh and RFM upkeep
//   burst_precharge                      PREpb to rank 0 on every CK where one is legal
//   slack_percent, slack_max             share of commands issued late, and by how much
//   refresh_low, refresh_high            band of debt at which a refresh is issued
//   power_permille, mode_permille        rate of power-down, self-refresh and mode register commands
//   issued[cmd], errors                  commands issued per kind, broken rules not asked for
package pd_host_sched_pkg;

  import pd_pkg::*;

  // team test values
  function automatic pd_timing_t team_timing();
    pd_timing_t timing;
    timing                 = '0;
    timing[T_RCD]          = 16'd62;
    timing[T_RP]           = 16'd62;
    timing[T_RAS]          = 16'd141;
    timing[T_RC]           = 16'd203;
    timing[T_RTP]          = 16'd33;
    timing[T_WRPRE]        = 16'd200;
    timing[T_CCD_L]        = 16'd22;
    timing[T_CCD_S]        = 16'd8;
    timing[T_CCD_L_WR]     = 16'd88;
    timing[T_CCD_S_WR]     = 16'd8;
    timing[T_RRD_L]        = 16'd22;
    timing[T_RRD_S]        = 16'd8;
    timing[T_FAW]          = 16'd44;
    timing[T_WTR_L]        = 16'd112;
    timing[T_WTR_S]        = 16'd79;
    timing[T_RTW]          = 16'd14;
    timing[T_RR_RANK]      = 16'd10;
    timing[T_WW_RANK]      = 16'd10;
    timing[T_RW_RANK]      = 16'd16;
    timing[T_WR_RANK]      = 16'd72;
    timing[T_PPD]          = 16'd2;
    timing[T_RFC]          = 16'd1298;
    timing[T_RFCSB]        = 16'd572;
    timing[T_REFSBRD]      = 16'd132;
    timing[T_REFI]         = 16'd17160;
    timing[T_REF_POSTPONE] = 16'd4;
    timing[T_REF_PULLIN]   = 16'd4;
    timing[T_RFM]          = 16'd880;
    timing[T_RFMSB]        = 16'd440;
    timing[T_RAAIMT]       = 16'd32;
    timing[T_RAAMMT]       = 16'd96;
    timing[T_RAA_REF_DEC]  = 16'd32;
    timing[T_MRD]          = 16'd62;
    timing[T_MRR]          = 16'd16;
    timing[T_XP]           = 16'd33;
    timing[T_PD]           = 16'd33;
    timing[T_XS]           = 16'd1342;
    timing[T_CSL]          = 16'd44;
    return timing;
  endfunction

  typedef enum int {
    PowerActive,
    PowerDown,
    PowerSelfRefresh
  } power_e;

  typedef enum int {
    StepActive,
    StepPrechargeAll,
    StepCloseAll,
    StepRefresh,
    StepClearSet,
    StepWait,
    StepCommand,
    StepRaa,
    StepPullin,
    StepDebtToLimit,
    StepFinal
  } step_kind_e;

  typedef struct {
    step_kind_e kind;
    int         rank_sel;
    pd_cmd_e    cmd;
    int         group;
    int         bank;
    bit         ap;
    int         delay;
  } step_t;

  typedef struct {
    bit      valid;
    pd_cmd_e cmd;
    int      group;
    int      bank;
    bit      ap;
    int      addr;
    int      slack;
    longint  since;
  } intent_t;

  class pd_host_sched;

    localparam longint Never = -64'sd1152921504606846976;
    localparam longint Forever = 64'sd1152921504606846976;
    localparam int MaxAttempts = 4;
    localparam longint IntentTimeout = 200000;

    // geometry and registers
    int     num_subch;
    int     num_ranks;
    int     num_groups;
    int     num_banks;
    longint value[NumTimingRegs];
    longint settle;

    // knobs
    bit     random_traffic = 1'b1;
    bit     burst_precharge;
    int     slack_percent = 20;
    int     slack_max = 6;
    int     refresh_low;
    int     refresh_high;
    int     refsb_percent = 40;
    int     power_permille = 2;
    int     mode_permille = 3;
    int     rfm_margin = 4;
    int     read_percent = 55;
    int     ap_percent = 15;
    int     close_percent = 18;

    // results
    longint issued[32];
    longint total_issued;
    int     errors;
    string  error_text;

    // generator
    local bit [63:0] rng;

    // time
    longint clock_index;

    // bank state
    bit     bank_open   [MaxSubch][MaxRanks][MaxBankGroups][MaxBanks];
    int     bank_row    [MaxSubch][MaxRanks][MaxBankGroups][MaxBanks];
    longint bank_act    [MaxSubch][MaxRanks][MaxBankGroups][MaxBanks];
    longint bank_read   [MaxSubch][MaxRanks][MaxBankGroups][MaxBanks];
    longint bank_write  [MaxSubch][MaxRanks][MaxBankGroups][MaxBanks];
    longint bank_close  [MaxSubch][MaxRanks][MaxBankGroups][MaxBanks];
    pd_cmd_e bank_closer[MaxSubch][MaxRanks][MaxBankGroups][MaxBanks];
    bit     bank_auto   [MaxSubch][MaxRanks][MaxBankGroups][MaxBanks];
    int     bank_raa    [MaxSubch][MaxRanks][MaxBankGroups][MaxBanks];

    // bank group state
    longint group_act   [MaxSubch][MaxRanks][MaxBankGroups];
    longint group_read  [MaxSubch][MaxRanks][MaxBankGroups];
    longint group_write [MaxSubch][MaxRanks][MaxBankGroups];

    // rank state
    power_e power       [MaxSubch][MaxRanks];
    longint last_sre    [MaxSubch][MaxRanks];
    longint last_srx    [MaxSubch][MaxRanks];
    longint last_pde    [MaxSubch][MaxRanks];
    longint last_pdx    [MaxSubch][MaxRanks];
    longint last_mrw    [MaxSubch][MaxRanks];
    longint last_mrr    [MaxSubch][MaxRanks];
    longint last_refab  [MaxSubch][MaxRanks];
    longint last_rfmab  [MaxSubch][MaxRanks];
    longint last_pre    [MaxSubch][MaxRanks];
    longint last_refsb  [MaxSubch][MaxRanks][MaxBanks];
    longint last_rfmsb  [MaxSubch][MaxRanks][MaxBanks];
    longint act_history [MaxSubch][MaxRanks][4];
    bit     debt_started[MaxSubch][MaxRanks];
    int     debt        [MaxSubch][MaxRanks];
    longint next_rise   [MaxSubch][MaxRanks];
    longint last_refresh[MaxSubch][MaxRanks];
    pd_cmd_e last_refresh_cmd[MaxSubch][MaxRanks];
    bit     set_known   [MaxSubch][MaxRanks];
    int     set_mask    [MaxSubch][MaxRanks];
    int     desired_debt[MaxSubch][MaxRanks];
    bit     refsb_mode  [MaxSubch][MaxRanks];
    longint first_refresh[MaxSubch][MaxRanks];

    // subchannel state
    longint busy_until  [MaxSubch];
    intent_t intent     [MaxSubch][MaxRanks];

    // per-rule earliest times of the command being evaluated
    longint need[NumRules];
    bit     illegal[NumRules];

    // directed operation
    bit     directed_active;
    bit     directed_inject;
    int     directed_rule;
    int     directed_subch;
    int     directed_rank[2];
    int     attempts;
    step_t  steps[$];
    int     step_index;
    bit     step_started;
    longint wait_until;
    longint target_time;
    longint last_step_time;
    bit     directed_ok;
    string  directed_message;
    longint final_time;
    int     final_rank;
    int     final_group;
    int     final_bank;
    pd_cmd_e final_cmd;
    longint final_first_time;
    longint final_measured;
    longint final_programmed;
    bit     postpone_expected;

    function new(pd_cfg_t cfg, pd_timing_t timing, int unsigned seed);
      num_subch  = cfg.NumSubch;
      num_ranks  = cfg.NumRanks;
      num_groups = cfg.NumBankGroups;
      num_banks  = cfg.NumBanksPerGroup;
      rng = {32'h9E3779B9, seed} ^ 64'hD1B54A32D192ED03;
      if (rng == 0) rng = 64'h1;
      set_timing(timing);
      refresh_low  = 1 - int'(value[T_REF_PULLIN]);
      refresh_high = int'(value[T_REF_POSTPONE]);
      clock_index = 0;
      foreach (issued[i]) issued[i] = 0;
      total_issued = 0;
      errors = 0;
      directed_active = 0;
      directed_ok = 1;
      clear_state();
    endfunction

    function void set_timing(pd_timing_t timing);
      settle = 0;
      for (int i = 0; i < NumTimingRegs; i++) begin
        value[i] = longint'(timing[i]);
        if (!(i inside {T_REFI, T_REF_POSTPONE, T_REF_PULLIN, T_RAAIMT, T_RAAMMT, T_RAA_REF_DEC})
            && value[i] > settle) begin
          settle = value[i];
        end
      end
      settle = settle + value[T_RTP] + value[T_WRPRE] + 1;
    endfunction

    // generator
    function int unsigned next_random();
      rng = rng ^ (rng >> 12);
      rng = rng ^ (rng << 25);
      rng = rng ^ (rng >> 27);
      return int'((rng * 64'h2545F4914F6CDD1D) >> 32);
    endfunction

    function int below(int limit);
      int unsigned bound;
      if (limit <= 1) return 0;
      bound = limit;
      return int'(next_random() % bound);
    endfunction

    function bit chance(int permille);
      return below(1000) < permille;
    endfunction

    function int pick_slack();
      if (below(100) < slack_percent) return 1 + below(slack_max);
      return 0;
    endfunction

    // state
    function void clear_state();
      for (int s = 0; s < MaxSubch; s++) begin
        busy_until[s] = 0;
        for (int r = 0; r < MaxRanks; r++) begin
          power[s][r] = PowerActive;
          last_sre[s][r] = Never;
          last_srx[s][r] = Never;
          last_pde[s][r] = Never;
          last_pdx[s][r] = Never;
          last_mrw[s][r] = Never;
          last_mrr[s][r] = Never;
          last_refab[s][r] = Never;
          last_rfmab[s][r] = Never;
          last_pre[s][r] = Never;
          for (int b = 0; b < MaxBanks; b++) begin
            last_refsb[s][r][b] = Never;
            last_rfmsb[s][r][b] = Never;
          end
          for (int i = 0; i < 4; i++) act_history[s][r][i] = Never;
          debt_started[s][r] = 0;
          debt[s][r] = 0;
          next_rise[s][r] = Forever;
          last_refresh[s][r] = Never;
          last_refresh_cmd[s][r] = CMD_NONE;
          set_known[s][r] = 0;
          set_mask[s][r] = 0;
          desired_debt[s][r] = 0;
          refsb_mode[s][r] = 0;
          first_refresh[s][r] = longint'(below(int'(value[T_REFI] / 4) + 1));
          intent[s][r].valid = 0;
          for (int g = 0; g < MaxBankGroups; g++) begin
            group_act[s][r][g] = Never;
            group_read[s][r][g] = Never;
            group_write[s][r][g] = Never;
            for (int b = 0; b < MaxBanks; b++) begin
              bank_open[s][r][g][b] = 0;
              bank_row[s][r][g][b] = 0;
              bank_act[s][r][g][b] = Never;
              bank_read[s][r][g][b] = Never;
              bank_write[s][r][g][b] = Never;
              bank_close[s][r][g][b] = Never;
              bank_closer[s][r][g][b] = CMD_NONE;
              bank_auto[s][r][g][b] = 0;
              bank_raa[s][r][g][b] = 0;
            end
          end
        end
      end
    endfunction

    function bit covers(pd_cmd_e cmd, int own_group, int own_bank, int group, int bank);
      case (cmd)
        CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_SRE: return 1;
        CMD_PRESB, CMD_REFSB, CMD_RFMSB: return bank == own_bank;
        CMD_PREPB: return group == own_group && bank == own_bank;
        default: return 0;
      endcase
    endfunction

    function bit any_open(int s, int r, int index);
      for (int g = 0; g < num_groups; g++) begin
        for (int b = 0; b < num_banks; b++) begin
          if (bank_open[s][r][g][b] && (index < 0 || b == index)) return 1;
        end
      end
      return 0;
    endfunction

    function longint later(longint a, longint b);
      return a > b ? a : b;
    endfunction

    // debt rises strictly before t
    function void apply_rises(int s, longint t);
      for (int r = 0; r < num_ranks; r++) begin
        while (debt_started[s][r] && next_rise[s][r] < t) begin
          debt[s][r]++;
          if (debt[s][r] > value[T_REF_POSTPONE]) begin
            if (postpone_expected && directed_subch == s && directed_rank[0] == r) begin
              postpone_expected = 0;
              final_time = next_rise[s][r];
              final_first_time = last_refresh[s][r];
              final_measured = debt[s][r];
              final_programmed = value[T_REF_POSTPONE];
            end else begin
              note_error($sformatf("refresh postponed past the limit on subchannel %0d rank %0d", s,
                                   r));
            end
          end
          next_rise[s][r] = value[T_REFI] > 0 ? next_rise[s][r] + value[T_REFI] : Forever;
        end
      end
    endfunction

    function void note_error(string text);
      errors++;
      if (errors <= 10) error_text = {error_text, text, "\n"};
    endfunction

    function bit completes_set(int s, int r, int index);
      int full = (1 << num_banks) - 1;
      return set_known[s][r] && !set_mask[s][r][index] && ((set_mask[s][r] | (1 << index)) == full);
    endfunction

    // earliest time of the command under each rule, and its legality
    function void evaluate(int s, int r, pd_cmd_e cmd, int group, int bank, bit ap, longint t);
      longint most;
      foreach (need[i]) begin
        need[i] = Never;
        illegal[i] = 0;
      end

      // power states
      if (cmd != CMD_SRX && power[s][r] == PowerSelfRefresh) illegal[R_ILL_SR] = 1;
      if (cmd != CMD_PDX && power[s][r] == PowerDown) illegal[R_ILL_PD] = 1;
      if (cmd == CMD_SRX && power[s][r] != PowerSelfRefresh) illegal[R_ILL_EXIT] = 1;
      if (cmd == CMD_PDX && power[s][r] != PowerDown) illegal[R_ILL_EXIT] = 1;

      // bank states
      if (cmd == CMD_ACT && bank_open[s][r][group][bank]) illegal[R_ILL_ACT_OPEN] = 1;
      if (cmd inside {CMD_RD, CMD_WR} && !bank_open[s][r][group][bank]) begin
        illegal[R_ILL_CAS_CLOSED] = 1;
      end
      if (cmd inside {CMD_REFAB, CMD_RFMAB, CMD_SRE} && any_open(s, r, -1)) begin
        illegal[R_ILL_REF_OPEN] = 1;
      end
      if (cmd inside {CMD_REFSB, CMD_RFMSB} && any_open(s, r, bank)) illegal[R_ILL_REF_OPEN] = 1;
      if (cmd == CMD_REFSB && set_known[s][r] && set_mask[s][r][bank]) begin
        illegal[R_ILL_REFSB_SET] = 1;
      end

      // refresh pull-in
      if (debt_started[s][r] && (cmd == CMD_REFAB ||
                                 (cmd == CMD_REFSB && completes_set(s, r, bank)))) begin
        longint missing = 1 - value[T_REF_PULLIN] - longint'(debt[s][r]);
        if (missing > 0) need[R_REF_PULLIN] = next_rise[s][r] + (missing - 1) * value[T_REFI] + 1;
      end

      // activation count
      if (cmd == CMD_ACT && bank_raa[s][r][group][bank] + 1 > value[T_RAAMMT]) begin
        illegal[R_RAA_MMT] = 1;
      end

      // refresh and RFM
      need[R_RFC] = last_refab[s][r] + value[T_RFC];
      need[R_RFM] = last_rfmab[s][r] + value[T_RFM];
      if (cmd == CMD_ACT) begin
        need[R_RFCSB] = last_refsb[s][r][bank] + value[T_RFCSB];
        need[R_RFMSB] = last_rfmsb[s][r][bank] + value[T_RFMSB];
      end
      if (cmd inside {CMD_ACT, CMD_REFSB}) begin
        most = Never;
        for (int b = 0; b < num_banks; b++) begin
          if (!(cmd == CMD_ACT && b == bank)) most = later(most, last_refsb[s][r][b]);
        end
        need[R_REFSBRD] = most + value[T_REFSBRD];
      end

      // same bank
      if (cmd == CMD_ACT) begin
        need[R_RC] = bank_act[s][r][group][bank] + value[T_RC];
        if (!bank_open[s][r][group][bank]) begin
          if (bank_auto[s][r][group][bank]) begin
            need[R_RP_AP] = bank_close[s][r][group][bank] + value[T_RP] +
                (bank_closer[s][r][group][bank] == CMD_RD ? value[T_RTP] : value[T_WRPRE]);
          end else begin
            need[R_RP] = bank_close[s][r][group][bank] + value[T_RP];
          end
        end
      end
      if (cmd inside {CMD_RD, CMD_WR}) need[R_RCD] = bank_act[s][r][group][bank] + value[T_RCD];
      if (cmd inside {CMD_PREAB, CMD_PRESB, CMD_PREPB}) begin
        for (int g = 0; g < num_groups; g++) begin
          for (int b = 0; b < num_banks; b++) begin
            if (covers(cmd, group, bank, g, b) && bank_open[s][r][g][b]) begin
              need[R_RAS] = later(need[R_RAS], bank_act[s][r][g][b] + value[T_RAS]);
              need[R_RTP] = later(need[R_RTP], bank_read[s][r][g][b] + value[T_RTP]);
              need[R_WRPRE] = later(need[R_WRPRE], bank_write[s][r][g][b] + value[T_WRPRE]);
            end
          end
        end
        need[R_PPD] = last_pre[s][r] + value[T_PPD];
      end

      // bank groups
      if (cmd == CMD_RD) begin
        need[R_CCD_L] = group_read[s][r][group] + value[T_CCD_L];
        need[R_WTR_L] = group_write[s][r][group] + value[T_WTR_L];
      end
      if (cmd == CMD_WR) need[R_CCD_L_WR] = group_write[s][r][group] + value[T_CCD_L_WR];
      if (cmd == CMD_ACT) begin
        need[R_RRD_L] = group_act[s][r][group] + value[T_RRD_L];
        need[R_FAW] = act_history[s][r][3] + value[T_FAW];
      end
      for (int g = 0; g < num_groups; g++) begin
        if (cmd == CMD_WR) need[R_RTW] = later(need[R_RTW], group_read[s][r][g] + value[T_RTW]);
        if (g == group) continue;
        if (cmd == CMD_RD) begin
          need[R_CCD_S] = later(need[R_CCD_S], group_read[s][r][g] + value[T_CCD_S]);
          need[R_WTR_S] = later(need[R_WTR_S], group_write[s][r][g] + value[T_WTR_S]);
        end
        if (cmd == CMD_WR) begin
          need[R_CCD_S_WR] = later(need[R_CCD_S_WR], group_write[s][r][g] + value[T_CCD_S_WR]);
        end
        if (cmd == CMD_ACT) need[R_RRD_S] = later(need[R_RRD_S], group_act[s][r][g] + value[T_RRD_S]);
      end

      // other ranks
      if (cmd inside {CMD_RD, CMD_WR}) begin
        for (int q = 0; q < num_ranks; q++) begin
          if (q == r) continue;
          for (int g = 0; g < num_groups; g++) begin
            if (cmd == CMD_RD) begin
              need[R_RR_RANK] = later(need[R_RR_RANK], group_read[s][q][g] + value[T_RR_RANK]);
              need[R_WR_RANK] = later(need[R_WR_RANK], group_write[s][q][g] + value[T_WR_RANK]);
            end else begin
              need[R_WW_RANK] = later(need[R_WW_RANK], group_write[s][q][g] + value[T_WW_RANK]);
              need[R_RW_RANK] = later(need[R_RW_RANK], group_read[s][q][g] + value[T_RW_RANK]);
            end
          end
        end
      end

      // mode registers and power
      need[R_MRD] = last_mrw[s][r] + value[T_MRD];
      need[R_MRR] = last_mrr[s][r] + value[T_MRR];
      need[R_XP] = last_pdx[s][r] + value[T_XP];
      need[R_XS] = last_srx[s][r] + value[T_XS];
      if (cmd == CMD_PDX) need[R_PD] = last_pde[s][r] + value[T_PD];
      if (cmd == CMD_SRX) need[R_CSL] = last_sre[s][r] + value[T_CSL];
    endfunction

    // earliest time over every rule but one, Forever when illegal
    function longint earliest_except(int skip_rule);
      longint most = Never;
      for (int i = 0; i < NumRules; i++) begin
        if (i == skip_rule) continue;
        if (illegal[i]) return Forever;
        most = later(most, need[i]);
      end
      return most;
    endfunction

    function bit two_ck(pd_cmd_e cmd);
      return cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MRW, CMD_MRR};
    endfunction

    // issue and update state
    function void issue(int s, int r, pd_cmd_e cmd, int group, int bank, bit ap, int addr,
                        longint t, ref pd_slot_t slots[MaxSubch][PhasesPerClock]);
      int phase = int'(t % PhasesPerClock);
      slots[s][phase].valid = 1'b1;
      slots[s][phase].cmd   = cmd;
      slots[s][phase].ap    = ap;
      slots[s][phase].rank  = pd_rank_t'(r);
      slots[s][phase].bg    = pd_bg_t'(group);
      slots[s][phase].bank  = pd_bank_t'(bank);
      slots[s][phase].addr  = pd_addr_t'(addr);
      busy_until[s] = t + (two_ck(cmd) ? 2 : 1);
      issued[int'(cmd)]++;
      total_issued++;
      update(s, r, cmd, group, bank, ap, addr, t);
    endfunction

    function void refresh_done(int s, int r, pd_cmd_e cmd, longint t);
      if (debt_started[s][r]) begin
        debt[s][r]--;
      end else begin
        debt_started[s][r] = 1;
        debt[s][r] = 0;
        next_rise[s][r] = value[T_REFI] > 0 ? t + value[T_REFI] : Forever;
      end
      last_refresh[s][r] = t;
      last_refresh_cmd[s][r] = cmd;
      desired_debt[s][r] = refresh_low + below(refresh_high - refresh_low + 1);
      refsb_mode[s][r] = below(100) < refsb_percent;
    endfunction

    function void lower_raa(int s, int r, pd_cmd_e cmd, int group, int bank, longint amount);
      for (int g = 0; g < num_groups; g++) begin
        for (int b = 0; b < num_banks; b++) begin
          if (covers(cmd, group, bank, g, b)) begin
            bank_raa[s][r][g][b] = bank_raa[s][r][g][b] > amount ?
                bank_raa[s][r][g][b] - int'(amount) : 0;
          end
        end
      end
    endfunction

    function void update(int s, int r, pd_cmd_e cmd, int group, int bank, bit ap, int addr,
                         longint t);
      case (cmd)
        CMD_SRE: power[s][r] = PowerSelfRefresh;
        CMD_PDE: power[s][r] = PowerDown;
        default: power[s][r] = PowerActive;
      endcase
      case (cmd)
        CMD_ACT: begin
          bank_open[s][r][group][bank] = 1;
          bank_row[s][r][group][bank] = addr;
          bank_act[s][r][group][bank] = t;
          bank_read[s][r][group][bank] = Never;
          bank_write[s][r][group][bank] = Never;
          bank_raa[s][r][group][bank]++;
          group_act[s][r][group] = t;
          for (int i = 3; i > 0; i--) act_history[s][r][i] = act_history[s][r][i-1];
          act_history[s][r][0] = t;
        end
        CMD_RD, CMD_WR: begin
          if (cmd == CMD_RD) group_read[s][r][group] = t;
          else group_write[s][r][group] = t;
          if (bank_open[s][r][group][bank]) begin
            if (cmd == CMD_RD) bank_read[s][r][group][bank] = t;
            else bank_write[s][r][group][bank] = t;
          end
          if (ap) begin
            bank_open[s][r][group][bank] = 0;
            bank_close[s][r][group][bank] = t;
            bank_closer[s][r][group][bank] = cmd;
            bank_auto[s][r][group][bank] = 1;
          end
        end
        CMD_PREAB, CMD_PRESB, CMD_PREPB: begin
          for (int g = 0; g < num_groups; g++) begin
            for (int b = 0; b < num_banks; b++) begin
              if (covers(cmd, group, bank, g, b) && bank_open[s][r][g][b]) begin
                bank_open[s][r][g][b] = 0;
                bank_close[s][r][g][b] = t;
                bank_closer[s][r][g][b] = cmd;
                bank_auto[s][r][g][b] = 0;
              end
            end
          end
          last_pre[s][r] = t;
        end
        CMD_REFAB: begin
          lower_raa(s, r, cmd, group, bank, value[T_RAA_REF_DEC]);
          last_refab[s][r] = t;
          set_known[s][r] = 1;
          set_mask[s][r] = 0;
          refresh_done(s, r, cmd, t);
        end
        CMD_REFSB: begin
          lower_raa(s, r, cmd, group, bank, value[T_RAA_REF_DEC]);
          last_refsb[s][r][bank] = t;
          if (set_known[s][r] && !set_mask[s][r][bank]) begin
            set_mask[s][r][bank] = 1'b1;
            if (set_mask[s][r] == (1 << num_banks) - 1) begin
              set_mask[s][r] = 0;
              refresh_done(s, r, cmd, t);
            end
          end
        end
        CMD_RFMAB: begin
          lower_raa(s, r, cmd, group, bank, value[T_RAAIMT]);
          last_rfmab[s][r] = t;
        end
        CMD_RFMSB: begin
          lower_raa(s, r, cmd, group, bank, value[T_RAAIMT]);
          last_rfmsb[s][r][bank] = t;
        end
        CMD_MRW: last_mrw[s][r] = t;
        CMD_MRR: last_mrr[s][r] = t;
        CMD_SRE: last_sre[s][r] = t;
        CMD_SRX: last_srx[s][r] = t;
        CMD_PDE: last_pde[s][r] = t;
        CMD_PDX: last_pdx[s][r] = t;
        default: ;
      endcase
    endfunction

    // random traffic
    function bit refresh_wanted(int s, int r, longint t);
      if (!debt_started[s][r]) return t >= first_refresh[s][r];
      if (refsb_mode[s][r] && set_mask[s][r] != 0) return 1;
      return debt[s][r] >= desired_debt[s][r];
    endfunction

    function bit self_refresh_allowed(int s, int r, longint t);
      if (!debt_started[s][r]) return 0;
      return debt[s][r] < value[T_REF_POSTPONE] - 1 ||
          next_rise[s][r] - t > 4 * (value[T_XS] + value[T_CSL] + 400);
    endfunction

    function void set_intent(int s, int r, pd_cmd_e cmd, int group, int bank, bit ap, int addr,
                             int slack, longint t);
      intent[s][r].valid = 1;
      intent[s][r].cmd = cmd;
      intent[s][r].group = group;
      intent[s][r].bank = bank;
      intent[s][r].ap = ap;
      intent[s][r].addr = addr;
      intent[s][r].slack = slack;
      intent[s][r].since = t;
    endfunction

    function void choose_intent(int s, int r, longint t, bit upkeep_only);
      int group;
      int bank;
      int most_raa;
      int roll;
      if (power[s][r] == PowerSelfRefresh) begin
        set_intent(s, r, CMD_SRX, 0, 0, 0, 0, below(300), t);
        return;
      end
      if (power[s][r] == PowerDown) begin
        set_intent(s, r, CMD_PDX, 0, 0, 0, 0, below(120), t);
        return;
      end

      // refresh
      if (refresh_wanted(s, r, t)) begin
        if (!set_known[s][r] || !refsb_mode[s][r]) begin
          if (any_open(s, r, -1)) set_intent(s, r, CMD_PREAB, 0, 0, 0, 0, pick_slack(), t);
          else set_intent(s, r, CMD_REFAB, 0, 0, 0, 0, pick_slack(), t);
        end else begin
          bank = below(num_banks);
          while (set_mask[s][r][bank]) bank = (bank + 1) % num_banks;
          if (any_open(s, r, bank)) set_intent(s, r, CMD_PRESB, 0, bank, 0, 0, pick_slack(), t);
          else set_intent(s, r, CMD_REFSB, 0, bank, 0, 0, pick_slack(), t);
        end
        return;
      end

      // refresh management
      most_raa = -1;
      for (int g = 0; g < num_groups; g++) begin
        for (int b = 0; b < num_banks; b++) begin
          if (bank_raa[s][r][g][b] > most_raa) begin
            most_raa = bank_raa[s][r][g][b];
            group = g;
            bank = b;
          end
        end
      end
      if (most_raa >= value[T_RAAMMT] - rfm_margin) begin
        if (below(2) == 0) begin
          if (any_open(s, r, bank)) set_intent(s, r, CMD_PRESB, 0, bank, 0, 0, pick_slack(), t);
          else set_intent(s, r, CMD_RFMSB, 0, bank, 0, 0, pick_slack(), t);
        end else begin
          if (any_open(s, r, -1)) set_intent(s, r, CMD_PREAB, 0, 0, 0, 0, pick_slack(), t);
          else set_intent(s, r, CMD_RFMAB, 0, 0, 0, 0, pick_slack(), t);
        end
        return;
      end
      if (upkeep_only) return;

      // mode registers and power states
      roll = below(1000);
      if (roll < mode_permille) begin
        if (below(2) == 0) begin
          set_intent(s, r, CMD_MRW, 0, 0, 0, below(1 << 16), pick_slack(), t);
        end else begin
          set_intent(s, r, CMD_MRR, 0, 0, 0, below(256), pick_slack(), t);
        end
        return;
      end
      if (roll < mode_permille + power_permille) begin
        if (below(4) != 0) begin
          set_intent(s, r, CMD_PDE, 0, 0, 0, 0, pick_slack(), t);
          return;
        end
        if (self_refresh_allowed(s, r, t)) begin
          if (any_open(s, r, -1)) set_intent(s, r, CMD_PREAB, 0, 0, 0, 0, pick_slack(), t);
          else set_intent(s, r, CMD_SRE, 0, 0, 0, 0, pick_slack(), t);
          return;
        end
      end

      // bank traffic
      group = below(num_groups);
      bank = below(num_banks);
      if (bank_open[s][r][group][bank]) begin
        roll = below(100);
        if (roll < close_percent) begin
          roll = below(10);
          if (roll == 0) set_intent(s, r, CMD_PREAB, 0, 0, 0, 0, pick_slack(), t);
          else if (roll == 1) set_intent(s, r, CMD_PRESB, 0, bank, 0, 0, pick_slack(), t);
          else set_intent(s, r, CMD_PREPB, group, bank, 0, 0, pick_slack(), t);
        end else begin
          set_intent(s, r, below(100) < read_percent ? CMD_RD : CMD_WR, group, bank,
                     below(100) < ap_percent, below(1 << ColWidth), pick_slack(), t);
        end
      end else if (bank_raa[s][r][group][bank] < value[T_RAAMMT]) begin
        set_intent(s, r, CMD_ACT, group, bank, 0, below(1 << RowWidth), pick_slack(), t);
      end else begin
        set_intent(s, r, CMD_PREPB, group, bank, 0, 0, pick_slack(), t);
      end
    endfunction

    function bit try_intent(int s, int r, longint t, ref pd_slot_t slots[MaxSubch][PhasesPerClock]);
      longint ready;
      intent_t it = intent[s][r];
      evaluate(s, r, it.cmd, it.group, it.bank, it.ap, t);
      ready = earliest_except(-1);
      if (ready == Forever) begin
        // the intent lost its legality; choose again
        intent[s][r].valid = 0;
        return 0;
      end
      if (t - it.since > IntentTimeout) begin
        note_error($sformatf("%s on subchannel %0d rank %0d waited past the time-out", it.cmd.name(),
                             s, r));
        intent[s][r].valid = 0;
        return 0;
      end
      if (t < ready + it.slack) return 0;
      issue(s, r, it.cmd, it.group, it.bank, it.ap, it.addr, t, slots);
      intent[s][r].valid = 0;
      return 1;
    endfunction

    function void schedule(int s, longint t, ref pd_slot_t slots[MaxSubch][PhasesPerClock]);
      int start = below(num_ranks);
      for (int pass = 0; pass < 2; pass++) begin
        for (int i = 0; i < num_ranks; i++) begin
          int r = (start + i) % num_ranks;
          bit upkeep;
          bit urgent;
          if (directed_active && directed_subch == s &&
              (r == directed_rank[0] || r == directed_rank[1])) begin
            continue;
          end
          upkeep = !random_traffic || (directed_active && directed_subch == s);
          urgent = debt_started[s][r] && debt[s][r] >= value[T_REF_POSTPONE];
          if ((pass == 0) != urgent) continue;
          if (!intent[s][r].valid) choose_intent(s, r, t, upkeep);
          if (!intent[s][r].valid) continue;
          if (try_intent(s, r, t, slots)) return;
        end
      end
    endfunction

    // one clock of slots
    function void next_clock(output pd_slot_t slots[MaxSubch][PhasesPerClock]);
      foreach (slots[s, p]) slots[s][p] = '0;
      for (int s = 0; s < num_subch; s++) begin
        for (int p = 0; p < PhasesPerClock; p++) begin
          longint t = clock_index * PhasesPerClock + p;
          apply_rises(s, t);
          if (busy_until[s] > t) continue;
          if (directed_active && directed_subch == s) begin
            if (directed_step(s, t, slots)) continue;
          end
          if (burst_precharge && burst(s, t, slots)) continue;
          schedule(s, t, slots);
        end
      end
      clock_index++;
    endfunction

    function bit burst(int s, longint t, ref pd_slot_t slots[MaxSubch][PhasesPerClock]);
      int group = below(num_groups);
      int bank = below(num_banks);
      if (power[s][0] != PowerActive) return 0;
      evaluate(s, 0, CMD_PREPB, group, bank, 0, t);
      if (earliest_except(-1) > t) return 0;
      issue(s, 0, CMD_PREPB, group, bank, 0, 0, t, slots);
      intent[s][0].valid = 0;
      return 1;
    endfunction

    // directed operations
    function bit directed_busy();
      return directed_active;
    endfunction

    function void inject(int rule, int subch = 0);
      start_directed(rule, subch, 1);
    endfunction

    function void exact(int rule, int subch = 0);
      start_directed(rule, subch, 0);
    endfunction

    function void start_directed(int rule, int subch, bit inject_it);
      directed_active = 1;
      directed_inject = inject_it;
      directed_rule = rule;
      directed_subch = subch;
      directed_ok = 1;
      directed_message = "";
      attempts = 0;
      postpone_expected = 0;
      final_time = -1;
      directed_rank[0] = below(num_ranks);
      directed_rank[1] = directed_rank[0];
      if (rule inside {R_RR_RANK, R_WW_RANK, R_RW_RANK, R_WR_RANK} && num_ranks > 1) begin
        directed_rank[1] = (directed_rank[0] + 1) % num_ranks;
      end
      build_recipe();
    endfunction

    function void end_directed(bit ok, string message);
      directed_active = 0;
      directed_ok = ok;
      directed_message = message;
      for (int i = 0; i < 2; i++) intent[directed_subch][directed_rank[i]].valid = 0;
    endfunction

    function void retry(string why);
      attempts++;
      if (attempts >= MaxAttempts) begin
        end_directed(0, why);
      end else begin
        build_recipe();
      end
    endfunction

    function void add_step(step_kind_e kind, int rank_sel = 0, pd_cmd_e cmd = CMD_NONE,
                           int group = 0, int bank = 0, bit ap = 0, int delay = 0);
      step_t step;
      step.kind = kind;
      step.rank_sel = rank_sel;
      step.cmd = cmd;
      step.group = group;
      step.bank = bank;
      step.ap = ap;
      step.delay = delay;
      steps.push_back(step);
    endfunction

    function void add_prelude(bit both_ranks);
      add_step(StepActive, 0);
      add_step(StepPrechargeAll, 0);
      add_step(StepRefresh, 0);
      if (both_ranks) begin
        add_step(StepActive, 1);
        add_step(StepPrechargeAll, 1);
        add_step(StepRefresh, 1);
      end
      add_step(StepWait);
    endfunction

    // recipes, each ending in the checked command
    function void build_recipe();
      int rule = directed_rule;
      bit inj = directed_inject;
      int other_group = num_groups > 1 ? 1 : 0;
      bit auto_write = below(2);
      steps.delete();
      postpone_expected = 0;
      step_index = 0;
      step_started = 0;
      target_time = Never;
      case (rule)
        R_ILL_SR: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_SRE);
          if (!inj) add_step(StepCommand, 0, CMD_SRX);
          add_step(StepFinal, 0, CMD_ACT);
        end
        R_ILL_PD: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_PDE);
          if (!inj) add_step(StepCommand, 0, CMD_PDX);
          add_step(StepFinal, 0, CMD_ACT);
        end
        R_ILL_EXIT: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_PDE);
          add_step(StepCommand, 0, CMD_PDX);
          if (!inj) add_step(StepCommand, 0, CMD_PDE);
          add_step(StepFinal, 0, CMD_PDX);
        end
        R_ILL_ACT_OPEN: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          if (!inj) add_step(StepCommand, 0, CMD_PREPB);
          add_step(StepFinal, 0, CMD_ACT);
        end
        R_ILL_CAS_CLOSED: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          if (inj) add_step(StepCommand, 0, CMD_PREPB);
          add_step(StepFinal, 0, CMD_RD);
        end
        R_ILL_REF_OPEN: begin
          add_prelude(0);
          if (inj) add_step(StepCommand, 0, CMD_ACT);
          add_step(StepFinal, 0, CMD_REFAB);
        end
        R_ILL_REFSB_SET: begin
          add_prelude(0);
          add_step(StepClearSet, 0);
          add_step(StepCommand, 0, CMD_REFSB, 0, 0);
          add_step(StepFinal, 0, CMD_REFSB, 0, inj ? 0 : num_banks - 1);
        end
        R_REF_POSTPONE: begin
          add_prelude(0);
          add_step(StepDebtToLimit, 0);
          add_step(StepCloseAll, 0);
          add_step(StepFinal, 0, CMD_REFAB);
        end
        R_REF_PULLIN: begin
          add_step(StepActive, 0);
          add_step(StepCloseAll, 0);
          add_step(StepPullin, 0);
          add_step(StepFinal, 0, CMD_REFAB);
        end
        R_RAA_MMT: begin
          add_prelude(0);
          add_step(StepRaa, 0);
          add_step(StepFinal, 0, CMD_ACT);
        end
        R_RFC: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_REFAB);
          add_step(StepFinal, 0, CMD_ACT);
        end
        R_RFCSB: begin
          add_prelude(0);
          add_step(StepClearSet, 0);
          add_step(StepWait);
          add_step(StepCommand, 0, CMD_REFSB, 0, 0);
          add_step(StepFinal, 0, CMD_ACT, 0, 0);
        end
        R_REFSBRD: begin
          add_prelude(0);
          add_step(StepClearSet, 0);
          add_step(StepWait);
          add_step(StepCommand, 0, CMD_REFSB, 0, 0);
          if (below(2) == 0) add_step(StepFinal, 0, CMD_ACT, 0, 1);
          else add_step(StepFinal, 0, CMD_REFSB, 0, 1);
        end
        R_RFM: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_RFMAB);
          add_step(StepFinal, 0, CMD_ACT);
        end
        R_RFMSB: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_RFMSB, 0, 0);
          add_step(StepFinal, 0, CMD_ACT, 0, 0);
        end
        R_RC: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          add_step(StepCommand, 0, CMD_RD, 0, 0, 1);
          add_step(StepFinal, 0, CMD_ACT);
        end
        R_RAS: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          add_step(StepFinal, 0, CMD_PREPB);
        end
        R_RP: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          add_step(StepCommand, 0, CMD_PREPB, 0, 0, 0, int'(value[T_RC] - value[T_RP] + 1));
          add_step(StepFinal, 0, CMD_ACT);
        end
        R_RP_AP: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          if (auto_write) add_step(StepCommand, 0, CMD_WR, 0, 0, 1,
                                   int'(value[T_RC] - value[T_WRPRE] - value[T_RP] + 1));
          else add_step(StepCommand, 0, CMD_RD, 0, 0, 1,
                        int'(value[T_RC] - value[T_RTP] - value[T_RP] + 1));
          add_step(StepFinal, 0, CMD_ACT);
        end
        R_RCD: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          add_step(StepFinal, 0, below(2) == 0 ? CMD_RD : CMD_WR);
        end
        R_RTP: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          add_step(StepCommand, 0, CMD_RD, 0, 0, 0, int'(value[T_RAS]));
          add_step(StepFinal, 0, CMD_PREPB);
        end
        R_WRPRE: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          add_step(StepCommand, 0, CMD_WR, 0, 0, 0, int'(value[T_RAS]));
          add_step(StepFinal, 0, below(2) == 0 ? CMD_PREPB : CMD_PREAB);
        end
        R_CCD_L, R_CCD_L_WR, R_WTR_L, R_RTW: begin
          pd_cmd_e first = rule inside {R_CCD_L, R_RTW} ? CMD_RD : CMD_WR;
          pd_cmd_e second = rule inside {R_CCD_L, R_WTR_L} ? CMD_RD : CMD_WR;
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          add_step(StepCommand, 0, CMD_ACT, 0, 1);
          add_step(StepCommand, 0, first, 0, 0, 0, int'(value[T_RCD]));
          add_step(StepFinal, 0, second, 0, 1);
        end
        R_RRD_L: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          add_step(StepFinal, 0, CMD_ACT, 0, 1);
        end
        R_CCD_S, R_CCD_S_WR, R_WTR_S: begin
          pd_cmd_e first = rule == R_CCD_S ? CMD_RD : CMD_WR;
          pd_cmd_e second = rule == R_CCD_S_WR ? CMD_WR : CMD_RD;
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          add_step(StepCommand, 0, CMD_ACT, other_group, 0);
          add_step(StepCommand, 0, first, 0, 0, 0, int'(value[T_RCD]));
          add_step(StepFinal, 0, second, other_group, 0);
        end
        R_RRD_S: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_ACT);
          add_step(StepFinal, 0, CMD_ACT, other_group, 0);
        end
        R_FAW: begin
          add_prelude(0);
          for (int i = 0; i < 4; i++) begin
            add_step(StepCommand, 0, CMD_ACT, i % num_groups, (i / num_groups) % num_banks);
          end
          add_step(StepFinal, 0, CMD_ACT, 4 % num_groups, (4 / num_groups) % num_banks);
        end
        R_PPD: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_PREPB);
          add_step(StepFinal, 0, CMD_PREPB, other_group, 0);
        end
        R_RR_RANK, R_WW_RANK, R_RW_RANK, R_WR_RANK: begin
          pd_cmd_e first = rule inside {R_RR_RANK, R_RW_RANK} ? CMD_RD : CMD_WR;
          pd_cmd_e second = rule inside {R_RR_RANK, R_WR_RANK} ? CMD_RD : CMD_WR;
          add_prelude(1);
          add_step(StepCommand, 0, CMD_ACT);
          add_step(StepCommand, 1, CMD_ACT);
          add_step(StepCommand, 0, first, 0, 0, 0, int'(value[T_RCD]));
          add_step(StepFinal, 1, second);
        end
        R_MRD: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_MRW);
          add_step(StepFinal, 0, below(2) == 0 ? CMD_MRR : CMD_ACT);
        end
        R_MRR: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_MRR);
          add_step(StepFinal, 0, below(2) == 0 ? CMD_MRR : CMD_ACT);
        end
        R_XP: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_PDE);
          add_step(StepCommand, 0, CMD_PDX);
          add_step(StepFinal, 0, CMD_ACT);
        end
        R_PD: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_PDE);
          add_step(StepFinal, 0, CMD_PDX);
        end
        R_XS: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_SRE);
          add_step(StepCommand, 0, CMD_SRX);
          add_step(StepFinal, 0, CMD_ACT);
        end
        R_CSL: begin
          add_prelude(0);
          add_step(StepCommand, 0, CMD_SRE);
          add_step(StepFinal, 0, CMD_SRX);
        end
        default: end_directed(0, $sformatf("no recipe for rule %0d", rule));
      endcase
      if (rule inside {R_RR_RANK, R_WW_RANK, R_RW_RANK, R_WR_RANK} && num_ranks < 2) begin
        end_directed(0, "a rank-to-rank rule needs two ranks");
      end
    endfunction

    function int step_rank(step_t step);
      return directed_rank[step.rank_sel];
    endfunction

    function int addr_for(pd_cmd_e cmd);
      case (cmd)
        CMD_ACT: return below(1 << RowWidth);
        CMD_RD, CMD_WR: return below(1 << ColWidth);
        CMD_MRW: return below(1 << 16);
        CMD_MRR: return below(256);
        default: return 0;
      endcase
    endfunction

    // issue a command of the recipe at its earliest time plus delay; 1 when issued
    function bit step_issue(int s, int r, pd_cmd_e cmd, int group, int bank, bit ap, int delay,
                            longint t, ref pd_slot_t slots[MaxSubch][PhasesPerClock]);
      longint ready;
      evaluate(s, r, cmd, group, bank, ap, t);
      ready = earliest_except(-1);
      if (ready == Forever) begin
        retry($sformatf("%s is illegal in the recipe of rule %0d", cmd.name(), directed_rule));
        return 0;
      end
      if (t < later(ready, last_step_time + delay)) return 0;
      issue(s, r, cmd, group, bank, ap, addr_for(cmd), t, slots);
      last_step_time = t;
      return 1;
    endfunction

    function bit directed_step(int s, longint t, ref pd_slot_t slots[MaxSubch][PhasesPerClock]);
      step_t step;
      int r;
      if (step_index >= steps.size()) return 0;
      step = steps[step_index];
      r = step_rank(step);
      if (t - last_step_time > 8 * IntentTimeout && step.kind != StepDebtToLimit &&
          step.kind != StepPullin) begin
        retry($sformatf("rule %0d stalled at step %0d", directed_rule, step_index));
        return 0;
      end
      case (step.kind)
        StepActive: begin
          if (power[s][r] == PowerDown) return step_issue(s, r, CMD_PDX, 0, 0, 0, 0, t, slots);
          if (power[s][r] == PowerSelfRefresh) return step_issue(s, r, CMD_SRX, 0, 0, 0, 0, t, slots);
          step_index++;
          return 0;
        end
        // a PREab even with every bank closed, so a checker that lost track of them knows them again
        StepPrechargeAll: begin
          if (step_issue(s, r, CMD_PREAB, 0, 0, 0, 0, t, slots)) begin
            step_index++;
            return 1;
          end
          return 0;
        end
        StepCloseAll: begin
          if (!any_open(s, r, -1)) begin
            step_index++;
            return 0;
          end
          return step_issue(s, r, CMD_PREAB, 0, 0, 0, 0, t, slots);
        end
        StepRefresh: begin
          // leave room for a long recipe without refreshes
          if (set_known[s][r] && debt_started[s][r] && debt[s][r] < 0) begin
            step_index++;
            return 0;
          end
          return step_issue(s, r, CMD_REFAB, 0, 0, 0, 0, t, slots);
        end
        StepClearSet: begin
          if (step_issue(s, r, CMD_REFAB, 0, 0, 0, 0, t, slots)) begin
            step_index++;
            return 1;
          end
          return 0;
        end
        StepWait: begin
          if (!step_started) begin
            step_started = 1;
            wait_until = t + settle;
          end
          if (t >= wait_until) begin
            step_started = 0;
            step_index++;
          end
          return 0;
        end
        StepCommand: begin
          if (step_issue(s, r, step.cmd, step.group, step.bank, step.ap, step.delay, t, slots)) begin
            step_index++;
            return 1;
          end
          return 0;
        end
        StepRaa: begin
          int target = int'(value[T_RAAMMT]) - (directed_inject ? 0 : 1);
          if (bank_open[s][r][0][0]) return step_issue(s, r, CMD_PREPB, 0, 0, 0, 0, t, slots);
          if (bank_raa[s][r][0][0] < target) return step_issue(s, r, CMD_ACT, 0, 0, 0, 0, t, slots);
          if (bank_raa[s][r][0][0] > target) begin
            retry("activation count already past the target");
            return 0;
          end
          step_index++;
          return 0;
        end
        StepPullin: begin
          int target = directed_inject ? -int'(value[T_REF_PULLIN]) : 1 - int'(value[T_REF_PULLIN]);
          if (!debt_started[s][r] || debt[s][r] > target) begin
            return step_issue(s, r, CMD_REFAB, 0, 0, 0, 0, t, slots);
          end
          if (debt[s][r] == target) step_index++;
          return 0;
        end
        StepDebtToLimit: begin
          if (debt[s][r] == value[T_REF_POSTPONE]) step_index++;
          return 0;
        end
        StepFinal: return final_step(s, r, step, t, slots);
        default: return 0;
      endcase
    endfunction

    function bit final_step(int s, int r, step_t step, longint t,
                            ref pd_slot_t slots[MaxSubch][PhasesPerClock]);
      int rule = directed_rule;
      longint others;
      longint first_time;
      evaluate(s, r, step.cmd, step.group, step.bank, step.ap, t);

      if (rule == R_REF_POSTPONE) begin
        if (target_time == Never) begin
          target_time = next_rise[s][r] + (directed_inject ? 1 : 0);
          postpone_expected = directed_inject;
        end
        if (t < target_time) return 0;
        others = earliest_except(-1);
        if (t != target_time || others > t) begin
          retry("refresh could not be issued at the deadline");
          return 0;
        end
        if (directed_inject && postpone_expected) begin
          retry("the postponed refresh did not reach past the limit");
          return 0;
        end
        if (!directed_inject) begin
          final_first_time = last_refresh[s][r];
          final_measured = value[T_REF_POSTPONE];
          final_programmed = value[T_REF_POSTPONE];
        end
        finish_final(s, r, step, t, slots);
        return 1;
      end

      if (rule <= R_RAA_MMT) begin
        // legality and count rules: issue once every timing rule is met
        others = earliest_except(directed_inject ? rule : -1);
        if (others == Forever) begin
          retry($sformatf("rule %0d: the checked command breaks another legality rule", rule));
          return 0;
        end
        if (directed_inject && !illegal[rule] && rule != R_REF_PULLIN) begin
          retry($sformatf("rule %0d: the recipe did not make the command illegal", rule));
          return 0;
        end
        if (rule == R_REF_PULLIN) begin
          if (t < others) return 0;
          if (debt[s][r] != (directed_inject ? -value[T_REF_PULLIN] : 1 - value[T_REF_PULLIN])) begin
            retry("refresh debt moved before the pulled-in refresh");
            return 0;
          end
          final_first_time = last_refresh[s][r];
          final_measured = 1 - debt[s][r];
          final_programmed = value[T_REF_PULLIN];
        end else begin
          if (t < others) return 0;
          final_first_time = rule == R_RAA_MMT ? bank_act[s][r][step.group][step.bank] : Never;
          final_measured = rule == R_RAA_MMT ? bank_raa[s][r][step.group][step.bank] + 1 : 0;
          final_programmed = rule == R_RAA_MMT ? value[T_RAAMMT] : 0;
        end
        finish_final(s, r, step, t, slots);
        return 1;
      end

      // timing rules: exactly at the limit, or one CK short of it
      if (target_time == Never) begin
        target_time = need[rule] - (directed_inject ? 1 : 0);
        if (need[rule] == Never || target_time < t) begin
          retry($sformatf("rule %0d: its limit had passed when the checked command was due", rule));
          return 0;
        end
      end
      others = earliest_except(rule);
      if (others > target_time) begin
        retry($sformatf("rule %0d is not the only binding rule (others need %0d, target %0d)", rule,
                        others, target_time));
        return 0;
      end
      if (t < target_time) return 0;
      if (t > target_time) begin
        retry($sformatf("rule %0d: the CK at its limit was taken", rule));
        return 0;
      end
      first_time = need[rule] - programmed_of(rule, s, r, step);
      final_first_time = first_time;
      final_programmed = programmed_of(rule, s, r, step);
      final_measured = t - first_time;
      finish_final(s, r, step, t, slots);
      return 1;
    endfunction

    function longint programmed_of(int rule, int s, int r, step_t step);
      case (rule)
        R_RFC: return value[T_RFC];
        R_RFCSB: return value[T_RFCSB];
        R_REFSBRD: return value[T_REFSBRD];
        R_RFM: return value[T_RFM];
        R_RFMSB: return value[T_RFMSB];
        R_RC: return value[T_RC];
        R_RAS: return value[T_RAS];
        R_RP: return value[T_RP];
        R_RP_AP: return value[T_RP] + (bank_closer[s][r][step.group][step.bank] == CMD_RD ?
                                       value[T_RTP] : value[T_WRPRE]);
        R_RCD: return value[T_RCD];
        R_RTP: return value[T_RTP];
        R_WRPRE: return value[T_WRPRE];
        R_CCD_L: return value[T_CCD_L];
        R_CCD_L_WR: return value[T_CCD_L_WR];
        R_RRD_L: return value[T_RRD_L];
        R_WTR_L: return value[T_WTR_L];
        R_CCD_S: return value[T_CCD_S];
        R_CCD_S_WR: return value[T_CCD_S_WR];
        R_RRD_S: return value[T_RRD_S];
        R_WTR_S: return value[T_WTR_S];
        R_RTW: return value[T_RTW];
        R_FAW: return value[T_FAW];
        R_PPD: return value[T_PPD];
        R_RR_RANK: return value[T_RR_RANK];
        R_WW_RANK: return value[T_WW_RANK];
        R_RW_RANK: return value[T_RW_RANK];
        R_WR_RANK: return value[T_WR_RANK];
        R_MRD: return value[T_MRD];
        R_MRR: return value[T_MRR];
        R_XP: return value[T_XP];
        R_PD: return value[T_PD];
        R_XS: return value[T_XS];
        R_CSL: return value[T_CSL];
        default: return 0;
      endcase
    endfunction

    function void finish_final(int s, int r, step_t step, longint t,
                               ref pd_slot_t slots[MaxSubch][PhasesPerClock]);
      if (!(directed_rule == R_REF_POSTPONE && directed_inject)) final_time = t;
      final_rank = r;
      final_group = step.group;
      final_bank = step.bank;
      final_cmd = step.cmd;
      issue(s, r, step.cmd, step.group, step.bank, step.ap, addr_for(step.cmd), t, slots);
      last_step_time = t;
      end_directed(1, "");
    endfunction

  endclass

endpackage
