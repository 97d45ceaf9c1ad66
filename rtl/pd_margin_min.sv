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
  localparam int unsigned OrderWidth = 16;

  // helpers take whole structs and read a few fields
  /* verilator lint_off UNUSEDSIGNAL */

  // Candidates of one clock lie within a few clocks of each other, so a
  // narrow time compare orders them.
  function automatic logic earlier(pd_pkg::pd_itime_t a, pd_pkg::pd_itime_t b);
    logic [OrderWidth-1:0] diff;
    diff = a[OrderWidth-1:0] - b[OrderWidth-1:0];
    return diff[OrderWidth-1];
  endfunction

  function automatic logic first_of_clock(pd_mcand_t a, pd_mcand_t b);
    if (!b.valid) begin
      return a.valid;
    end else if (!a.valid) begin
      return 1'b0;
    end else if (a.margin != b.margin) begin
      return a.margin < b.margin;
    end else if (a.itime != b.itime) begin
      return earlier(a.itime, b.itime);
    end
    return a.subch < b.subch;
  endfunction

  function automatic logic sample_before(pd_mcand_t a, pd_mcand_t b);
    if (!b.valid) begin
      return a.valid;
    end else if (!a.valid) begin
      return 1'b0;
    end else if (a.margin != b.margin) begin
      return a.margin < b.margin;
    end
    return {a.rule, a.subch, a.rank, a.bg, a.bank} < {b.rule, b.subch, b.rank, b.bg, b.bank};
  endfunction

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
    for (int unsigned r = 0; r < Rules; r++) begin
      clock_min_d[r] = '0;
      for (int unsigned s = 0; s < Subchs; s++) begin
        if (first_of_clock(rule_min_i[s][r], clock_min_d[r])) begin
          clock_min_d[r] = rule_min_i[s][r];
        end
      end
    end
    sample_d = '0;
    for (int unsigned s = 0; s < Subchs; s++) begin
      if (sample_before(sample_i[s], sample_d)) begin
        sample_d = sample_i[s];
      end
    end
  end

  pd_mcand_t [Rules-1:0] clock_min_q;
  pd_mcand_t [Rules-1:0] min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_min_q     <= '0;
      min_q           <= '0;
      margin_sample_o <= '0;
    end else begin
      clock_min_q     <= clock_min_d;
      margin_sample_o <= to_margin(sample_d);
      for (int unsigned r = 0; r < Rules; r++) begin
        pd_mcand_t held;
        pd_mcand_t cand;
        held = min_clear_i[r] ? '0 : min_q[r];
        cand = clock_min_q[r];
        // strictly smaller, or equal and earlier, replaces the held minimum
        if (cand.valid && (!held.valid || cand.margin < held.margin ||
                           (cand.margin == held.margin &&
                            (cand.itime < held.itime ||
                             (cand.itime == held.itime && cand.subch < held.subch))))) begin
          min_q[r] <= cand;
        end else begin
          min_q[r] <= held;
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
