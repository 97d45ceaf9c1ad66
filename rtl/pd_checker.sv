module pd_checker #(
  parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
  // registers the lanes ahead of the state tables, so violation events leave
  // four clocks after lanes_i instead of three
  parameter bit              InputStage = 1'b0
) (
  input  logic                                                clk_i,
  // rst_ni also disables the assertions, which counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                                enable_i,
  input  pd_pkg::pd_timing_t                                  timing_i,
  input  logic [63:0]                                         rule_enable_i,
  input  logic [63:0]                                         margin_mask_i,
  input  pd_pkg::pd_lanes_t [Cfg.NumSubch-1:0]                lanes_i,
  input  pd_pkg::pd_drop_t [Cfg.NumSubch-1:0]                 drop_i,
  input  pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]                released_i,
  input  logic                                                load_seen_i,
  input  pd_pkg::pd_itime_t                                   load_itime_i,
  input  pd_pkg::pd_ts_t                                      stamp_ts_i,
  output pd_pkg::pd_lanes_t [Cfg.NumSubch-1:0]                lanes_o,
  output pd_pkg::pd_drop_t [Cfg.NumSubch-1:0]                 drop_o,
  output pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]                released_o,
  output pd_pkg::pd_viol_t [Cfg.NumSubch-1:0][pd_pkg::NumLanes:0] viol_o,
  output pd_pkg::pd_itime_t [Cfg.NumSubch-1:0]                viol_wm_o,
  output logic [pd_pkg::NumRules-1:0][7:0]                    viol_inc_o,
  output logic [15:0]                                         skipped_inc_o,
  output pd_pkg::pd_margin_t [pd_pkg::NumRules-1:0]           min_margin_o,
  input  logic [pd_pkg::NumRules-1:0]                         min_clear_i,
  output pd_pkg::pd_margin_t                                  margin_sample_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Subchs = Cfg.NumSubch;
  localparam int unsigned Lanes  = pd_pkg::NumLanes;
  localparam int unsigned Rules  = pd_pkg::NumRules;

  // Settings are copied from the register block every clock, in reset too, so
  // the copy is valid when reset ends. Every check uses the copy, so a
  // register write reaches every rule on the same clock.
  pd_pkg::pd_timing_t timing_q;
  logic [63:0]        rule_enable_q;
  logic [63:0]        margin_mask_q;
  pd_raa_steps_t      raa_steps_q;
  pd_raa_steps_t      raa_steps_late_q;

  always_ff @(posedge clk_i) begin
    timing_q      <= timing_i;
    rule_enable_q <= rule_enable_i;
    margin_mask_q <= margin_mask_i;
    // RAA decrement of every count of refreshes and RFMs
    for (int unsigned r = 0; r <= Lanes; r++) begin
      for (int unsigned f = 0; f <= Lanes; f++) begin
        raa_steps_q[r][f] <= -((CountWidth+3)'(timing_i[pd_pkg::T_RAA_REF_DEC]) * (CountWidth+3)'(r) +
                               (CountWidth+3)'(timing_i[pd_pkg::T_RAAIMT]) * (CountWidth+3)'(f));
      end
    end
    raa_steps_late_q <= raa_steps_q;
  end

  // Time loads, a bit a clock. Bit j is set when a load took effect at phase 0
  // of the clock j clocks before the anchor, the clock of a load arriving now.
  // The first load sets the anchor and the tail, which count clocks from then
  // on. A load that leaves the window is kept as the newest before it, with
  // its distance to the tail in clocks.
  localparam int unsigned LoadWindow     = load_window(Cfg, InputStage);
  localparam int unsigned LoadIndexWidth = $clog2(LoadWindow);
  localparam int unsigned LoadBack       = LoadWindow - 1;
  localparam int unsigned TailLowWidth   = ClockWidth / 2;
  localparam int unsigned TailHighWidth  = ClockWidth - TailLowWidth;

  pd_clock_t                 load_clock;
  logic                      load_new;
  logic                      load_known_q;
  pd_clock_t                 load_last_q;
  logic [LoadWindow-1:0]     load_window_q;
  logic [LoadIndexWidth-1:0] load_anchor_q;
  pd_load_far_t              load_far_q;

  assign load_clock = clock_of(load_itime_i);
  assign load_new   = load_seen_i && (!load_known_q || load_clock != load_last_q);

  // the tail at the first load, and its step, each in two halves so that no
  // carry runs the whole clock count
  logic [TailLowWidth:0]    first_low;
  logic [TailHighWidth-1:0] first_high;
  logic [TailLowWidth-1:0]  tail_low;
  logic [TailHighWidth-1:0] tail_high;

  assign first_low  = {1'b0, load_clock[TailLowWidth-1:0]} - (TailLowWidth + 1)'(LoadBack);
  assign first_high = load_clock[ClockWidth-1:TailLowWidth] - TailHighWidth'(first_low[TailLowWidth]);
  assign tail_low   = load_far_q.tail[TailLowWidth-1:0];
  assign tail_high  = load_far_q.tail[ClockWidth-1:TailLowWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_known_q  <= 1'b0;
      load_last_q   <= '0;
      load_window_q <= '0;
      load_anchor_q <= '0;
      load_far_q    <= '0;
    end else begin
      load_window_q <= {load_window_q[LoadWindow-2:0], load_new};
      if (load_new) begin
        load_known_q <= 1'b1;
        load_last_q  <= load_clock;
      end
      if (!load_known_q) begin
        load_anchor_q      <= LoadIndexWidth'(load_clock);
        load_far_q.tail    <= {first_high, first_low[TailLowWidth-1:0]};
        load_far_q.wrapped <= load_clock < pd_clock_t'(LoadBack);
      end else begin
        load_anchor_q      <= load_anchor_q + 1'b1;
        load_far_q.tail    <= {tail_high + TailHighWidth'(&tail_low), tail_low + 1'b1};
        load_far_q.wrapped <= load_far_q.wrapped && !(&load_far_q.tail);
      end
      if (load_window_q[LoadWindow-1]) begin
        load_far_q.old_valid    <= 1'b1;
        load_far_q.old          <= load_far_q.tail;
        load_far_q.old_age      <= pd_load_age_t'(1);
        load_far_q.old_age_next <= pd_load_age_high_t'(1);
      end else if (!load_far_q.old_age[LoadAgeWidth-1]) begin
        load_far_q.old_age <= load_far_q.old_age + 1'b1;
        if (&load_far_q.old_age[LoadAgeLowWidth-1:0]) begin
          load_far_q.old_age_next <= load_far_q.old_age_next + 1'b1;
        end
      end
    end
  end

  // Stamp of phase 0 of each window clock, shifted with the bits. The time
  // base's stamp arrives in step with a load of its clock, so entry j is the
  // stamp of the clock j clocks before the anchor.
  localparam pd_pkg::pd_ts_t TsMask = Cfg.TsWidth >= 64 ? '1 :
                                      (pd_pkg::pd_ts_t'(1) << Cfg.TsWidth) - 1'b1;

  pd_pkg::pd_ts_t [LoadWindow-1:0] stamp_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_line_q <= '0;
    end else begin
      stamp_line_q <= {stamp_line_q[LoadWindow-2:0], stamp_ts_i & TsMask};
    end
  end

  // The tracker takes at most one rise per rank in a clock, and the released
  // time can jump by several clocks after a skid backlog, so a tREFI below
  // MinRefi is taken as MinRefi.
  localparam pd_pkg::pd_treg_t MinRefi = 16'd128;

  pd_pkg::pd_treg_t refi;

  assign refi = timing_q[pd_pkg::T_REFI] != '0 && timing_q[pd_pkg::T_REFI] < MinRefi ?
                MinRefi : timing_q[pd_pkg::T_REFI];

  // The tracker keeps the debt bounds as offsets from the limits of its own
  // clock, so the rule evaluation of its lanes a clock later takes the limits
  // of that clock, and the records and margins a clock after that take them
  // too. The RAA compare falls in the rule evaluation's clock, so it reads the
  // first copy. Every rule is then judged, reported and measured against one
  // clock's limits, with a limit write between the stages reaching none of them.
  pd_pkg::pd_timing_t eval_timing_q;
  pd_pkg::pd_timing_t judged_timing_q;

  always_ff @(posedge clk_i) begin
    eval_timing_q   <= timing_q;
    judged_timing_q <= eval_timing_q;
  end

  // one tracker and one checker per subchannel
  logic [Subchs-1:0][Lanes:0][Rules-1:0] broken;
  logic [Subchs-1:0][8:0]                skipped;
  logic [Subchs-1:0][4:0]                postpone_count;
  pd_mcand_t [Subchs-1:0][Rules-1:0]     rule_min;
  pd_mcand_t [Subchs-1:0]                sample;

  for (genvar s = 0; s < Subchs; s++) begin : g_subch
    pd_chk_lane_t [Lanes-1:0]        tracked;
    // the tracker's report slot stays empty, postponement events are built per rank
    // verilator lint_off UNUSEDSIGNAL
    // verilator lint_on UNUSEDSIGNAL
    pd_rise_t [Cfg.NumRanks-1:0]     rise;
    pd_pkg::pd_itime_t               wm;
    pd_pkg::pd_drop_t                drop;
    pd_pkg::pd_itime_t               released;
    logic [Lanes-1:0]                raa_over;
    logic [Lanes-1:0][CountWidth-1:0] raa_count;

    pd_bank_tracker #(
      .Cfg       (Cfg),
      .InputStage(InputStage)
    ) u_tracker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .refi_i         (refi),
      .postpone_i     (timing_q[pd_pkg::T_REF_POSTPONE]),
      .pullin_i       (timing_q[pd_pkg::T_REF_PULLIN]),
      .postpone_next_i(timing_i[pd_pkg::T_REF_POSTPONE]),
      .pullin_next_i  (timing_i[pd_pkg::T_REF_PULLIN]),
      .raa_steps_i    (raa_steps_q),
      .raa_steps_late_i(raa_steps_late_q),
      .mmt_i          (eval_timing_q[pd_pkg::T_RAAMMT]),
      .lanes_i        (lanes_i[s]),
      .drop_i         (drop_i[s]),
      .released_i     (released_i[s]),
      .lanes_o        (tracked),
      .rise_o         (rise),
      .wm_o           (wm),
      .drop_o         (drop),
      .released_o     (released),
      .raa_over_o     (raa_over),
      .raa_count_o    (raa_count)
    );

    pd_timing_checker #(
      .Cfg       (Cfg),
      .Subch     (s),
      .LoadWindow(LoadWindow)
    ) u_timing (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .timing_i     (eval_timing_q),
      .judged_timing_i(judged_timing_q),
      .rule_enable_i(rule_enable_q),
      .margin_mask_i(margin_mask_q),
      .load_window_i(load_window_q),
      .load_anchor_i(load_anchor_q),
      .load_far_i   (load_far_q),
      .stamp_line_i (stamp_line_q),
      .lanes_i      (tracked),
      .rise_i       (rise),
      .wm_i         (wm),
      .drop_i       (drop),
      .released_i   (released),
      .raa_over_i   (raa_over),
      .raa_count_i  (raa_count),
      .lanes_o      (lanes_o[s]),
      .drop_o       (drop_o[s]),
      .released_o   (released_o[s]),
      .viol_o       (viol_o[s]),
      .viol_wm_o    (viol_wm_o[s]),
      .broken_o     (broken[s]),
      .postpone_count_o(postpone_count[s]),
      .skipped_o    (skipped[s]),
      .rule_min_o   (rule_min[s]),
      .sample_o     (sample[s])
    );
  end

  // counts of the clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      viol_inc_o    <= '0;
      skipped_inc_o <= '0;
    end else begin
      for (int unsigned r = 0; r < Rules; r++) begin
        logic [7:0] count;
        count = '0;
        for (int unsigned s = 0; s < Subchs; s++) begin
          for (int unsigned k = 0; k < Lanes; k++) begin
            count = count + 8'(broken[s][k][r]);
          end
          if (r == int'(pd_pkg::R_REF_POSTPONE)) begin
            count = count + 8'(postpone_count[s]);
          end
        end
        viol_inc_o[r] <= count;
      end
      begin
        logic [15:0] total;
        total = '0;
        for (int unsigned s = 0; s < Subchs; s++) begin
          total = total + 16'(skipped[s]);
        end
        skipped_inc_o <= total;
      end
    end
  end

  pd_margin_min #(
    .Cfg(Cfg)
  ) u_margin_min (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rule_min_i     (rule_min),
    .sample_i       (sample),
    .min_clear_i    (min_clear_i),
    .min_margin_o   (min_margin_o),
    .margin_sample_o(margin_sample_o)
  );

`ifndef SYNTHESIS
  initial begin
    assert (LoadWindow <= MaxLoadWindow);
  end

  // loads after the first arrive in the clocks that the anchor counts
  ap_load_in_step: assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_new && load_known_q |-> load_clock == load_far_q.tail + pd_clock_t'(LoadWindow));

  ap_load_age: assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_far_q.old_valid && !load_far_q.old_age[LoadAgeWidth-1] |->
      load_far_q.tail - load_far_q.old == pd_clock_t'(load_far_q.old_age) &&
      load_far_q.old_age_next == load_far_q.old_age[LoadAgeWidth-1:LoadAgeLowWidth] + 1'b1);
`endif

endmodule
