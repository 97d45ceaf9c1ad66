// pd_merge_leaf with the entry type and key width that pd_merger gives it in
// the default build, the rest set per leaf with -G
module pd_merge_leaf_default
  import pd_pkg::*;
#(
    parameter  int unsigned RelBits    = 10,
    parameter  int unsigned InWidth    = 1,
    parameter  int unsigned Width      = 1,
    parameter  int unsigned Depth      = 2,
    parameter  bit          TrigBound  = 1'b0,
    localparam int unsigned KeyWidth   = RelBits + 2 + $bits(pd_class_e) + $bits(pd_subch_t),
    localparam int unsigned SpareWidth = 32 - (KeyWidth + $bits(pd_rec_t)) % 32,
    localparam int unsigned HiWidth    = ITimeWidth - RelBits,
    localparam int unsigned CountWidth = $clog2(Width + 1),
    localparam int unsigned EntryWidth = SpareWidth + KeyWidth + $bits(pd_rec_t)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                step_i,
    input  logic                                jump_i,
    input  logic    [   HiWidth-1:0]            base_hi_i,
    input  logic    [   HiWidth-1:0]            base_next_hi_i,
    input  pd_rec_t [   InWidth-1:0]            recs_i,
    input  pd_itime_t                           bound_i,
    input  pd_itime_t                           trig_bound_i,
    output logic    [CountWidth-1:0]            credit_o,
    input  logic                                ready_i,
    output logic    [     Width-1:0][EntryWidth-1:0] out_entries_o,
    output logic    [CountWidth-1:0]            out_count_o,
    output logic    [  KeyWidth-1:0]            out_bound_o,
    output logic    [  KeyWidth-1:0]            ahead_bound_o,
    output logic    [   HiWidth-1:0]            wm_hi_o
);

  typedef struct packed {
    logic [SpareWidth-1:0] spare;
    logic [KeyWidth-1:0]   key;
    pd_rec_t               rec;
  } entry_t;

  entry_t [Width-1:0] entries;

  pd_merge_leaf #(
      .entry_t  (entry_t),
      .KeyWidth (KeyWidth),
      .RelBits  (RelBits),
      .InWidth  (InWidth),
      .Width    (Width),
      .Depth    (Depth),
      .BoundLate(1'b0),
      .TrigBound(TrigBound)
  ) u_leaf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (step_i),
      .jump_i        (jump_i),
      .base_hi_i     (base_hi_i),
      .base_next_hi_i(base_next_hi_i),
      .recs_i        (recs_i),
      .bound_i       (bound_i),
      .trig_bound_i  (trig_bound_i),
      .credit_o      (credit_o),
      .ready_i       (ready_i),
      .out_entries_o (entries),
      .out_count_o   (out_count_o),
      .out_bound_o   (out_bound_o),
      .ahead_bound_o (ahead_bound_o),
      .wm_hi_o       (wm_hi_o)
  );

  assign out_entries_o = entries;

endmodule
