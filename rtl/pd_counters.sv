module pd_counters #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic [    Cfg.NumSubch-1:0][ 3:0] skid_drop_inc_i,
  input  logic [    Cfg.NumSubch-1:0][ 7:0] trace_drop_inc_i,
  input  logic [                 7:0]       side_drop_inc_i,
  input  logic [                15:0]       skipped_inc_i,
  input  logic [pd_pkg::NumRules-1:0][ 7:0] viol_inc_i,
  input  logic [    Cfg.NumSubch-1:0]       skid_clear_i,
  input  logic [    Cfg.NumSubch-1:0]       trace_clear_i,
  input  logic                              side_clear_i,
  input  logic                              skipped_clear_i,
  input  logic [pd_pkg::NumRules-1:0]       viol_clear_i,
  output logic [    Cfg.NumSubch-1:0][31:0] skid_drops_o,
  output logic [    Cfg.NumSubch-1:0][31:0] trace_drops_o,
  output logic [                31:0]       side_drops_o,
  output logic [                31:0]       skipped_checks_o,
  output logic [pd_pkg::NumRules-1:0][31:0] viol_count_o
);

  localparam int unsigned CountWidth = 32;

  // Increments are registered first, so every adder starts at a flop. A count
  // therefore lands one clock after its increment arrives, and a clearing
  // write keeps the increment that arrived in the clock before it.
  logic [Cfg.NumSubch-1:0][3:0] skid_inc_q;
  logic [Cfg.NumSubch-1:0][7:0] trace_inc_q;
  logic [             7:0]      side_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_inc_q  <= '0;
      trace_inc_q <= '0;
      side_inc_q  <= '0;
    end else begin
      skid_inc_q  <= skid_drop_inc_i;
      trace_inc_q <= trace_drop_inc_i;
      side_inc_q  <= side_drop_inc_i;
    end
  end

  // loss counters
  for (genvar subch = 0; subch < Cfg.NumSubch; subch++) begin : gen_subch
    pd_sat_counter #(
      .CountWidth(CountWidth),
      .IncWidth  (4)
    ) u_skid_drops (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(skid_clear_i[subch]),
      .inc_i  (skid_inc_q[subch]),
      .count_o(skid_drops_o[subch])
    );

    pd_sat_counter #(
      .CountWidth(CountWidth),
      .IncWidth  (8)
    ) u_trace_drops (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(trace_clear_i[subch]),
      .inc_i  (trace_inc_q[subch]),
      .count_o(trace_drops_o[subch])
    );
  end

  pd_sat_counter #(
    .CountWidth(CountWidth),
    .IncWidth  (8)
  ) u_side_drops (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(side_clear_i),
    .inc_i  (side_inc_q),
    .count_o(side_drops_o)
  );

  // checker counters
  if (Cfg.HasChecker) begin : gen_checker
    logic [                15:0]      skipped_inc_q;
    logic [pd_pkg::NumRules-1:0][7:0] viol_inc_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        skipped_inc_q <= '0;
        viol_inc_q    <= '0;
      end else begin
        skipped_inc_q <= skipped_inc_i;
        viol_inc_q    <= viol_inc_i;
      end
    end

    pd_sat_counter #(
      .CountWidth(CountWidth),
      .IncWidth  (16)
    ) u_skipped_checks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(skipped_clear_i),
      .inc_i  (skipped_inc_q),
      .count_o(skipped_checks_o)
    );

    for (genvar rule = 0; rule < pd_pkg::NumRules; rule++) begin : gen_rule
      pd_sat_counter #(
        .CountWidth(CountWidth),
        .IncWidth  (8)
      ) u_viol_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(viol_clear_i[rule]),
        .inc_i  (viol_inc_q[rule]),
        .count_o(viol_count_o[rule])
      );
    end
  end else begin : gen_no_checker
    logic unused_checker_inputs;

    assign skipped_checks_o      = '0;
    assign viol_count_o          = '0;
    assign unused_checker_inputs = ^{skipped_inc_i, viol_inc_i, skipped_clear_i, viol_clear_i};
  end

endmodule
