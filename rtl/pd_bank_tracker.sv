module pd_bank_tracker #(
  parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
  parameter bit              InputStage = 1'b0
) (
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,
  input  logic                                                    enable_i,
  input  pd_pkg::pd_treg_t                                        refi_i,
  input  pd_pkg::pd_treg_t                                        postpone_i,
  input  pd_pkg::pd_treg_t                                        pullin_i,
  input  pd_pkg::pd_treg_t                                        postpone_next_i,
  input  pd_pkg::pd_treg_t                                        pullin_next_i,
  input  pd_chk_pkg::pd_raa_steps_t                               raa_steps_i,
  input  pd_chk_pkg::pd_raa_steps_t                               raa_steps_late_i,
  input  pd_pkg::pd_treg_t                                        mmt_i,
  input  pd_pkg::pd_lanes_t                                       lanes_i,
  input  pd_pkg::pd_drop_t                                        drop_i,
  input  pd_pkg::pd_itime_t                                       released_i,
  output pd_chk_pkg::pd_chk_lane_t [pd_pkg::NumLanes-1:0]         lanes_o,
  output pd_chk_pkg::pd_rise_t [Cfg.NumRanks-1:0]                 rise_o,
  output pd_pkg::pd_itime_t                                       wm_o,
  output pd_pkg::pd_drop_t                                        drop_o,
  output pd_pkg::pd_itime_t                                       released_o,
  output logic [pd_pkg::NumLanes-1:0]                             raa_over_o,
  output logic [pd_pkg::NumLanes-1:0][pd_chk_pkg::CountWidth-1:0] raa_count_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes = pd_pkg::NumLanes;

  // input stage
  pd_cmd_dec_t [Lanes-1:0]       dec_now;
  pd_barrier_t                   barrier_now;
  pd_pkg::pd_lanes_t             lanes;
  pd_cmd_dec_t [Lanes-1:0]       dec;
  pd_barrier_t                   barrier;
  logic                          check;
  pd_pkg::pd_drop_t              drop;
  pd_pkg::pd_itime_t             released;
  pd_pkg::pd_itime_t [Lanes-1:0] restart;
  logic [Cfg.NumRanks-1:0]       due;
  logic [Cfg.NumRanks-1:0][Lanes-1:0] after;
  logic [Cfg.NumRanks-1:0]       debt_known;
  pd_pkg::pd_itime_t [Cfg.NumRanks-1:0] deadline;

  pd_lane_prep #(
    .Cfg       (Cfg),
    .InputStage(InputStage)
  ) u_lane_prep (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (enable_i),
    .refi_i        (refi_i),
    .lanes_i       (lanes_i),
    .drop_i        (drop_i),
    .released_i    (released_i),
    .known_i       (debt_known),
    .deadline_i    (deadline),
    .dec_o         (dec_now),
    .barrier_o     (barrier_now),
    .lanes_q       (lanes),
    .dec_q         (dec),
    .barrier_q     (barrier),
    .check_q       (check),
    .drop_q        (drop),
    .released_q    (released),
    .restart_q     (restart),
    .due_q         (due),
    .after_q       (after)
  );

  // Stamp sweep. Lanes of later clocks are never older than `released`, so a
  // stamp that it has left two epochs behind is past the horizon for good.
  pd_epoch_t epoch_q;
  pd_epoch_t epoch;
  logic      sweep;

  assign epoch = epoch_of(released);
  assign sweep = epoch != epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= epoch;
    end
  end

  // tables
  pd_ref_t [Lanes-1:0]                bank_ref;
  pd_ref_t [Lanes-1:0]                close_ref;
  pd_ref_t [Lanes-1:0]                rd_ref;
  pd_ref_t [Lanes-1:0]                wr_ref;
  pd_chk_st_e [Lanes-1:0]             act_open;
  pd_chk_st_e [Lanes-1:0]             cas_closed;
  logic [Lanes-1:0]                   row_known;
  pd_pkg::pd_row_t [Lanes-1:0]        row;
  pd_ref_t [Lanes-1:0][NumSlots-1:0]  rank_slot;
  pd_chk_st_e [Lanes-1:0][NumLegal-1:0] rank_legal;
  logic [Lanes-1:0]                   refresh_done;
  logic [Lanes-1:0]                   refresh_unknown;
  pd_ref_t [Lanes-1:0]                prev_ref;
  pd_pkg::pd_itime_t [Lanes-1:0]      prev_itime;
  pd_ref_t [Lanes-1:0]                cross_rd_ref;
  pd_ref_t [Lanes-1:0]                cross_wr_ref;
  pd_chk_st_e [Lanes-1:0]             pullin;
  logic [Lanes-1:0][CountWidth-1:0]   ahead;
  pd_rise_t [Cfg.NumRanks-1:0]        rise;
  logic                               hold;

  pd_bank_table #(
    .Cfg(Cfg)
  ) u_bank_table (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lanes_i     (lanes),
    .dec_i       (dec),
    .barrier_i   (barrier),
    .sweep_i     (sweep),
    .epoch_i     (epoch),
    .bank_ref_o  (bank_ref),
    .close_ref_o (close_ref),
    .rd_ref_o    (rd_ref),
    .wr_ref_o    (wr_ref),
    .act_open_o  (act_open),
    .cas_closed_o(cas_closed),
    .row_known_o (row_known),
    .row_o       (row)
  );

  pd_rank_table #(
    .Cfg(Cfg)
  ) u_rank_table (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lanes_i          (lanes),
    .dec_i            (dec),
    .barrier_i        (barrier),
    .sweep_i          (sweep),
    .epoch_i          (epoch),
    .slot_o           (rank_slot),
    .legal_o          (rank_legal),
    .refresh_done_o   (refresh_done),
    .refresh_unknown_o(refresh_unknown)
  );

  pd_cross_table #(
    .Cfg(Cfg)
  ) u_cross_table (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .lanes_i  (lanes),
    .dec_i    (dec),
    .barrier_i(barrier),
    .sweep_i  (sweep),
    .epoch_i  (epoch),
    .rd_ref_o (cross_rd_ref),
    .wr_ref_o (cross_wr_ref)
  );

  pd_refresh_track #(
    .Cfg(Cfg)
  ) u_refresh_track (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lanes_i        (lanes),
    .barrier_i      (barrier),
    .done_i         (refresh_done),
    .unknown_i      (refresh_unknown),
    .refi_i         (refi_i),
    .postpone_i     (postpone_i),
    .pullin_i       (pullin_i),
    .postpone_next_i(postpone_next_i),
    .pullin_next_i  (pullin_next_i),
    .due_i          (due),
    .after_i        (after),
    .restart_i      (restart),
    .known_o        (debt_known),
    .deadline_o     (deadline),
    .prev_o         (prev_ref),
    .prev_itime_o   (prev_itime),
    .pullin_o       (pullin),
    .ahead_o        (ahead),
    .rise_o         (rise),
    .hold_o         (hold)
  );

  pd_raa_track #(
    .Cfg       (Cfg),
    .InputStage(InputStage)
  ) u_raa_track (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lanes_i     (lanes_i),
    .dec_i       (dec_now),
    .barrier_i   (barrier_now),
    .steps_i     (raa_steps_i),
    .steps_late_i(raa_steps_late_i),
    .mmt_i       (mmt_i),
    .over_o      (raa_over_o),
    .count_o     (raa_count_o)
  );

  // lanes with their references
  pd_chk_lane_t [Lanes-1:0] lanes_d;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      lanes_d[k]                = '0;
      lanes_d[k].lane           = lanes[k];
      lanes_d[k].lane.row_known = 1'b0;
      lanes_d[k].lane.row       = '0;
      if (dec[k].cas) begin
        lanes_d[k].lane.row_known = row_known[k];
        lanes_d[k].lane.row       = row[k];
      end
      lanes_d[k].check = check && dec[k].valid;
      lanes_d[k].dec   = dec[k];
      lanes_d[k].slot  = rank_slot[k];
      lanes_d[k].legal = rank_legal[k];
      if (dec[k].rd) begin
        lanes_d[k].slot[6] = cross_rd_ref[k];
        lanes_d[k].slot[7] = cross_wr_ref[k];
      end else if (dec[k].wr) begin
        lanes_d[k].slot[5] = cross_wr_ref[k];
        lanes_d[k].slot[6] = cross_rd_ref[k];
      end
      if (dec[k].act || dec[k].cas) begin
        lanes_d[k].slot[SlotBank]  = bank_ref[k];
        lanes_d[k].slot[SlotClose] = close_ref[k];
        lanes_d[k].legal[pd_pkg::R_ILL_ACT_OPEN]   = act_open[k];
        lanes_d[k].legal[pd_pkg::R_ILL_CAS_CLOSED] = cas_closed[k];
      end else if (dec[k].pre) begin
        lanes_d[k].slot[SlotBank] = bank_ref[k];
        lanes_d[k].slot[2]        = rd_ref[k];
        lanes_d[k].slot[3]        = wr_ref[k];
      end else if (dec[k].all_banks || dec[k].index_banks) begin
        lanes_d[k].slot[SlotBank] = bank_ref[k];
        lanes_d[k].legal[pd_pkg::R_ILL_REF_OPEN] = bank_ref[k].st;
        if (dec[k].refab || dec[k].refsb) begin
          lanes_d[k].slot[SlotClose] = prev_ref[k];
        end
      end
      lanes_d[k].pullin     = pullin[k];
      lanes_d[k].prev_itime = prev_itime[k];
      lanes_d[k].ahead  = ahead[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_o    <= '0;
      rise_o     <= '0;
      wm_o       <= '0;
      drop_o     <= '0;
      released_o <= '0;
    end else begin
      lanes_o    <= lanes_d;
      for (int unsigned r = 0; r < Cfg.NumRanks; r++) begin
        rise_o[r]       <= rise[r];
        rise_o[r].valid <= rise[r].valid && check;
      end
      drop_o     <= drop;
      released_o <= released;
      if (!hold) begin
        wm_o <= released;
      end
    end
  end

endmodule
