package pd_trig_pkg;

  // sequencer geometry that does not depend on the build
  localparam int unsigned MaxStates = 16;
  localparam int unsigned MaxComparators = 32;
  localparam int unsigned NumBranches = 2;
  localparam int unsigned NumCounters = 4;
  localparam int unsigned NumViolSel = 4;
  localparam int unsigned NumCross = 4;
  localparam int unsigned RecBits = 96;
  localparam int unsigned StateWidth = 4;
  localparam int unsigned CmpIndexWidth = 5;
  localparam int unsigned OccWidth = 16;
  localparam int unsigned TimeoutWidth = 24;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned MaxPositions = pd_pkg::MaxSubch * pd_pkg::NumLanes + 1;

  // branch codes in trigger records and the taken-branch vectors
  localparam logic [1:0] TakeNone = 2'd0;
  localparam logic [1:0] TakeBranch0 = 2'd1;
  localparam logic [1:0] TakeBranch1 = 2'd2;
  localparam logic [1:0] TakeTimeout = 2'd3;

  // trigger record sources
  localparam logic [7:0] SourceFire = 8'd1;
  localparam logic [7:0] SourceRecord = 8'd2;

  typedef logic [StateWidth-1:0] pd_trig_state_t;
  typedef logic [NumCounters-1:0] pd_trig_cnt_mask_t;

  typedef struct packed {
    logic [RecBits-1:0] mask;
    logic [RecBits-1:0] match;
    logic               any;
    logic [2:0]         subch;
  } pd_trig_cmp_t;

  typedef struct packed {
    logic       use_cmp;
    logic       use_viol;
    logic [1:0] viol_sel;
    logic       use_cross;
    logic [1:0] cross_sel;
    logic       use_cnt;
    logic [1:0] cnt_sel;
    logic       use_ext;
  } pd_trig_cond_t;

  typedef struct packed {
    pd_trig_cnt_mask_t clear;
    pd_trig_cnt_mask_t stop;
    pd_trig_cnt_mask_t start;
    logic              record;
    logic              fire;
    pd_trig_state_t    target;
  } pd_trig_action_t;

  typedef struct packed {
    logic [MaxComparators-1:0] select;
    pd_trig_cond_t             cond;
    logic [OccWidth-1:0]       count;
    pd_trig_action_t           action;
  } pd_trig_branch_t;

  typedef struct packed {
    pd_trig_branch_t [NumBranches-1:0] branch;
    logic [TimeoutWidth-1:0]           timeout;
    pd_trig_action_t                   timeout_action;
  } pd_trig_state_cfg_t;

  typedef struct packed {
    logic [CmpIndexWidth-1:0] cmp_a;
    logic [CmpIndexWidth-1:0] cmp_b;
  } pd_trig_cross_t;

  typedef struct packed {
    logic [CmpIndexWidth-1:0] cmp;
    logic                     clocks;
    logic [CounterWidth-1:0]  threshold;
  } pd_trig_counter_cfg_t;

  // settings shared by every state
  typedef struct packed {
    logic [NumViolSel-1:0][63:0]            viol_sel;
    pd_trig_cross_t [NumCross-1:0]          cross_terms;
    pd_trig_counter_cfg_t [NumCounters-1:0] counter;
  } pd_trig_common_t;

  // register layouts, whose reserved bits are dropped
  // verilator lint_off UNUSEDSIGNAL
  function automatic pd_trig_action_t action_from_word(logic [31:0] word);
    pd_trig_action_t action;
    action.target = word[3:0];
    action.fire   = word[4];
    action.record = word[5];
    action.start  = word[11:8];
    action.stop   = word[15:12];
    action.clear  = word[19:16];
    return action;
  endfunction

  function automatic logic [31:0] action_to_word(pd_trig_action_t action);
    return {
      12'd0,
      action.clear,
      action.stop,
      action.start,
      2'd0,
      action.record,
      action.fire,
      action.target
    };
  endfunction

  function automatic pd_trig_cond_t cond_from_word(logic [31:0] word);
    pd_trig_cond_t cond;
    cond.use_cmp   = word[0];
    cond.use_viol  = word[1];
    cond.viol_sel  = word[3:2];
    cond.use_cross = word[4];
    cond.cross_sel = word[6:5];
    cond.use_cnt   = word[7];
    cond.cnt_sel   = word[9:8];
    cond.use_ext   = word[10];
    return cond;
  endfunction

  function automatic logic [31:0] cond_to_word(pd_trig_cond_t cond);
    return {
      21'd0,
      cond.use_ext,
      cond.cnt_sel,
      cond.use_cnt,
      cond.cross_sel,
      cond.use_cross,
      cond.viol_sel,
      cond.use_viol,
      cond.use_cmp
    };
  endfunction

  // a condition without a record factor is evaluated on the clock slot
  function automatic logic is_record_cond(pd_trig_cond_t cond);
    return cond.use_cmp || cond.use_viol || cond.use_cross;
  endfunction

  function automatic logic is_enabled(pd_trig_cond_t cond);
    return is_record_cond(cond) || cond.use_cnt || cond.use_ext;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // one comparator's hit by index, none for a comparator the build lacks
  function automatic logic hit_of(logic [MaxComparators-1:0] hits, logic [CmpIndexWidth-1:0] index);
    return hits[index];
  endfunction

  // Each branch hits at one position at most. The branch whose hit comes
  // first is taken, and branch 0 where both hit at one position.
  typedef logic [MaxPositions-1:0] pd_trig_pos_mask_t;

  function automatic pd_trig_pos_mask_t [NumBranches-1:0] exit_scan(
      pd_trig_pos_mask_t [NumBranches-1:0] hit);
    pd_trig_pos_mask_t [NumBranches-1:0] take;
    logic                                seen0;
    logic                                seen1;
    seen0 = 1'b0;
    seen1 = 1'b0;
    for (int pos = 0; pos < MaxPositions; pos++) begin
      seen0        = seen0 || hit[0][pos];
      take[0][pos] = hit[0][pos] && !seen1;
      take[1][pos] = hit[1][pos] && !seen0;
      seen1        = seen1 || hit[1][pos];
    end
    return take;
  endfunction

  // forms of the end-of-step table
  typedef enum logic [1:0] {
    TableSerial,
    TableBlocked,
    TableGrouped
  } pd_trig_form_e;

endpackage
