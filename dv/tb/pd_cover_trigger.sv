module pd_cover_trigger (
  input logic            clk_i,
  input logic            rst_ni,
  input pd_pkg::pd_rec_t rec_o
);

  cp_trig_last_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rec_o.valid && rec_o.itime[2:0] == 3'(pd_pkg::PhasesPerClock - 1));

endmodule

bind pd_trigger pd_cover_trigger u_cover (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .rec_o (rec_o)
);
