module pd_cover_side_queue (
  input logic            clk_i,
  input logic            rst_ni,
  input logic            capture_i,
  input logic            sw_trigger_i,
  input pd_pkg::pd_rec_t seq_trig_rec_i
);

  cp_soft_seq_trigger :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    capture_i && sw_trigger_i && seq_trig_rec_i.valid);

endmodule

bind pd_side_queue pd_cover_side_queue u_cover (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .capture_i     (capture_i),
  .sw_trigger_i  (sw_trigger_i),
  .seq_trig_rec_i(seq_trig_rec_i)
);
