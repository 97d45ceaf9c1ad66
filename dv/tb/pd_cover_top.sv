module pd_cover_top #(
  parameter int unsigned NumSubch = 2,
  parameter int unsigned SlotBits = $bits(pd_pkg::pd_slot_t)
) (
  input logic                                                          clk_i,
  input logic                                                          rst_ni,
  input logic [NumSubch-1:0][pd_pkg::PhasesPerClock-1:0][SlotBits-1:0] tap_i,
  input logic                                                          systime_load_i
);

  logic any_command;

  // the valid flag leads the slot struct
  always_comb begin
    any_command = 1'b0;
    for (int subch = 0; subch < NumSubch; subch++) begin
      for (int phase = 0; phase < pd_pkg::PhasesPerClock; phase++) begin
        any_command |= tap_i[subch][phase][SlotBits-1];
      end
    end
  end

  cp_load_with_command :
  cover property (@(posedge clk_i) disable iff (!rst_ni) systime_load_i && any_command);

endmodule

bind pd_top pd_cover_top #(
    .NumSubch(Cfg.NumSubch),
    .SlotBits($bits(slot_t))
) u_cover (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .tap_i         (tap_i),
  .systime_load_i(systime_load_i)
);
