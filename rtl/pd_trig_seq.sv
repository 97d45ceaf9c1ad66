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
    input pd_pkg::pd_itime_t bound_i,
    input pd_pkg::pd_itime_t next_bound_i,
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
  localparam int unsigned ResultWidth = 5 * PosWidth + StateWidth + 2;
  localparam int unsigned ExitWidth = PosWidth + 2;
  localparam int unsigned TrigBytes = 16;
  localparam int unsigned NumEvents = NumLanes + 1;
  // An event and a lane of its subchannel that meet here lie far less than
  // 2^16 CK apart, so the low bits of internal time tell them apart.
  localparam int unsigned MatchWidth = 16;
  // steps between the condition stage and the step's trigger record
  localparam int unsigned Depth = 7;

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

  function automatic pos_count_t needed_of(thr_t count);
    return (count > thr_t'(NumPos)) ? pos_count_t'(NumPos) : pos_count_t'(count);
  endfunction

  // stage d: conditions of every state on every record and the clock slot
  logic [     NumRec-1:0][  NumViolSel-1:0]                  viol_hit;
  logic [     NumPos-1:0][   MaxStates-1:0][NumBranches-1:0] cond;
  logic [     NumRec-1:0][ NumCounters-1:0]                  counter_hit;
  logic [NumCounters-1:0][CounterWidth-1:0]                  counter_q;

  // violation events met with the lanes of their subchannel
  logic [     NumRec-1:0][   NumEvents-1:0]                  viol_match;
  logic [     NumRec-1:0][  NumViolSel-1:0]                  lane_viol;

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
  end

  // The counter factor is left out here and applied to the table's first
  // exits, a clock later. States the build lacks hold no condition.
  always_comb begin
    cond = '0;
    for (int state = 0; state < NumStates; state++) begin
      for (int branch = 0; branch < NumBranches; branch++) begin
        pd_trig_cond_t term;
        logic          step_part;
        term = state_cfg_i[state].branch[branch].cond;
        step_part = !term.use_ext || step_ext_i;
        for (int pos = 0; pos < NumRec; pos++) begin
          cond[pos][state][branch] = is_record_cond(term) && pos_valid_i[pos] && step_part &&
              (!term.use_cmp || |(pos_hits_i[pos] & state_cfg_i[state].branch[branch].select[
                                  NumCmp-1:0])) && (!term.use_viol || viol_hit[pos][term.viol_sel])
              && (!term.use_cross || pos_cross_i[pos][term.cross_sel]);
        end
        cond[Slot][state][branch] = !is_record_cond(term) && is_enabled(term) && step_part;
      end
    end
  end

  // the step's arming and records on their way to the trigger record
  typedef struct packed {
    pd_itime_t [NumRec-1:0]             itime;
    pd_ts_t [NumRec-1:0]                ts;
    pd_subch_t [NumRec-1:0]             subch;
    logic [NumRec-1:0][NumCounters-1:0] counter_hit;
    pd_itime_t                          slot_itime;
    pd_ts_t                             slot_ts;
    pd_itime_t                          bound;
  } side_t;

  logic  [Depth:1] arm_q;
  logic  [Depth:1] first_q;
  side_t           side_in;
  side_t [Depth:1] side_q;

  always_comb begin
    side_in.itime       = pos_itime_i;
    side_in.ts          = pos_ts_i;
    side_in.subch       = pos_subch_i;
    side_in.counter_hit = counter_hit;
    side_in.slot_itime  = slot_itime_i;
    side_in.slot_ts     = slot_ts_i;
    side_in.bound       = bound_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q   <= '0;
      first_q <= '0;
    end else begin
      arm_q   <= {arm_q[Depth-1:1], step_arm_i};
      first_q <= {first_q[Depth-1:1], step_arm_i && !arm_q[1]};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q <= {side_q[Depth-1:1], side_in};
  end

  logic [NumPos-1:0][MaxStates-1:0][NumBranches-1:0] cond_q;

  always_ff @(posedge clk_i) begin
    cond_q <= cond;
  end

  // stage t1: running counts of the conditions, by a prefix sum of
  // log2(NumPos) levels
  pos_count_t [NumPos-1:0][MaxStates-1:0][NumBranches-1:0] prefix;

  always_comb begin
    for (int state = 0; state < MaxStates; state++) begin
      for (int branch = 0; branch < NumBranches; branch++) begin
        pos_count_t [NumPos-1:0] sum;
        for (int pos = 0; pos < NumPos; pos++) begin
          sum[pos] = pos_count_t'(cond_q[pos][state][branch]);
        end
        for (int span = 1; span < NumPos; span = 2 * span) begin
          for (int pos = NumPos - 1; pos >= span; pos--) begin
            sum[pos] = sum[pos] + sum[pos-span];
          end
        end
        for (int pos = 0; pos < NumPos; pos++) begin
          prefix[pos][state][branch] = sum[pos];
        end
      end
    end
  end

  // per-state tables, registered because the settings hold while armed
  localparam int unsigned NumTakes = NumBranches + 1;

  pd_trig_state_t  [  MaxStates-1:0][    NumTakes-1:0]                next_q;
  logic            [  MaxStates-1:0][    NumTakes-1:0][MaxStates-1:0] next_hot_q;
  pd_trig_action_t [  MaxStates-1:0][    NumTakes-1:0]                action_q;
  logic            [  MaxStates-1:0][    NumTakes-1:0]                fire_q;
  logic            [  MaxStates-1:0][    NumTakes-1:0]                write_q;
  thr_t            [  MaxStates-1:0][ NumBranches-1:0]                occ_q;
  logic            [  MaxStates-1:0][ NumBranches-1:0][   PosWidth:0] occ_table_q;
  pos_count_t      [NumBranches-1:0]                                  load_needed_q;
  pos_count_t      [  MaxStates-1:0][ NumBranches-1:0]                timeout_needed_q;
  logic            [  MaxStates-1:0][TimeoutWidth-1:0]                timeout_q;
  logic            [NumCounters-1:0]                                  clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q           <= '0;
      next_hot_q       <= '0;
      action_q         <= '0;
      fire_q           <= '0;
      write_q          <= '0;
      occ_q            <= '0;
      occ_table_q      <= '0;
      load_needed_q    <= '0;
      timeout_needed_q <= '0;
      timeout_q        <= '0;
      clocks_q         <= '0;
    end else begin
      for (int counter = 0; counter < NumCounters; counter++) begin
        clocks_q[counter] <= common_i.counter[counter].clocks;
      end
      for (int state = 0; state < NumStates; state++) begin
        for (int take = 0; take < NumTakes; take++) begin
          pd_trig_action_t action;
          action = (take < NumBranches) ? state_cfg_i[state].branch[take%NumBranches].action :
              state_cfg_i[state].timeout_action;
          next_q[state][take] <= entered(action.target);
          next_hot_q[state][take] <= MaxStates'(1) << entered(action.target);
          action_q[state][take] <= action;
          fire_q[state][take] <= action.fire;
          write_q[state][take] <= action.fire || action.record;
        end
        for (int branch = 0; branch < NumBranches; branch++) begin
          thr_t count;
          thr_t timeout_count;
          count = occurrences(state_cfg_i[state].branch[branch].count);
          timeout_count = occurrences(
              state_cfg_i[entered(state_cfg_i[state].timeout_action.target)].branch[branch].count);
          occ_q[state][branch] <= count;
          // saturated where a step can no longer tell the difference
          occ_table_q[state][branch]    <= (count > thr_t'(2 * NumPos - 1)) ?
              (PosWidth + 1)'(2 * NumPos - 1) : (PosWidth + 1)'(count);
          if (state == 0) begin
            load_needed_q[branch] <= needed_of(count);
          end
          timeout_needed_q[state][branch] <= needed_of(timeout_count);
        end
        timeout_q[state] <= state_cfg_i[state].timeout;
      end
    end
  end

  // stage t1: counter factor, from the counters after step n - 7
  logic [NumCounters-1:0]                  counter_ge;
  logic [  MaxStates-1:0][NumBranches-1:0] counter_ok;
  logic                                    counter_fresh;

  always_comb begin
    // arming clears what the counter factor sees until the first armed step
    // has been counted
    counter_fresh = 1'b0;
    for (int stage = 1; stage <= Depth; stage++) begin
      counter_fresh |= first_q[stage];
    end
    for (int counter = 0; counter < NumCounters; counter++) begin
      counter_ge[counter] = (counter_fresh ? '0 : counter_q[counter]) >=
          common_i.counter[counter].threshold;
    end
    counter_ok = '0;
    for (int state = 0; state < NumStates; state++) begin
      for (int branch = 0; branch < NumBranches; branch++) begin
        counter_ok[state][branch] = !state_cfg_i[state].branch[branch].cond.use_cnt ||
            counter_ge[state_cfg_i[state].branch[branch].cond.cnt_sel];
      end
    end
  end

  // stages t1 to t3: the end-of-step result of every entry
  logic [NumPos-1:0][MaxStates-1:0][ResultWidth-1:0] result;
  logic [NumPos-1:0][MaxStates-1:0][  ExitWidth-1:0] first_exit;

  pd_trig_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i       (clk_i),
      .cond_i      (cond_q),
      .prefix_i    (prefix),
      .counter_ok_i(counter_ok),
      .occ_i       (occ_table_q),
      .next_i      (next_hot_q),
      .fire_i      (fire_q),
      .write_i     (write_q),
      .result_o    (result),
      .exit_o      (first_exit)
  );

  // the loop's own copy of the conditions, with the counter factor
  localparam int unsigned TableStages = 3;

  logic       [TableStages:1][NumPos-1:0][MaxStates-1:0][NumBranches-1:0] loop_cond_q;
  pos_count_t [TableStages:1][NumPos-1:0][MaxStates-1:0][NumBranches-1:0] loop_prefix_q;

  always_ff @(posedge clk_i) begin
    for (int pos = 0; pos < NumPos; pos++) begin
      for (int state = 0; state < MaxStates; state++) begin
        for (int branch = 0; branch < NumBranches; branch++) begin
          loop_cond_q[1][pos][state][branch] <= cond_q[pos][state][branch] &&
              counter_ok[state][branch];
          loop_prefix_q[1][pos][state][branch] <= counter_ok[state][branch] ?
              prefix[pos][state][branch] : '0;
        end
      end
    end
    for (int stage = 2; stage <= TableStages; stage++) begin
      loop_cond_q[stage]   <= loop_cond_q[stage-1];
      loop_prefix_q[stage] <= loop_prefix_q[stage-1];
    end
  end

  localparam int unsigned LoopStage = TableStages + 1;

  // stage t1: the first position where any state's branch may write, from
  // the conditions alone, bounds the step's record before the loop knows
  // its path. The counter factor and the carried counts only remove writes.
  logic      [NumPos-1:0] may_write_at;
  pd_itime_t              early_itime;

  always_comb begin
    for (int pos = 0; pos < NumPos; pos++) begin
      may_write_at[pos] = 1'b0;
      for (int state = 0; state < NumStates; state++) begin
        for (int branch = 0; branch < NumBranches; branch++) begin
          may_write_at[pos] |= cond_q[pos][state][branch] && write_q[state][branch];
        end
        if (pos == Slot) begin
          may_write_at[pos] |= write_q[state][NumBranches];
        end
      end
    end
    early_itime = side_q[1].slot_itime;
    for (int pos = NumRec - 1; pos >= 0; pos--) begin
      if (may_write_at[pos]) begin
        early_itime = side_q[1].itime[pos];
      end
    end
  end

  logic      [LoopStage:2] early_any_q;
  pd_itime_t [LoopStage:2] early_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_any_q <= '0;
    end else begin
      early_any_q[2] <= arm_q[1] && may_write_at != '0;
      for (int stage = 3; stage <= LoopStage; stage++) begin
        early_any_q[stage] <= early_any_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    early_q[2] <= early_itime;
    for (int stage = 3; stage <= LoopStage; stage++) begin
      early_q[stage] <= early_q[stage-1];
    end
  end

  // stage l: the loop

  logic                             loop_trig;
  logic                             loop_armed;
  logic                             loop_writes;
  logic                             loop_writes_next;
  pos_count_t                       loop_first_write;
  pd_trig_state_t                   loop_start;
  pd_trig_state_t [NumBranches-1:0] loop_start_next;
  logic           [     NumPos-1:0] loop_exit_at;
  logic                             loop_exit_branch;
  logic                             loop_timed_out;

  pd_trig_loop #(
      .Cfg(Cfg)
  ) u_loop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .arm_i           (arm_q[LoopStage]),
      .load_i          (first_q[LoopStage-1]),
      .cond_i          (loop_cond_q[TableStages]),
      .prefix_i        (loop_prefix_q[TableStages]),
      .result_i        (result),
      .occ_i           (occ_q),
      .load_needed_i   (load_needed_q),
      .timeout_needed_i(timeout_needed_q),
      .next_i          (next_q),
      .fire_i          (fire_q),
      .write_i         (write_q),
      .timeout_i       (timeout_q),
      .state_o         (state_o),
      .trig_o          (loop_trig),
      .armed_o         (loop_armed),
      .writes_o        (loop_writes),
      .writes_next_o   (loop_writes_next),
      .first_write_o   (loop_first_write),
      .start_o         (loop_start),
      .start_next_o    (loop_start_next),
      .exit_at_o       (loop_exit_at),
      .exit_branch_o   (loop_exit_branch),
      .timed_out_o     (loop_timed_out)
  );

  assign trig_o = loop_trig;

  // stages p1 and p2: the branches taken at every position
  logic           [NumPos-1:0][1:0] take_code;
  pd_trig_state_t [NumPos-1:0]      take_from;

  pd_trig_path #(
      .Cfg(Cfg)
  ) u_path (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .armed_i      (loop_armed),
      .start_i      (loop_start),
      .start_next_i (loop_start_next),
      .exit_at_i    (loop_exit_at),
      .exit_branch_i(loop_exit_branch),
      .timed_out_i  (loop_timed_out),
      .exit_i       (first_exit),
      .next_i       (next_hot_q),
      .take_code_o  (take_code),
      .take_from_o  (take_from)
  );

  side_t last;

  assign last = side_q[Depth];

  // The first position that writes bounds the step's trigger record, which
  // takes the later of that position's time and the last record's.
  pd_itime_t loop_first_itime;

  always_comb begin
    loop_first_itime = side_q[LoopStage].slot_itime;
    for (int pos = 0; pos < NumRec; pos++) begin
      if (loop_first_write == pos_count_t'(pos)) begin
        loop_first_itime = side_q[LoopStage].itime[pos];
      end
    end
  end

  // steps past the loop that write a trigger record, and their bounds
  logic      [Depth:LoopStage+2] writes_q;
  pd_itime_t [Depth:LoopStage+1] first_itime_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
    end else begin
      writes_q[LoopStage+2] <= loop_writes;
      for (int stage = LoopStage + 3; stage <= Depth; stage++) begin
        writes_q[stage] <= writes_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    first_itime_q[LoopStage+1] <= loop_first_itime;
    for (int stage = LoopStage + 2; stage <= Depth; stage++) begin
      first_itime_q[stage] <= first_itime_q[stage-1];
    end
  end

  // Lower bound of later trigger records, formed from the steps as they
  // stand after this clock's shift, the step whose record enters the output
  // register included. The oldest step past the loop that writes bounds
  // every record after it, because each record is raised to the time of the
  // one before. Otherwise the bound is the lowest of what the armed steps up
  // to the loop may write, and of the steps still to come. The loop's flag
  // and first position arrive last, so only the final selection waits for
  // them.
  localparam int unsigned NumYounger = LoopStage + 1;
  localparam int unsigned YoungerLeaves = 1 << $clog2(NumYounger);

  function automatic pd_itime_t lowest(pd_itime_t [NumYounger-1:0] value);
    pd_itime_t [2*YoungerLeaves-1:1] tree;
    for (int index = 0; index < YoungerLeaves; index++) begin
      tree[YoungerLeaves+index] = (index < NumYounger) ? value[index] : '1;
    end
    for (int node = YoungerLeaves - 1; node >= 1; node--) begin
      tree[node] = (tree[2*node+1] < tree[2*node]) ? tree[2*node+1] : tree[2*node];
    end
    return tree[1];
  endfunction

  logic                       older_writes;
  pd_itime_t                  older_bound;
  pd_itime_t [NumYounger-1:0] younger;
  pd_itime_t                  younger_bound;
  pd_itime_t                  bound_q;

  always_comb begin
    older_writes = 1'b0;
    older_bound  = '0;
    for (int stage = Depth; stage >= LoopStage + 2; stage--) begin
      if (writes_q[stage] && !older_writes) begin
        older_bound = first_itime_q[stage];
      end
      older_writes |= writes_q[stage];
    end
    if (loop_writes && !older_writes) begin
      older_bound = first_itime_q[LoopStage+1];
    end
    older_writes |= loop_writes;

    younger[0] = next_bound_i;
    younger[1] = step_arm_i ? side_in.bound : '1;
    younger[2] = arm_q[1] ? side_q[1].bound : '1;
    for (int stage = 2; stage < LoopStage; stage++) begin
      younger[stage+1] = (arm_q[stage] && early_any_q[stage]) ? early_q[stage] : '1;
    end
    younger_bound = lowest(younger);
  end

  // The bound never falls. It may come out lower when an older writing step
  // leaves, but the one already published still holds every record to come.
  // The loop's position selects a compare made beside it.
  logic [NumPos-1:0] pos_above;
  logic              loop_above;

  always_comb begin
    for (int pos = 0; pos < NumRec; pos++) begin
      pos_above[pos] = side_q[LoopStage].itime[pos] > bound_q;
    end
    pos_above[Slot] = side_q[LoopStage].slot_itime > bound_q;
    loop_above = pos_above[Slot];
    for (int pos = 0; pos < NumRec; pos++) begin
      if (loop_first_write == pos_count_t'(pos)) begin
        loop_above = pos_above[pos];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else if (older_writes) begin
      if (older_bound > bound_q) begin
        bound_q <= older_bound;
      end
    end else if (loop_writes_next) begin
      if (loop_above) begin
        bound_q <= loop_first_itime;
      end
    end else if (younger_bound > bound_q) begin
      bound_q <= younger_bound;
    end
  end

  assign bound_o = bound_q;

  // stage p3: actions of the taken branches, the step's trigger record
  pd_trig_action_t [NumPos-1:0] take_action;

  always_comb begin
    for (int pos = 0; pos < NumPos; pos++) begin
      case (take_code[pos])
        TakeBranch0: take_action[pos] = action_q[take_from[pos]][0];
        TakeBranch1: take_action[pos] = action_q[take_from[pos]][1];
        TakeTimeout: take_action[pos] = action_q[take_from[pos]][NumBranches];
        default: take_action[pos] = '0;
      endcase
    end
  end

  // A step can hold a record older than one of the step before, so a trigger
  // record is queued at the later of its own time and the last record's.
  // Its timestamp stays its own.
  pd_itime_t              key_q;
  pd_itime_t [NumPos-1:0] key;

  always_comb begin
    for (int pos = 0; pos < NumPos; pos++) begin
      pd_itime_t own;
      own = (pos == Slot) ? last.slot_itime : last.itime[pos%NumRec];
      key[pos] = (own < key_q) ? key_q : own;
    end
  end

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
      fires[pos] = take_code[pos] != TakeNone && take_action[pos].fire;
      writes[pos] = take_code[pos] != TakeNone && (take_action[pos].fire || take_action[pos].record);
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
        itime = key[pos];
        if (pos == Slot) begin
          ts    = last.slot_ts;
          where = 8'h80;
        end else begin
          ts    = last.ts[pos%NumRec];
          where = {5'd0, last.subch[pos%NumRec]};
        end
        rec_d.valid       = 1'b1;
        rec_d.itime       = itime;
        rec_d.ts          = ts;
        rec_d.cls         = CLS_TRIGGER;
        rec_d.len         = 6'(TrigBytes);
        rec_d.data[7:0]   = KIND_TRIGGER;
        rec_d.data[15:8]  = take_action[pos].fire ? SourceFire : SourceRecord;
        rec_d.data[23:16] = 8'(take_from[pos]);
        rec_d.data[31:24] = 8'(take_code[pos] - 2'd1);
        rec_d.data[79:32] = ts[RawTsWidth-1:0];
        rec_d.data[87:80] = 8'(entered(take_action[pos].target));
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
      run     = first_q[Depth] ? 1'b0 : run_q[counter];
      cleared = first_q[Depth];
      added   = '0;
      for (int pos = 0; pos < NumPos; pos++) begin
        if (pos < NumRec && run && !clocks_q[counter] &&
            last.counter_hit[pos%NumRec][counter]) begin
          added = added + 1'b1;
        end
        if (take_code[pos] != TakeNone) begin
          if (take_action[pos].clear[counter]) begin
            cleared = 1'b1;
            added   = '0;
          end
          if (take_action[pos].stop[counter]) begin
            run = 1'b0;
          end else if (take_action[pos].start[counter]) begin
            run = 1'b1;
          end
        end
      end
      if (run && clocks_q[counter]) begin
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
      key_q       <= '0;
      run_q       <= '0;
      counter_q   <= '0;
      fires_inc_o <= '0;
      lost_inc_o  <= '0;
    end else begin
      rec_q       <= rec_d;
      if (rec_d.valid) begin
        key_q <= rec_d.itime;
      end
      fires_inc_o <= fire_count;
      lost_inc_o  <= write_count - 8'(writes != '0);
      if (arm_q[Depth]) begin
        run_q     <= run_d;
        counter_q <= counter_d;
      end
    end
  end

  // cross terms are applied by the comparators, and the last step's bound
  // has already left through the registered bound
  logic unused_cross;
  logic unused_bound;
  assign unused_cross = ^common_i.cross_terms;
  assign unused_bound = ^last.bound;

  assign rec_o        = rec_q;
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

  // the early bound of a step lies at or below its first writing position
  ap_early_below_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    loop_writes_next |-> early_any_q[LoopStage] && early_q[LoopStage] <= loop_first_itime);

  // No record leaves below a bound already published, the bound of its own
  // clock included. The bound may fall back when an older writing step
  // leaves, so it is checked against the highest so far.
  pd_itime_t highest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      highest_q <= '0;
    end else if (bound_o > highest_q) begin
      highest_q <= bound_o;
    end
  end

  ap_bound_covers_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_q.valid |-> rec_q.itime >= bound_o);

  ap_bound_monotone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> bound_o >= $past(bound_o));

  ap_bound_never_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_q.valid |-> rec_q.itime >= highest_q);

  // a step that writes does so at or after its first writing position
  ap_first_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_d.valid |-> writes_q[Depth] && rec_d.itime >= first_itime_q[Depth]);

  // and the table and loop found exactly that position
  pd_itime_t first_own;

  always_comb begin
    first_own = '0;
    for (int pos = NumPos - 1; pos >= 0; pos--) begin
      if (writes[pos]) begin
        first_own = (pos == Slot) ? last.slot_itime : last.itime[pos%NumRec];
      end
    end
  end

  ap_first_write_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_d.valid |-> first_own == first_itime_q[Depth]);

  ap_writes_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_q[Depth] |-> rec_d.valid);
`endif

endmodule
