module pd_margin_min #(
  parameter pd_pkg::pd_cfg_t Cfg = pd_pkg::PdDefaultCfg
) (
  input  logic                                                         clk_i,
  input  logic                                                         rst_ni,
  input  pd_chk_pkg::pd_mcand_t [Cfg.NumSubch-1:0][pd_pkg::NumRules-1:0] rule_min_i,
  input  pd_chk_pkg::pd_mcand_t [Cfg.NumSubch-1:0]                     sample_i,
  input  logic [pd_pkg::NumRules-1:0]                                  min_clear_i,
  output pd_pkg::pd_margin_t [pd_pkg::NumRules-1:0]                    min_margin_o,
  output pd_pkg::pd_margin_t                                           margin_sample_o
);

  import pd_chk_pkg::*;

  localparam int unsigned Subchs     = Cfg.NumSubch;
  localparam int unsigned Rules      = pd_pkg::NumRules;

  localparam int unsigned Width = 2 ** $clog2(Subchs < 2 ? 2 : Subchs);

  // Keys order candidates as plain unsigned numbers: invalid last, then by
  // signed margin, then by time and subchannel for the rule minimum, by tag
  // for the sample.
  function automatic logic [MarginWidth:0] margin_key(logic valid,
                                                      logic signed [MarginWidth-1:0] margin);
    return {!valid, !margin[MarginWidth-1], margin[MarginWidth-2:0]};
  endfunction

  function automatic pd_mcand_t first_by_time(pd_mcand_t a, pd_mcand_t b);
    return {margin_key(a.valid, a.margin), a.itime, a.subch} <=
           {margin_key(b.valid, b.margin), b.itime, b.subch} ? a : b;
  endfunction

  function automatic pd_mcand_t first_by_tag(pd_mcand_t a, pd_mcand_t b);
    return {margin_key(a.valid, a.margin), a.rule, a.subch, a.rank, a.bg, a.bank} <=
           {margin_key(b.valid, b.margin), b.rule, b.subch, b.rank, b.bg, b.bank} ? a : b;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // the readout carries no internal time
  function automatic pd_pkg::pd_margin_t to_margin(pd_mcand_t cand);
    pd_pkg::pd_margin_t result;
    result.valid  = cand.valid;
    result.margin = cand.margin;
    result.rule   = cand.rule;
    result.subch  = cand.subch;
    result.rank   = cand.rank;
    result.bg     = cand.bg;
    result.bank   = cand.bank;
    result.ts     = cand.ts;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // smallest of the clock over subchannels
  pd_mcand_t [Rules-1:0] clock_min_d;
  pd_mcand_t             sample_d;

  always_comb begin
    pd_mcand_t [Width-1:0] level;
    for (int unsigned r = 0; r < Rules; r++) begin
      level = '0;
      for (int unsigned s = 0; s < Subchs; s++) begin
        level[s] = rule_min_i[s][r];
      end
      for (int unsigned width = Width; width > 1; width = width / 2) begin
        for (int unsigned i = 0; i < width / 2; i++) begin
          level[i] = first_by_time(level[2*i], level[2*i+1]);
        end
      end
      clock_min_d[r] = level[0];
    end
    level = '0;
    for (int unsigned s = 0; s < Subchs; s++) begin
      level[s] = sample_i[s];
    end
    for (int unsigned width = Width; width > 1; width = width / 2) begin
      for (int unsigned i = 0; i < width / 2; i++) begin
        level[i] = first_by_tag(level[2*i], level[2*i+1]);
      end
    end
    sample_d = level[0];
  end

  pd_mcand_t [Rules-1:0] clock_min_q;
  pd_mcand_t [Rules-1:0] min_q;

  // A clear and a candidate of the same clock leave the candidate as the new
  // minimum, as a counter's clear meets its event.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_min_q     <= '0;
      min_q           <= '0;
      margin_sample_o <= '0;
    end else begin
      clock_min_q     <= clock_min_d;
      margin_sample_o <= to_margin(sample_d);
      for (int unsigned r = 0; r < Rules; r++) begin
        logic below;
        below = clock_min_q[r].valid &&
                {margin_key(1'b1, clock_min_q[r].margin), clock_min_q[r].itime,
                 clock_min_q[r].subch} <
                {margin_key(min_q[r].valid, min_q[r].margin), min_q[r].itime, min_q[r].subch};
        if (below || (min_clear_i[r] && clock_min_q[r].valid)) begin
          min_q[r] <= clock_min_q[r];
        end else if (min_clear_i[r]) begin
          min_q[r] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < Rules; r++) begin
      min_margin_o[r] = to_margin(min_q[r]);
    end
  end

`ifndef SYNTHESIS
  for (genvar r = 0; r < Rules; r++) begin : g_assert
    ap_min_rule: assert property (@(posedge clk_i) disable iff (!rst_ni)
      min_q[r].valid |-> min_q[r].rule == pd_pkg::pd_rule_e'(r));
    ap_min_falls: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(min_q[r].valid) && !$past(min_clear_i[r]) && min_q[r].valid |->
      min_q[r].margin <= $past(min_q[r].margin));
  end
`endif

endmodule
