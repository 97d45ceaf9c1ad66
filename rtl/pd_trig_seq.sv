module pd_trig_seq #(
    parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    // records of the step in the order they are taken
    input logic [Cfg.NumSubch*pd_pkg::NumLanes-1:0] pos_valid_i,
    input pd_pkg::pd_itime_t [Cfg.NumSubch*pd_pkg::NumLanes-1:0] pos_itime_i,
    input pd_pkg::pd_ts_t [Cfg.NumSubch*pd_pkg::NumLanes-1:0] pos_ts_i,
    input pd_pkg::pd_subch_t [Cfg.NumSubch*pd_pkg::NumLanes-1:0] pos_subch_i,
    input logic [Cfg.NumSubch*pd_pkg::NumLanes-1:0][Cfg.TrigComparators-1:0] pos_hits_i,
    input logic [Cfg.NumSubch*pd_pkg::NumLanes-1:0][pd_trig_pkg::NumCross-1:0] pos_cross_i,
    input logic [Cfg.NumSubch*pd_pkg::NumLanes-1:0][Cfg.NumSubch*pd_pkg::NumLanes-1:0] pos_src_i,
    // the same records in lane order
    input logic [Cfg.NumSubch*pd_pkg::NumLanes-1:0] lane_valid_i,
    input pd_pkg::pd_itime_t [Cfg.NumSubch*pd_pkg::NumLanes-1:0] lane_itime_i,
    input pd_pkg::pd_viol_t [Cfg.NumSubch-1:0][pd_pkg::NumLanes:0] viol_i,
    // the step itself
    input logic step_arm_i,
    input logic step_ext_i,
    input pd_pkg::pd_itime_t slot_itime_i,
    input pd_pkg::pd_ts_t slot_ts_i,
    input pd_pkg::pd_itime_t lower_i,
    // settings
    input pd_trig_pkg::pd_trig_state_cfg_t [Cfg.TrigStates-1:0] state_cfg_i,
    input pd_trig_pkg::pd_trig_common_t common_i,
    // results
    output logic trig_o,
    output pd_pkg::pd_rec_t rec_o,
    output pd_pkg::pd_itime_t bound_o,
    output pd_trig_pkg::pd_trig_state_t state_o,
    output logic [pd_trig_pkg::NumCounters-1:0][pd_trig_pkg::CounterWidth-1:0] counter_o,
    output logic [7:0] fires_inc_o,
    output logic [7:0] lost_inc_o
);

  import pd_pkg::*;
  import pd_trig_pkg::*;

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned NumRec = NumSubch * NumLanes;
  localparam int unsigned NumPos = NumRec + 1;
  localparam int unsigned Slot = NumRec;
  localparam int unsigned NumStates = Cfg.TrigStates;
  localparam int unsigned NumCmp = Cfg.TrigComparators;
  localparam int unsigned PosWidth = $clog2(NumPos + 1);
  localparam int unsigned ThrWidth = OccWidth + 1;
  localparam int unsigned TrigBytes = 16;
  localparam int unsigned NumEvents = NumLanes + 1;
  // An event and a lane of its subchannel that meet here lie far less than
  // 2^16 CK apart, so the low bits of internal time tell them apart.
  localparam int unsigned MatchWidth = 16;

  typedef logic [PosWidth-1:0] pos_count_t;
  typedef logic [ThrWidth-1:0] thr_t;

  // target as entered, state 0 for a target the build lacks
  function automatic pd_trig_state_t entered(pd_trig_state_t target);
    return (int'(target) < NumStates) ? target : '0;
  endfunction

  // a time-driven report has no later command
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic is_command_event(pd_viol_t event_in);
    return event_in.valid && event_in.rule != R_REF_POSTPONE;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic thr_t occurrences(logic [OccWidth-1:0] count);
    return (count == '0) ? thr_t'(1) : thr_t'(count);
  endfunction

  // stage d: conditions of every state on every record and the clock slot
  logic       [     NumRec-1:0][  NumViolSel-1:0]                  viol_hit;
  logic       [NumCounters-1:0]                                    counter_ge;
  logic       [     NumPos-1:0][   MaxStates-1:0][NumBranches-1:0] cond;
  pos_count_t [     NumPos-1:0][   MaxStates-1:0][NumBranches-1:0] prefix;
  logic       [     NumRec-1:0][ NumCounters-1:0]                  counter_hit;
  logic       [NumCounters-1:0][CounterWidth-1:0]                  counter_q;

  // violation events met with the lanes of their subchannel
  logic       [     NumRec-1:0][   NumEvents-1:0]                  viol_match;
  logic       [     NumRec-1:0][  NumViolSel-1:0]                  lane_viol;

  always_comb begin
    for (int rec = 0; rec < NumRec; rec++) begin
      lane_viol[rec] = '0;
      for (int index = 0; index < NumEvents; index++) begin
        // verilator lint_off UNUSEDSIGNAL
        pd_viol_t event_in;
        // verilator lint_on UNUSEDSIGNAL
        event_in = viol_i[rec/NumLanes][index];
        viol_match[rec][index] = lane_valid_i[rec] && is_command_event(event_in) &&
            event_in.second_itime[MatchWidth-1:0] == lane_itime_i[rec][MatchWidth-1:0];
        for (int sel = 0; sel < NumViolSel; sel++) begin
          if (viol_match[rec][index] &&
              |((event_in.others | (pd_rule_mask_t'(1) << event_in.rule)) &
                common_i.viol_sel[sel])) begin
            lane_viol[rec][sel] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int pos = 0; pos < NumRec; pos++) begin
      for (int sel = 0; sel < NumViolSel; sel++) begin
        viol_hit[pos][sel] = 1'b0;
        for (int rec = 0; rec < NumRec; rec++) begin
          viol_hit[pos][sel] |= pos_src_i[pos][rec] && lane_viol[rec][sel];
        end
      end
      for (int counter = 0; counter < NumCounters; counter++) begin
        counter_hit[pos][counter] = pos_valid_i[pos] &&
            hit_of(MaxComparators'(pos_hits_i[pos]), common_i.counter[counter].cmp);
      end
    end
    for (int counter = 0; counter < NumCounters; counter++) begin
      counter_ge[counter] = counter_q[counter] >= common_i.counter[counter].threshold;
    end
  end

  // states the build lacks hold no condition, so any state index reads zero
  always_comb begin
    cond   = '0;
    prefix = '0;
    for (int state = 0; state < NumStates; state++) begin
      for (int branch = 0; branch < NumBranches; branch++) begin
        pd_trig_cond_t term;
        logic          step_part;
        pos_count_t    running;
        term = state_cfg_i[state].branch[branch].cond;
        step_part = (!term.use_cnt || counter_ge[term.cnt_sel]) && (!term.use_ext || step_ext_i);
        for (int pos = 0; pos < NumRec; pos++) begin
          cond[pos][state][branch] = is_record_cond(term) && pos_valid_i[pos] && step_part &&
              (!term.use_cmp || |(pos_hits_i[pos] & state_cfg_i[state].branch[branch].select[
                                  NumCmp-1:0])) && (!term.use_viol || viol_hit[pos][term.viol_sel])
              && (!term.use_cross || pos_cross_i[pos][term.cross_sel]);
        end
        cond[Slot][state][branch] = !is_record_cond(term) && is_enabled(term) && step_part;
        running = '0;
        for (int pos = 0; pos < NumPos; pos++) begin
          running = running + pos_count_t'(cond[pos][state][branch]);
          prefix[pos][state][branch] = running;
        end
      end
    end
  end

  logic       [NumPos-1:0][  MaxStates-1:0][NumBranches-1:0] e_cond_q;
  pos_count_t [NumPos-1:0][  MaxStates-1:0][NumBranches-1:0] e_prefix_q;
  logic                                                      e_arm_q;
  pd_itime_t  [NumRec-1:0]                                   e_itime_q;
  pd_ts_t     [NumRec-1:0]                                   e_ts_q;
  pd_subch_t  [NumRec-1:0]                                   e_subch_q;
  logic       [NumRec-1:0][NumCounters-1:0]                  e_counter_hit_q;
  pd_itime_t                                                 e_slot_itime_q;
  pd_ts_t                                                    e_slot_ts_q;
  pd_itime_t                                                 e_lower_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_arm_q   <= 1'b0;
      e_lower_q <= '0;
    end else begin
      e_arm_q   <= step_arm_i;
      e_lower_q <= lower_i;
    end
  end

  always_ff @(posedge clk_i) begin
    e_cond_q        <= cond;
    e_prefix_q      <= prefix;
    e_itime_q       <= pos_itime_i;
    e_ts_q          <= pos_ts_i;
    e_subch_q       <= pos_subch_i;
    e_counter_hit_q <= counter_hit;
    e_slot_itime_q  <= slot_itime_i;
    e_slot_ts_q     <= slot_ts_i;
  end

  // stage e: the loop, one state selection per record and then the clock slot
  // per-state tables, registered because the settings hold while armed
  localparam int unsigned NarrowWidth = PosWidth + 1;
  localparam int unsigned NumTakes = NumBranches + 1;

  typedef logic [NarrowWidth-1:0] narrow_t;

  pd_trig_state_t  [MaxStates-1:0][    NumTakes-1:0] next_q;
  pd_trig_action_t [MaxStates-1:0][    NumTakes-1:0] action_q;
  thr_t            [MaxStates-1:0][ NumBranches-1:0] occ_q;
  logic            [MaxStates-1:0][TimeoutWidth-1:0] timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q    <= '0;
      action_q  <= '0;
      occ_q     <= '0;
      timeout_q <= '0;
    end else begin
      for (int state = 0; state < NumStates; state++) begin
        for (int branch = 0; branch < NumBranches; branch++) begin
          next_q[state][branch]   <= entered(state_cfg_i[state].branch[branch].action.target);
          action_q[state][branch] <= state_cfg_i[state].branch[branch].action;
          occ_q[state][branch]    <= occurrences(state_cfg_i[state].branch[branch].count);
        end
        next_q[state][NumBranches]   <= entered(state_cfg_i[state].timeout_action.target);
        action_q[state][NumBranches] <= state_cfg_i[state].timeout_action;
        timeout_q[state]             <= state_cfg_i[state].timeout;
      end
    end
  end

  // Thresholds in the chain are prefix counts of this step, saturated, so the
  // loop compares a few bits. Remaining counts are rebuilt after the chain.
  function automatic narrow_t narrow(thr_t value);
    return (value > thr_t'(NumPos)) ? '1 : narrow_t'(value);
  endfunction

  narrow_t [NumPos-1:0][MaxStates-1:0][NumBranches-1:0] thr_after;
  thr_t    [NumPos-1:0][MaxStates-1:0][NumBranches-1:0] remain_after;

  always_comb begin
    thr_after    = '0;
    remain_after = '0;
    for (int pos = 0; pos < NumPos; pos++) begin
      for (int state = 0; state < NumStates; state++) begin
        for (int branch = 0; branch < NumBranches; branch++) begin
          thr_after[pos][state][branch] =
              narrow(occ_q[state][branch] + thr_t'(e_prefix_q[pos][state][branch]));
          remain_after[pos][state][branch] = occ_q[state][branch] -
              thr_t'(e_prefix_q[Slot][state][branch]) + thr_t'(e_prefix_q[pos][state][branch]);
        end
      end
    end
  end

  pd_trig_state_t                                                                 state_q;
  thr_t           [ NumBranches-1:0]                                              remain_q;
  logic           [TimeoutWidth-1:0]                                              timer_q;
  logic                                                                           armed_q;

  logic                                                                           first;
  pd_trig_state_t                                                                 state_d;
  thr_t           [ NumBranches-1:0]                                              remain_d;
  logic           [TimeoutWidth-1:0]                                              timer_d;
  logic                                                                           reload_q;
  logic                                                                           reload_d;
  logic           [      NumPos-1:0][          1:0]                               take_code;
  pd_trig_state_t [      NumPos-1:0]                                              take_from;
  logic                                                                           fire_any;

  // Every state entered within the step has its threshold fixed by where it
  // was entered, so the first exit of each such node is found before the
  // walk. A node's exits are also composed with the exit of the node it
  // enters at the next position, so the walk from the carried state reaches
  // the end of the step in half as many levels as there are positions.
  logic           [      NumPos-1:0][   NumPos-1:0][MaxStates-1:0]                node_exit;
  logic           [      NumPos-1:0][   NumPos-1:0][MaxStates-1:0]                node_branch1;
  pd_trig_state_t [      NumPos-1:0][   NumPos-1:0][MaxStates-1:0]                node_target;
  logic           [      NumPos-1:0][   NumPos-1:0][MaxStates-1:0][MaxStates-1:0] node_go;
  logic           [      NumPos-1:0][MaxStates-1:0]                               node_stays;

  always_comb begin
    node_exit    = '0;
    node_branch1 = '0;
    node_target  = '0;
    node_stays   = '0;
    for (int entry = 0; entry < NumPos; entry++) begin
      for (int state = 0; state < NumStates; state++) begin
        logic gone;
        gone = 1'b0;
        for (int pos = entry + 1; pos < NumPos; pos++) begin
          logic [NumBranches-1:0] hit;
          for (int branch = 0; branch < NumBranches; branch++) begin
            hit[branch] = e_arm_q && e_cond_q[pos][state][branch] &&
                thr_after[entry][state][branch] == narrow_t'(e_prefix_q[pos][state][branch]);
          end
          node_exit[pos][entry][state]    = !gone && |hit;
          node_branch1[pos][entry][state] = !hit[0];
          node_target[pos][entry][state]  = hit[0] ? next_q[state][0] : next_q[state][1];
          gone                            = gone || |hit;
        end
        node_stays[entry][state] = !gone;
      end
    end
  end

  always_comb begin
    node_go = '0;
    for (int pos = 1; pos < NumPos; pos++) begin
      for (int entry = 0; entry < pos; entry++) begin
        for (int state = 0; state < NumStates; state++) begin
          pd_trig_state_t middle;
          middle = node_target[pos-1][entry][state];
          if (node_exit[pos][entry][state]) begin
            node_go[pos][entry][state][node_target[pos][entry][state]] = 1'b1;
          end
          if (entry < pos - 1 && node_exit[pos-1][entry][state] && node_exit[pos][pos-1][middle])
          begin
            node_go[pos][entry][state][node_target[pos][pos-1][middle]] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    pd_trig_state_t                                                                 start;
    thr_t           [ NumBranches-1:0]                                              start_remain;
    logic           [TimeoutWidth-1:0]                                              timer;
    logic           [      NumPos-1:0]                                              start_exit;
    logic           [      NumPos-1:0]                                              start_branch1;
    pd_trig_state_t [      NumPos-1:0]                                              start_target;
    logic                                                                           start_gone;
    logic           [      NumPos-1:0][MaxStates-1:0]                               start_two;
    logic           [      NumPos-1:0][MaxStates-1:0]                               live;
    logic           [  StateWidth-1:0][   NumPos-1:0][MaxStates-1:0]                state_bits;
    logic           [ NumBranches-1:0][ ThrWidth-1:0][   NumPos-1:0][MaxStates-1:0] remain_bits;
    logic                                                                           timed_out;
    first        = e_arm_q && !armed_q;
    start        = first ? '0 : state_q;
    start_remain = first ? occ_q[0] : remain_q;
    if (first) begin
      timer = timeout_q[0];
    end else if (reload_q) begin
      timer = timeout_q[state_q];
    end else begin
      timer = timer_q;
    end

    // first exit of the state carried in from the last step
    start_gone = 1'b0;
    for (int pos = 0; pos < NumPos; pos++) begin
      logic [NumBranches-1:0] hit;
      for (int branch = 0; branch < NumBranches; branch++) begin
        hit[branch] = e_arm_q && e_cond_q[pos][start][branch] &&
            narrow(start_remain[branch]) == narrow_t'(e_prefix_q[pos][start][branch]);
      end
      start_exit[pos]    = !start_gone && |hit;
      start_branch1[pos] = !hit[0];
      start_target[pos]  = hit[0] ? next_q[start][0] : next_q[start][1];
      start_gone         = start_gone || |hit;
    end

    // the carried state's exits composed with the next position's
    start_two = '0;
    for (int pos = 1; pos < NumPos; pos++) begin
      pd_trig_state_t middle;
      middle = start_target[pos-1];
      if (start_exit[pos-1] && node_exit[pos][pos-1][middle]) begin
        start_two[pos][node_target[pos][pos-1][middle]] = 1'b1;
      end
    end

    // nodes entered after each position, from the nodes two or more positions back
    live = '0;
    for (int pos = 0; pos < NumPos; pos++) begin
      logic [MaxStates-1:0][NumPos-1:0][MaxStates-1:0] go;
      go = '0;
      for (int entry = 0; entry + 1 < pos; entry++) begin
        for (int state = 0; state < NumStates; state++) begin
          for (int target = 0; target < NumStates; target++) begin
            go[target][entry][state] = live[entry][state] && node_go[pos][entry][state][target];
          end
        end
      end
      for (int target = 0; target < NumStates; target++) begin
        live[pos][target] = start_exit[pos] && start_target[pos] == pd_trig_state_t'(target) ||
            start_two[pos][target] || |go[target];
      end
    end

    // the node that takes each position, and the node left after the clock slot
    take_code = '0;
    take_from = '0;
    for (int pos = 0; pos < NumPos; pos++) begin
      logic [NumBranches-1:0][NumPos-1:0][MaxStates-1:0] leave;
      logic [ StateWidth-1:0][NumPos-1:0][MaxStates-1:0] from_bits;
      leave     = '0;
      from_bits = '0;
      for (int entry = 0; entry < pos; entry++) begin
        for (int state = 0; state < NumStates; state++) begin
          pd_trig_state_t code;
          logic           leaves;
          code                   = pd_trig_state_t'(state);
          leaves                 = live[entry][state] && node_exit[pos][entry][state];
          leave[0][entry][state] = leaves && !node_branch1[pos][entry][state];
          leave[1][entry][state] = leaves && node_branch1[pos][entry][state];
          for (int bit_index = 0; bit_index < StateWidth; bit_index++) begin
            from_bits[bit_index][entry][state] = leaves && code[bit_index];
          end
        end
      end
      if (start_exit[pos] && !start_branch1[pos] || |leave[0]) begin
        take_code[pos] = TakeBranch0;
      end else if (start_exit[pos] && start_branch1[pos] || |leave[1]) begin
        take_code[pos] = TakeBranch1;
      end
      for (int bit_index = 0; bit_index < StateWidth; bit_index++) begin
        take_from[pos][bit_index] = start_exit[pos] && start[bit_index] || |from_bits[bit_index];
      end
    end

    state_bits  = '0;
    remain_bits = '0;
    for (int entry = 0; entry < NumPos; entry++) begin
      for (int state = 0; state < NumStates; state++) begin
        pd_trig_state_t code;
        logic           stays;
        code  = pd_trig_state_t'(state);
        stays = live[entry][state] && node_stays[entry][state];
        for (int bit_index = 0; bit_index < StateWidth; bit_index++) begin
          state_bits[bit_index][entry][state] = stays && code[bit_index];
        end
        for (int branch = 0; branch < NumBranches; branch++) begin
          for (int bit_index = 0; bit_index < ThrWidth; bit_index++) begin
            remain_bits[branch][bit_index][entry][state] =
                stays && remain_after[entry][state][branch][bit_index];
          end
        end
      end
    end
    for (int bit_index = 0; bit_index < StateWidth; bit_index++) begin
      state_d[bit_index] = !start_gone && start[bit_index] || |state_bits[bit_index];
    end
    for (int branch = 0; branch < NumBranches; branch++) begin
      thr_t rest;
      rest = start_remain[branch] - thr_t'(e_prefix_q[Slot][start][branch]);
      for (int bit_index = 0; bit_index < ThrWidth; bit_index++) begin
        remain_d[branch][bit_index] = !start_gone && rest[bit_index] ||
            |remain_bits[branch][bit_index];
      end
    end

    // timeout after the clock slot's branches
    timed_out = e_arm_q && !start_gone && timer == TimeoutWidth'(1);
    if (timed_out) begin
      take_code[Slot] = TakeTimeout;
      take_from[Slot] = start;
      state_d         = next_q[start][NumBranches];
      remain_d        = occ_q[next_q[start][NumBranches]];
    end
    // A state entered in this step takes its timeout length at the start of
    // the next one, which keeps the length table off the end of the chain.
    reload_d = timed_out || start_gone;
    if (reload_d || timer == '0) begin
      timer_d = '0;
    end else begin
      timer_d = timer - 1'b1;
    end
  end

  // actions of the taken branches
  pd_trig_action_t [NumPos-1:0] take_action;

  always_comb begin
    fire_any = 1'b0;
    for (int pos = 0; pos < NumPos; pos++) begin
      case (take_code[pos])
        TakeBranch0: take_action[pos] = action_q[take_from[pos]][0];
        TakeBranch1: take_action[pos] = action_q[take_from[pos]][1];
        TakeTimeout: take_action[pos] = action_q[take_from[pos]][NumBranches];
        default: take_action[pos] = '0;
      endcase
      fire_any |= take_action[pos].fire;
    end
  end

  logic                                          trig_q;
  logic                                          f_first_q;
  logic                                          f_arm_q;
  logic            [NumPos-1:0][            1:0] f_code_q;
  pd_trig_state_t  [NumPos-1:0]                  f_from_q;
  pd_trig_action_t [NumPos-1:0]                  f_action_q;
  pd_itime_t       [NumRec-1:0]                  f_itime_q;
  pd_ts_t          [NumRec-1:0]                  f_ts_q;
  pd_subch_t       [NumRec-1:0]                  f_subch_q;
  logic            [NumRec-1:0][NumCounters-1:0] f_counter_hit_q;
  pd_itime_t                                     f_slot_itime_q;
  pd_ts_t                                        f_slot_ts_q;
  pd_itime_t                                     f_lower_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= '0;
      remain_q  <= '0;
      timer_q   <= '0;
      reload_q  <= 1'b0;
      armed_q   <= 1'b0;
      trig_q    <= 1'b0;
      f_first_q <= 1'b0;
      f_arm_q   <= 1'b0;
      f_code_q  <= '0;
      f_lower_q <= '0;
    end else begin
      armed_q   <= e_arm_q;
      trig_q    <= fire_any;
      f_first_q <= first;
      f_arm_q   <= e_arm_q;
      f_code_q  <= take_code;
      f_lower_q <= e_lower_q;
      if (e_arm_q) begin
        state_q  <= state_d;
        remain_q <= remain_d;
        timer_q  <= timer_d;
        reload_q <= reload_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    f_from_q        <= take_from;
    f_action_q      <= take_action;
    f_itime_q       <= e_itime_q;
    f_ts_q          <= e_ts_q;
    f_subch_q       <= e_subch_q;
    f_counter_hit_q <= e_counter_hit_q;
    f_slot_itime_q  <= e_slot_itime_q;
    f_slot_ts_q     <= e_slot_ts_q;
  end

  // stage f: the step's trigger record
  logic    [NumPos-1:0] writes;
  logic    [NumPos-1:0] fires;
  logic    [NumPos-1:0] chosen;
  pd_rec_t              rec_d;
  logic    [       7:0] fire_count;
  logic    [       7:0] write_count;

  always_comb begin
    logic      [NumPos-1:0] first_fire;
    logic      [NumPos-1:0] first_write;
    pd_itime_t              itime;
    pd_ts_t                 ts;
    logic      [       7:0] where;
    for (int pos = 0; pos < NumPos; pos++) begin
      fires[pos]  = f_code_q[pos] != TakeNone && f_action_q[pos].fire;
      writes[pos] = f_code_q[pos] != TakeNone && (f_action_q[pos].fire || f_action_q[pos].record);
    end
    first_fire  = fires & ~(fires - 1'b1);
    first_write = writes & ~(writes - 1'b1);
    chosen      = (fires != '0) ? first_fire : first_write;

    fire_count  = '0;
    write_count = '0;
    for (int pos = 0; pos < NumPos; pos++) begin
      fire_count  = fire_count + 8'(fires[pos]);
      write_count = write_count + 8'(writes[pos]);
    end

    rec_d = '0;
    itime = '0;
    ts    = '0;
    where = '0;
    for (int pos = 0; pos < NumPos; pos++) begin
      if (chosen[pos]) begin
        if (pos == Slot) begin
          itime = f_slot_itime_q;
          ts    = f_slot_ts_q;
          where = 8'h80;
        end else begin
          itime = f_itime_q[pos%NumRec];
          ts    = f_ts_q[pos%NumRec];
          where = {5'd0, f_subch_q[pos%NumRec]};
        end
        rec_d.valid       = 1'b1;
        rec_d.itime       = itime;
        rec_d.ts          = ts;
        rec_d.cls         = CLS_TRIGGER;
        rec_d.len         = 6'(TrigBytes);
        rec_d.data[7:0]   = KIND_TRIGGER;
        rec_d.data[15:8]  = f_action_q[pos].fire ? SourceFire : SourceRecord;
        rec_d.data[23:16] = 8'(f_from_q[pos]);
        rec_d.data[31:24] = 8'(f_code_q[pos] - 2'd1);
        rec_d.data[79:32] = ts[RawTsWidth-1:0];
        rec_d.data[87:80] = 8'(entered(f_action_q[pos].target));
        rec_d.data[95:88] = where;
      end
    end
  end

  // counters
  logic [NumCounters-1:0]                   run_q;
  logic [NumCounters-1:0]                   run_d;
  logic [NumCounters-1:0][CounterWidth-1:0] counter_d;

  always_comb begin
    for (int counter = 0; counter < NumCounters; counter++) begin
      logic                  run;
      logic                  cleared;
      logic [  PosWidth-1:0] added;
      logic [CounterWidth:0] sum;
      run     = f_first_q ? 1'b0 : run_q[counter];
      cleared = f_first_q;
      added   = '0;
      for (int pos = 0; pos < NumPos; pos++) begin
        if (pos < NumRec && run && !common_i.counter[counter].clocks &&
            f_counter_hit_q[pos%NumRec][counter]) begin
          added = added + 1'b1;
        end
        if (f_code_q[pos] != TakeNone) begin
          if (f_action_q[pos].clear[counter]) begin
            cleared = 1'b1;
            added   = '0;
          end
          if (f_action_q[pos].stop[counter]) begin
            run = 1'b0;
          end else if (f_action_q[pos].start[counter]) begin
            run = 1'b1;
          end
        end
      end
      if (run && common_i.counter[counter].clocks) begin
        added = added + 1'b1;
      end
      sum = (cleared ? '0 : {1'b0, counter_q[counter]}) + (CounterWidth + 1)'(added);
      counter_d[counter] = sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
      run_d[counter] = run;
    end
  end

  pd_rec_t rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q       <= '0;
      run_q       <= '0;
      counter_q   <= '0;
      fires_inc_o <= '0;
      lost_inc_o  <= '0;
    end else begin
      rec_q       <= rec_d;
      fires_inc_o <= fire_count;
      lost_inc_o  <= write_count - 8'(writes != '0);
      if (f_arm_q) begin
        run_q     <= run_d;
        counter_q <= counter_d;
      end
    end
  end

  // cross terms are applied by the comparators
  logic unused_cross;
  assign unused_cross = ^common_i.cross_terms;

  assign trig_o       = trig_q;
  assign rec_o        = rec_q;
  assign bound_o      = (f_slot_itime_q < f_lower_q) ? f_slot_itime_q : f_lower_q;
  assign state_o      = state_q;
  assign counter_o    = counter_q;

`ifndef SYNTHESIS
  // highest internal time of each subchannel's records in earlier steps
  logic      [NumSubch-1:0] seen_q;
  pd_itime_t [NumSubch-1:0] last_itime_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= '0;
      last_itime_q <= '0;
    end else begin
      for (int rec = 0; rec < NumRec; rec++) begin
        if (lane_valid_i[rec]) begin
          seen_q[rec/NumLanes]       <= 1'b1;
          last_itime_q[rec/NumLanes] <= lane_itime_i[rec];
        end
      end
    end
  end

  for (genvar subch = 0; subch < NumSubch; subch++) begin : g_viol_checks
    for (genvar index = 0; index < NumEvents; index++) begin : g_event
      logic                     command;
      logic                     late;
      pd_itime_t                itime;
      logic      [NumLanes-1:0] found;
      logic      [NumLanes-1:0] exact;
      assign command = is_command_event(viol_i[subch][index]);
      assign itime   = viol_i[subch][index].second_itime;
      assign late    = seen_q[subch] && itime <= last_itime_q[subch];
      for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
        assign found[lane] = viol_match[subch*NumLanes+lane][index];
        assign exact[lane]   = lane_valid_i[subch*NumLanes+lane] &&
            lane_itime_i[subch*NumLanes+lane] == itime;
      end

      // an event that the checker did not hold back meets exactly one record
      ap_viol_matches_record :
      assert property (@(posedge clk_i) disable iff (!rst_ni) command && !late |-> $onehot(found));

      ap_viol_match_exact :
      assert property (@(posedge clk_i) disable iff (!rst_ni) command |-> found == exact);

      ap_viol_late_unmatched :
      assert property (@(posedge clk_i) disable iff (!rst_ni) late |-> found == '0);

      cp_viol_late :
      cover property (@(posedge clk_i) disable iff (!rst_ni) command && late);
    end
  end

  ap_one_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(chosen));

  ap_record_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_q.valid |-> rec_q.cls == CLS_TRIGGER && rec_q.data[7:0] == KIND_TRIGGER);

  ap_bound_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_q.valid |-> rec_q.itime >= $past(
      bound_o
  ));

  ap_state_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(state_q) < NumStates);
`endif

endmodule
