module pd_trig_table #(
    parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg,
    localparam int unsigned NumPos = Cfg.NumSubch * pd_pkg::NumLanes + 1,
    localparam int unsigned PosWidth = $clog2(NumPos + 1),
    localparam int unsigned ResultWidth = 5 * PosWidth + pd_trig_pkg::StateWidth + 2,
    // Up to a dozen positions are composed in groups of four and the groups
    // joined by selection. Longer steps compose blocks of positions apart and
    // chain the blocks.
    parameter pd_trig_pkg::pd_trig_form_e Form = (NumPos > 12) ? pd_trig_pkg::TableBlocked : pd_trig_pkg::TableGrouped
) (
    input logic clk_i,
    // conditions of the step, and the counter factor of each branch
    input logic [NumPos-1:0][pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches-1:0] cond_i,
    input logic [NumPos-1:0][pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches-1:0][PosWidth-1:0] prefix_i,
    input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches-1:0] counter_ok_i,
    // settings
    input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches-1:0][PosWidth:0] occ_i,
    input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches:0][pd_trig_pkg::MaxStates-1:0] next_i,
    input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches:0] fire_i,
    input logic [pd_trig_pkg::MaxStates-1:0][pd_trig_pkg::NumBranches:0] write_i,
    // end-of-step result of every state entered after every position
    output logic [NumPos-1:0][pd_trig_pkg::MaxStates-1:0][ResultWidth-1:0] result_o,
    // first exit of every such entry
    output logic [NumPos-1:0][pd_trig_pkg::MaxStates-1:0][PosWidth+1:0] exit_o
);

  import pd_pkg::*;
  import pd_trig_pkg::*;

  localparam int unsigned Last = NumPos - 1;
  localparam int unsigned NumStates = Cfg.TrigStates;

  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [PosWidth+1:0] wide_t;

  typedef struct packed {
    pos_t                   first_write;
    logic                   fire;
    logic                   write;
    pd_trig_state_t         state;
    pos_t [NumBranches-1:0] needed;
    pos_t [NumBranches-1:0] used;
  } result_t;

  typedef struct packed {
    logic stays;
    logic branch;
    pos_t at;
  } exit_t;

  function automatic pos_t saturate(wide_t value);
    return (value > wide_t'(NumPos)) ? pos_t'(NumPos) : pos_t'(value);
  endfunction

  // first exits
  // An entry is a state entered after position a, which counts from zero at
  // position a + 1. Each branch reaches its count at one position at most,
  // because the running count rises by one at every position that holds.
  exit_t   [NumPos-1:0][MaxStates-1:0] first_exit;
  result_t [NumPos-1:0][MaxStates-1:0] stay;

  always_comb begin
    first_exit = '0;
    stay       = '0;
    for (int after = 0; after < NumPos; after++) begin
      for (int state = 0; state < NumStates; state++) begin
        pd_trig_pos_mask_t [NumBranches-1:0] hit;
        pd_trig_pos_mask_t [NumBranches-1:0] take;
        logic              [     NumPos-1:0] take0;
        logic              [     NumPos-1:0] take1;
        hit = '0;
        for (int branch = 0; branch < NumBranches; branch++) begin
          wide_t need;
          need = wide_t'(occ_i[state][branch]) + wide_t'(prefix_i[after][state][branch]);
          for (int pos = after + 1; pos < NumPos; pos++) begin
            hit[branch][pos] = cond_i[pos][state][branch] && counter_ok_i[state][branch] &&
                wide_t'(prefix_i[pos][state][branch]) == need;
          end
        end
        take  = exit_scan(hit);
        take0 = take[0][NumPos-1:0];
        take1 = take[1][NumPos-1:0];
        first_exit[after][state].stays = !(|take0) && !(|take1);
        for (int pos = 0; pos < NumPos; pos++) begin
          if (take0[pos] || take1[pos]) begin
            first_exit[after][state].at |= pos_t'(pos);
          end
        end
        first_exit[after][state].branch = |take1;

        stay[after][state].state = pd_trig_state_t'(state);
        // the counter factor comes late, so it only selects the counts
        for (int branch = 0; branch < NumBranches; branch++) begin
          pos_t counted;
          counted = prefix_i[Last][state][branch] - prefix_i[after][state][branch];
          if (counter_ok_i[state][branch]) begin
            stay[after][state].used[branch] = counted;
            stay[after][state].needed[branch] =
                saturate(wide_t'(occ_i[state][branch]) - wide_t'(counted));
          end else begin
            stay[after][state].used[branch] = '0;
            stay[after][state].needed[branch] = saturate(wide_t'(occ_i[state][branch]));
          end
        end
      end
    end
  end

  exit_t   [NumPos-1:0][MaxStates-1:0] exit_q;
  result_t [NumPos-1:0][MaxStates-1:0] stay_q;

  always_ff @(posedge clk_i) begin
    exit_q <= first_exit;
    stay_q <= stay;
  end

  // Composition of the exits, from the last position back. The landing of a
  // state's branch after a position is the result of its target entered
  // there, with the branch's own actions added.
  // the target is one-hot, so the selection is an AND-OR
  function automatic result_t follow(result_t [MaxStates-1:0] entered, logic [MaxStates-1:0] target,
                                     logic fire, logic write, pos_t at);
    result_t result;
    result = '0;
    for (int state = 0; state < MaxStates; state++) begin
      if (target[state]) begin
        result |= entered[state];
      end
    end
    if (write) begin
      result.first_write = at;
    end
    result.fire  = result.fire || fire;
    result.write = result.write || write;
    return result;
  endfunction

  function automatic result_t compose(result_t own, exit_t first,
                                      result_t [NumPos-1:0][NumBranches-1:0] landing);
    result_t result;
    result = first.stays ? own : '0;
    for (int pos = 0; pos < NumPos; pos++) begin
      if (!first.stays && int'(first.at) == pos) begin
        result |= landing[pos][first.branch];
      end
    end
    return result;
  endfunction

  if (Form == TableSerial) begin : g_serial
    // The composition is split over two clocks, the later positions first.
    localparam int unsigned Split = NumPos / 2;

    result_t [NumPos-1:0][MaxStates-1:0]                  late;
    result_t [NumPos-1:0][MaxStates-1:0][NumBranches-1:0] late_landing;

    always_comb begin
      result_t [NumPos-1:0][NumBranches-1:0] landing;
      late         = '0;
      late_landing = '0;
      landing      = '0;
      for (int after = Last; after >= Split; after--) begin
        for (int state = 0; state < NumStates; state++) begin
          for (int pos = 0; pos < NumPos; pos++) begin
            landing[pos] = late_landing[pos][state];
          end
          late[after][state] = compose(stay_q[after][state], exit_q[after][state], landing);
        end
        for (int state = 0; state < NumStates; state++) begin
          for (int branch = 0; branch < NumBranches; branch++) begin
            late_landing[after][state][branch] = follow(
                late[after],
                next_i[state][branch],
                fire_i[state][branch],
                write_i[state][branch],
                pos_t'(after)
            );
          end
        end
      end
    end

    exit_t   [ Split-1:0][MaxStates-1:0] exit_late_q;
    result_t [ Split-1:0][MaxStates-1:0] stay_late_q;
    result_t [NumPos-1:0][MaxStates-1:0] late_q;
    exit_t   [NumPos-1:0][MaxStates-1:0] exit_out_q;

    always_ff @(posedge clk_i) begin
      exit_late_q <= exit_q[Split-1:0];
      stay_late_q <= stay_q[Split-1:0];
      late_q      <= late;
      exit_out_q  <= exit_q;
    end

    result_t [NumPos-1:0][MaxStates-1:0]                  early;
    result_t [NumPos-1:0][MaxStates-1:0][NumBranches-1:0] early_landing;

    always_comb begin
      result_t [NumPos-1:0][NumBranches-1:0] landing;
      early         = late_q;
      early_landing = '0;
      landing       = '0;
      for (int after = Last; after >= 0; after--) begin
        if (after < Split) begin
          for (int state = 0; state < NumStates; state++) begin
            for (int pos = 0; pos < NumPos; pos++) begin
              landing[pos] = early_landing[pos][state];
            end
            early[after][state] =
                compose(stay_late_q[after][state], exit_late_q[after][state], landing);
          end
        end
        for (int state = 0; state < NumStates; state++) begin
          for (int branch = 0; branch < NumBranches; branch++) begin
            early_landing[after][state][branch] = follow(
                early[after],
                next_i[state][branch],
                fire_i[state][branch],
                write_i[state][branch],
                pos_t'(after)
            );
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      result_o <= early;
      exit_o   <= exit_out_q;
    end

  end else if (Form == TableBlocked) begin : g_blocked
    // Each block of positions is composed on its own at clock 6, beside the
    // first exits, up to the entry on each path whose exit leaves the block.
    // Clocks 7 and 8 then chain the blocks, a composition and a selection
    // among the block's entries for each block.
    localparam int unsigned BlockSize = 6;
    localparam int unsigned NumBlocks = (NumPos + BlockSize - 1) / BlockSize;
    localparam int unsigned LateBlocks = (NumBlocks + 1) / 2;
    localparam int unsigned Split = (NumBlocks - LateBlocks) * BlockSize;
    localparam int unsigned NumSlots = BlockSize * MaxStates;
    localparam int unsigned SlotWidth = $clog2(NumSlots);
    localparam int unsigned CountWidth = $clog2(BlockSize + 1);

    // the path of an entry found its block, and the entry that leaves it
    typedef struct packed {
      pos_t                 first_write;
      logic                 fire;
      logic                 write;
      logic [SlotWidth-1:0] slot;
    } local_t;

    function automatic int unsigned block_last(int unsigned block);
      return ((block + 1) * BlockSize < NumPos) ? (block + 1) * BlockSize - 1 : Last;
    endfunction

    function automatic local_t follow_local(local_t [MaxStates-1:0] entered,
                                            logic [MaxStates-1:0] target, logic fire,
                                            logic write, pos_t at);
      local_t result;
      result = '0;
      for (int state = 0; state < MaxStates; state++) begin
        if (target[state]) begin
          result |= entered[state];
        end
      end
      if (write) begin
        result.first_write = at;
      end
      result.fire  = result.fire || fire;
      result.write = result.write || write;
      return result;
    endfunction

    // the result of the block's last entry on the path, after the path's
    // own actions found the block
    function automatic result_t pick(local_t head, result_t [NumSlots-1:0] slots);
      result_t result;
      result = '0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (int'(head.slot) == slot) begin
          result |= slots[slot];
        end
      end
      if (head.write) begin
        result.first_write = head.first_write;
      end
      result.fire  = result.fire || head.fire;
      result.write = result.write || head.write;
      return result;
    endfunction

    // clock 6: first exits found each block, from the block's own counts
    local_t [NumPos-1:0][MaxStates-1:0] local_value;

    always_comb begin
      logic   [NumPos-1:0][MaxStates-1:0][NumBranches-1:0][CountWidth-1:0] count;
      local_t [NumPos-1:0][MaxStates-1:0][NumBranches-1:0]                 local_landing;
      count         = '0;
      local_value   = '0;
      local_landing = '0;
      for (int block = 0; block < NumBlocks; block++) begin
        for (int state = 0; state < NumStates; state++) begin
          for (int branch = 0; branch < NumBranches; branch++) begin
            logic [CountWidth-1:0] running;
            running = '0;
            for (int pos = block * BlockSize; pos <= block_last(block); pos++) begin
              running = running + CountWidth'(cond_i[pos][state][branch]);
              count[pos][state][branch] = running;
            end
          end
        end

        for (int after = block_last(block); after >= int'(block * BlockSize); after--) begin
          for (int state = 0; state < NumStates; state++) begin
            pd_trig_pos_mask_t [NumBranches-1:0] hit;
            pd_trig_pos_mask_t [NumBranches-1:0] take;
            logic                                found;
            hit = '0;
            for (int branch = 0; branch < NumBranches; branch++) begin
              wide_t need;
              need = wide_t'(occ_i[state][branch]) + wide_t'(count[after][state][branch]);
              for (int pos = after + 1; pos <= block_last(block); pos++) begin
                hit[branch][pos] = cond_i[pos][state][branch] && counter_ok_i[state][branch] &&
                    wide_t'(count[pos][state][branch]) == need;
              end
            end
            take   = exit_scan(hit);
            found = 1'b0;
            for (int pos = after + 1; pos <= block_last(block); pos++) begin
              for (int branch = 0; branch < NumBranches; branch++) begin
                if (take[branch][pos]) begin
                  local_value[after][state] |= local_landing[pos][state][branch];
                  found = 1'b1;
                end
              end
            end
            if (!found) begin
              local_value[after][state].slot =
                  SlotWidth'((after - block * BlockSize) * MaxStates + state);
            end
          end
          for (int state = 0; state < NumStates; state++) begin
            for (int branch = 0; branch < NumBranches; branch++) begin
              local_landing[after][state][branch] = follow_local(
                  local_value[after],
                  next_i[state][branch],
                  fire_i[state][branch],
                  write_i[state][branch],
                  pos_t'(after)
              );
            end
          end
        end
      end
    end

    local_t [NumPos-1:0][MaxStates-1:0] local_q;

    always_ff @(posedge clk_i) begin
      local_q <= local_value;
    end

    // clock 7: the later blocks, from the last. An entry whose exit leaves
    // its block composes from the results after the block, and every entry
    // then takes the result of the last entry of its path in the block.
    result_t [NumPos-1:0][MaxStates-1:0] late;

    always_comb begin
      result_t [NumPos-1:0][MaxStates-1:0][NumBranches-1:0] landing;
      result_t [      NumSlots-1:0]                         slots;
      result_t                                              value;
      exit_t                                                first;
      late    = '0;
      landing = '0;
      slots   = '0;
      value   = '0;
      first   = '0;
      for (int block = NumBlocks - 1; block >= int'(NumBlocks - LateBlocks); block--) begin
        slots = '0;
        for (int after = block * BlockSize; after <= block_last(block); after++) begin
          for (int state = 0; state < NumStates; state++) begin
            first = exit_q[after][state];
            value = first.stays ? stay_q[after][state] : '0;
            for (int pos = block_last(block) + 1; pos < NumPos; pos++) begin
              if (!first.stays && int'(first.at) == pos) begin
                value |= landing[pos][state][first.branch];
              end
            end
            slots[(after-block*BlockSize)*MaxStates+state] = value;
          end
        end
        for (int after = block * BlockSize; after <= block_last(block); after++) begin
          for (int state = 0; state < NumStates; state++) begin
            late[after][state] = pick(local_q[after][state], slots);
          end
          for (int state = 0; state < NumStates; state++) begin
            for (int branch = 0; branch < NumBranches; branch++) begin
              landing[after][state][branch] = follow(
                  late[after],
                  next_i[state][branch],
                  fire_i[state][branch],
                  write_i[state][branch],
                  pos_t'(after)
              );
            end
          end
        end
      end
    end

    local_t  [ Split-1:0][MaxStates-1:0] local_early_q;
    exit_t   [ Split-1:0][MaxStates-1:0] exit_early_q;
    result_t [ Split-1:0][MaxStates-1:0] stay_early_q;
    result_t [NumPos-1:0][MaxStates-1:0] late_q;
    exit_t   [NumPos-1:0][MaxStates-1:0] exit_out_q;

    always_ff @(posedge clk_i) begin
      local_early_q <= local_q[Split-1:0];
      exit_early_q  <= exit_q[Split-1:0];
      stay_early_q  <= stay_q[Split-1:0];
      late_q        <= late;
      exit_out_q    <= exit_q;
    end

    // clock 8: the earlier blocks
    result_t [NumPos-1:0][MaxStates-1:0] early;

    always_comb begin
      result_t [NumPos-1:0][MaxStates-1:0][NumBranches-1:0] landing;
      result_t [      NumSlots-1:0]                         slots;
      result_t                                              value;
      exit_t                                                first;
      early   = late_q;
      landing = '0;
      slots   = '0;
      value   = '0;
      first   = '0;
      for (int block = NumBlocks - 1; block >= 0; block--) begin
        if (block < int'(NumBlocks - LateBlocks)) begin
          slots = '0;
          for (int after = block * BlockSize; after <= block_last(block); after++) begin
            for (int state = 0; state < NumStates; state++) begin
              first = exit_early_q[after][state];
              value = first.stays ? stay_early_q[after][state] : '0;
              for (int pos = block_last(block) + 1; pos < NumPos; pos++) begin
                if (!first.stays && int'(first.at) == pos) begin
                  value |= landing[pos][state][first.branch];
                end
              end
              slots[(after-block*BlockSize)*MaxStates+state] = value;
            end
          end
          for (int after = block * BlockSize; after <= block_last(block); after++) begin
            for (int state = 0; state < NumStates; state++) begin
              early[after][state] = pick(local_early_q[after][state], slots);
            end
          end
        end
        if (block > 0) begin
          for (int after = block * BlockSize; after <= block_last(block); after++) begin
            for (int state = 0; state < NumStates; state++) begin
              for (int branch = 0; branch < NumBranches; branch++) begin
                landing[after][state][branch] = follow(
                    early[after],
                    next_i[state][branch],
                    fire_i[state][branch],
                    write_i[state][branch],
                    pos_t'(after)
                );
              end
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      result_o <= early;
      exit_o   <= exit_out_q;
    end

  end else begin : g_grouped
    // Clock 7 composes each group of positions on its own, from the first
    // exits, up to the entry on each path that the path leaves the group for.
    // Clock 8 joins the groups.
    localparam int unsigned GroupSize = 4;
    localparam int unsigned NumGroups = (NumPos + GroupSize - 1) / GroupSize;

    // full groups from the last position back
    function automatic int group_last(int group);
      return NumPos - (NumGroups - 1 - group) * GroupSize - 1;
    endfunction

    function automatic int group_first(int group);
      return (group == 0) ? 0 : group_last(group - 1) + 1;
    endfunction

    // A path that leaves its group enters result.state after position to,
    // and its result holds only the path's own actions.
    typedef struct packed {
      logic    leaves;
      pos_t    to;
      result_t result;
    } group_t;

    function automatic pd_trig_state_t state_of(logic [MaxStates-1:0] target);
      pd_trig_state_t state;
      state = '0;
      for (int index = 0; index < MaxStates; index++) begin
        if (target[index]) begin
          state |= pd_trig_state_t'(index);
        end
      end
      return state;
    endfunction

    // The exit's target and actions of every entry are registered at clock 6
    // beside the first exit, which keeps the settings' fan-out off clock 7.
    typedef struct packed {
      logic [MaxStates-1:0] target;
      logic                 fire;
      logic                 write;
    } landing_t;

    landing_t [NumPos-1:0][MaxStates-1:0] landing;
    landing_t [NumPos-1:0][MaxStates-1:0] landing_q;

    always_comb begin
      landing = '0;
      for (int after = 0; after < NumPos; after++) begin
        for (int state = 0; state < NumStates; state++) begin
          logic [1:0] take;
          take = {1'b0, first_exit[after][state].branch};
          landing[after][state].target = next_i[state][take];
          landing[after][state].fire   = fire_i[state][take];
          landing[after][state].write  = write_i[state][take];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      landing_q <= landing;
    end

    // clock 7: the groups apart. Each entry selects the entry it lands on
    // in one AND-OR, by its exit and target, and adds its own exit's
    // actions after the selection.
    group_t [NumPos-1:0][MaxStates-1:0] group_value;

    always_comb begin
      group_value = '0;
      for (int group = 0; group < NumGroups; group++) begin
        for (int after = group_last(group); after >= group_first(group); after--) begin
          for (int state = 0; state < NumStates; state++) begin
            logic     stays;
            pos_t     at;
            landing_t lands;
            group_t   value;
            stays = exit_q[after][state].stays;
            at    = exit_q[after][state].at;
            lands = landing_q[after][state];
            value = '0;
            if (stays) begin
              value.result = stay_q[after][state];
            end else if (int'(at) > group_last(group)) begin
              value.leaves       = 1'b1;
              value.to           = at;
              value.result.state = state_of(lands.target);
            end else begin
              for (int pos = after + 1; pos <= group_last(group); pos++) begin
                for (int entered = 0; entered < NumStates; entered++) begin
                  if (int'(at) == pos && lands.target[entered]) begin
                    value |= group_value[pos][entered];
                  end
                end
              end
            end
            if (!stays) begin
              if (lands.write) begin
                value.result.first_write = at;
              end
              value.result.fire  = value.result.fire || lands.fire;
              value.result.write = value.result.write || lands.write;
            end
            group_value[after][state] = value;
          end
        end
      end
    end

    localparam int Final = NumGroups - 1;

    // The entry that a path leaves its group for, where that entry lies in
    // the next group and not the last, is registered decoded. The first
    // group's chain is short enough for the decoder, which would otherwise
    // drive its fan-out at the start of clock 8.
    logic [NumPos-1:0][MaxStates-1:0][NumPos-1:0][MaxStates-1:0] via;

    always_comb begin
      via = '0;
      for (int group = 0; group + 1 < Final; group++) begin
        for (int after = group_first(group); after <= group_last(group); after++) begin
          for (int state = 0; state < NumStates; state++) begin
            group_t value;
            value = group_value[after][state];
            for (int pos = group_first(group + 1); pos <= group_last(group + 1); pos++) begin
              for (int target = 0; target < NumStates; target++) begin
                via[after][state][pos][target] = value.leaves && int'(value.to) == pos &&
                    int'(value.result.state) == target;
              end
            end
          end
        end
      end
    end

    group_t [NumPos-1:0][MaxStates-1:0]                             group_q;
    logic   [NumPos-1:0][MaxStates-1:0][NumPos-1:0][MaxStates-1:0] via_q;
    exit_t  [NumPos-1:0][MaxStates-1:0]                             exit_out_q;

    always_ff @(posedge clk_i) begin
      group_q    <= group_value;
      via_q      <= via;
      exit_out_q <= exit_q;
    end

    // a path part's actions put in front of the rest of the path
    function automatic group_t behind(logic fire, logic write, pos_t first_write, group_t rest);
      group_t value;
      value = rest;
      if (write) begin
        value.result.first_write = first_write;
      end
      value.result.fire  = rest.result.fire || fire;
      value.result.write = rest.result.write || write;
      return value;
    endfunction

    // Clock 8: a path that leaves its group is followed through the
    // registered values of the groups in between, up to the entry of the
    // last group that it enters, whose result is then selected. No group
    // waits for the selections of another.

    result_t [NumPos-1:0][MaxStates-1:0] joined;

    always_comb begin
      joined = '0;
      for (int group = 0; group < NumGroups; group++) begin
        for (int after = group_first(group); after <= group_last(group); after++) begin
          for (int state = 0; state < NumStates; state++) begin
            group_t value;
            group_t entered;
            value = group_q[after][state];
            for (int between = group + 1; between < Final; between++) begin
              group_t passed;
              passed = '0;
              for (int pos = group_first(between); pos <= group_last(between); pos++) begin
                for (int target = 0; target < NumStates; target++) begin
                  if ((between == group + 1) ? via_q[after][state][pos][target] :
                      int'(value.to) == pos && int'(value.result.state) == target) begin
                    passed |= group_q[pos][target];
                  end
                end
              end
              if (value.leaves && int'(value.to) <= group_last(between)) begin
                value = behind(value.result.fire, value.result.write, value.result.first_write,
                               passed);
              end
            end
            entered = '0;
            for (int pos = group_first(Final); pos < NumPos; pos++) begin
              for (int target = 0; target < NumStates; target++) begin
                if (int'(value.to) == pos && int'(value.result.state) == target) begin
                  entered |= group_q[pos][target];
                end
              end
            end
            if (value.leaves) begin
              value = behind(value.result.fire, value.result.write, value.result.first_write,
                             entered);
            end
            joined[after][state] = value.result;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      result_o <= joined;
      exit_o   <= exit_out_q;
    end

  end

endmodule
