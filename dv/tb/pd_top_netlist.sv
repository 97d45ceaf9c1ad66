// Stands in for pd_top when tb_top runs on the synthesized netlist of
// syn/pd_top_reduced.sv. The packer is kept as a module of its own in that
// netlist, and its lines are passed up under the names that the testbench's
// monitor reads.
module pd_top #(
  parameter pd_pkg::pd_cfg_t Cfg       = pd_pkg::PdDefaultCfg,
  parameter type             axi_req_t = pd_pkg::pd_axi_req_t,
  parameter type             axi_rsp_t = pd_pkg::pd_axi_rsp_t
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  pd_pkg::pd_slot_t     [Cfg.NumSubch-1:0][ 7:0] tap_i,
  input  logic                 [            63:0]       systime_i,
  input  logic                                          systime_load_i,
  input  logic                                          trig_i,
  output logic                                          trig_o,
  input  pd_pkg::pd_apb_req_t                           apb_req_i,
  output pd_pkg::pd_apb_rsp_t                           apb_rsp_o,
  output axi_req_t                                      axi_req_o,
  input  axi_rsp_t                                      axi_rsp_i,
  output logic                                          irq_o
);

  import pd_pkg::*;

  if ($bits(axi_req_t) != $bits(pd_axi_req128_t) || $bits(axi_rsp_t) != $bits(pd_axi_rsp128_t) ||
      Cfg.NumSubch != PdMinCfg.NumSubch) begin : g_build
    $fatal(1, "pd_top netlist: only the reduced build (one subchannel, 128-bit AXI) was synthesized");
  end

  pd_top_reduced u_netlist (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tap_i         (tap_i),
    .systime_i     (systime_i),
    .systime_load_i(systime_load_i),
    .trig_i        (trig_i),
    .trig_o        (trig_o),
    .apb_req_i     (apb_req_i),
    .apb_rsp_o     (apb_rsp_o),
    .axi_req_o     (axi_req_o),
    .axi_rsp_i     (axi_rsp_i),
    .irq_o         (irq_o)
  );

  // packer lines for the monitor
  // The space after the macro ends the instance name, which the netlist
  // writes as an escaped identifier.
  pd_line_t [LinesPerClock-1:0] packer_lines;
  pd_line_t                     packer_open_line;

  assign packer_lines     = u_netlist.`PD_NETLIST_PACKER .lines_o;
  assign packer_open_line = u_netlist.`PD_NETLIST_PACKER .open_line_o;

  // capture and hold state for the end-of-capture tests, from the packer's
  // inputs; the netlist keeps no net for the ring's ending signal, so it reads
  // unknown here
  logic capturing;
  logic packer_hold;
  logic ending;

  assign capturing   = u_netlist.`PD_NETLIST_PACKER .capturing_i;
  assign packer_hold = u_netlist.`PD_NETLIST_PACKER .hold_i;
  assign ending      = 1'bx;

  // control outputs known from the first clock edge in reset on
  logic reset_seen;
  logic reset_done;
  int   known_clocks;

  initial begin
    reset_seen   = 1'b0;
    reset_done   = 1'b0;
    known_clocks = 0;
  end

  always @(negedge rst_ni) reset_seen = 1'b1;

  always @(posedge clk_i) begin
    if (reset_seen) begin
      if ($isunknown({trig_o, irq_o, apb_rsp_o.pready, apb_rsp_o.pslverr})) begin
        $error("netlist: trig_o, irq_o or the APB response unknown (%b%b%b%b)", trig_o, irq_o,
               apb_rsp_o.pready, apb_rsp_o.pslverr);
      end
      if ($isunknown({axi_req_o.aw_valid, axi_req_o.w_valid, axi_req_o.b_ready, axi_req_o.ar_valid,
                      axi_req_o.r_ready})) begin
        $error("netlist: an AXI valid or ready unknown (aw %b w %b b %b ar %b r %b)", axi_req_o.aw_valid,
               axi_req_o.w_valid, axi_req_o.b_ready, axi_req_o.ar_valid, axi_req_o.r_ready);
      end
      if (axi_req_o.w_valid && $isunknown(axi_req_o.w.last)) begin
        $error("netlist: WLAST unknown with WVALID high");
      end
      known_clocks <= known_clocks + 1;
      if (rst_ni && !reset_done) begin
        reset_done <= 1'b1;
        $display("netlist: control outputs checked in %0d clocks of reset, checked in every clock after", known_clocks);
      end
    end
  end

endmodule
