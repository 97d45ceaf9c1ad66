module pd_lane_prep #(
  parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
  parameter bit              InputStage = 1'b0
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  input  logic                                             enable_i,
  input  pd_pkg::pd_treg_t                                 refi_i,
  input  pd_pkg::pd_lanes_t                                lanes_i,
  input  pd_pkg::pd_drop_t                                 drop_i,
  input  pd_pkg::pd_itime_t                                released_i,
  input  logic [Cfg.NumRanks-1:0]                          known_i,
  input  pd_pkg::pd_itime_t [Cfg.NumRanks-1:0]             deadline_i,
  output pd_chk_pkg::pd_cmd_dec_t [pd_pkg::NumLanes-1:0]   dec_o,
  output pd_chk_pkg::pd_barrier_t                          barrier_o,
  output pd_pkg::pd_lanes_t                                lanes_q,
  output pd_chk_pkg::pd_cmd_dec_t [pd_pkg::NumLanes-1:0]   dec_q,
  output pd_chk_pkg::pd_barrier_t                          barrier_q,
  output logic                                             check_q,
  output pd_pkg::pd_drop_t                                 drop_q,
  output pd_pkg::pd_itime_t                                released_q,
  output pd_pkg::pd_itime_t [pd_pkg::NumLanes-1:0]         restart_q,
  output logic [Cfg.NumRanks-1:0]                          due_q,
  output logic [Cfg.NumRanks-1:0][pd_pkg::NumLanes-1:0]    after_q
);

  import pd_chk_pkg::*;

  localparam int unsigned Lanes      = pd_pkg::NumLanes;
  localparam int unsigned Ranks      = Cfg.NumRanks;

  // decode
  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      logic in_range;
      in_range = int'(lanes_i[j].rank) < Cfg.NumRanks &&
                 int'(lanes_i[j].bg) < Cfg.NumBankGroups &&
                 int'(lanes_i[j].bank) < Cfg.NumBanksPerGroup;
      dec_o[j] = decode(lanes_i[j], in_range);
    end
  end

  // unknown-state barriers
  logic enable_q;

  pd_drop_queue #(
    .Cfg(Cfg)
  ) u_drop_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_rise_i(enable_i && !enable_q),
    .drop_i       (drop_i),
    .lanes_i      (lanes_i),
    .released_i   (released_i),
    .deadline_i   (deadline_i),
    .barrier_o    (barrier_o)
  );

  // Refresh deadlines against this clock's lanes and released time. With
  // InputStage the tracker judges them a clock later and ignores them for a
  // rank whose deadline moved in between. The lanes of one clock lie within a
  // few clocks of `released`, so the order compare is narrow. The rise sits
  // before the first valid lane after it, and an empty lane does not move it
  // ahead of a drop that the drop queue places at the end of the clock.
  logic [Ranks-1:0]            due_d;
  logic [Ranks-1:0][Lanes-1:0] after_d;

  always_comb begin
    for (int unsigned r = 0; r < Ranks; r++) begin
      due_d[r] = known_i[r] && refi_i != '0 && deadline_i[r] < released_i;
      for (int unsigned j = 0; j < Lanes; j++) begin
        logic [OrderWidth-1:0] diff;
        diff = lanes_i[j].itime[OrderWidth-1:0] - deadline_i[r][OrderWidth-1:0];
        after_d[r][j] = lanes_i[j].valid && !diff[OrderWidth-1] && diff != '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  // With InputStage the lanes and what was worked out for them are registered,
  // which costs a clock of latency and takes the compares out of the tables'
  // clock. Without it they pass straight through.
  pd_pkg::pd_itime_t [Lanes-1:0] restart_d;

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      restart_d[j] = lanes_i[j].itime + pd_pkg::pd_itime_t'(refi_i);
    end
  end

  if (InputStage) begin : g_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lanes_q        <= '0;
        dec_q          <= '0;
        barrier_q      <= '0;
        check_q        <= 1'b0;
        drop_q         <= '0;
        released_q     <= '0;
        restart_q      <= '0;
        due_q          <= '0;
        after_q        <= '0;
      end else begin
        lanes_q        <= lanes_i;
        dec_q          <= dec_o;
        barrier_q      <= barrier_o;
        check_q        <= enable_i;
        drop_q         <= drop_i;
        released_q     <= released_i;
        restart_q      <= restart_d;
        due_q          <= due_d;
        after_q        <= after_d;
      end
    end
  end else begin : g_through
    assign lanes_q        = lanes_i;
    assign dec_q          = dec_o;
    assign barrier_q      = barrier_o;
    assign check_q        = enable_i;
    assign drop_q         = drop_i;
    assign released_q     = released_i;
    assign restart_q      = restart_d;
    assign due_q          = due_d;
    assign after_q        = after_d;
  end

endmodule
