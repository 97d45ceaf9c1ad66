module pd_trig_regs #(
    parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
    parameter type             ureg_req_t = pd_pkg::pd_ureg_req_t,
    parameter type             ureg_rsp_t = pd_pkg::pd_ureg_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input ureg_req_t req_i,
    output ureg_rsp_t rsp_o,
    output logic arm_o,
    output pd_trig_pkg::pd_trig_cmp_t [Cfg.TrigComparators-1:0] cmp_o,
    output pd_trig_pkg::pd_trig_state_cfg_t [Cfg.TrigStates-1:0] state_o,
    output pd_trig_pkg::pd_trig_common_t common_o,
    input pd_trig_pkg::pd_trig_state_t state_i,
    input logic [pd_trig_pkg::NumCounters-1:0][pd_trig_pkg::CounterWidth-1:0] counter_i,
    input logic [7:0] fires_inc_i,
    input logic [7:0] lost_inc_i
);

  import pd_pkg::*;
  import pd_trig_pkg::*;

  localparam int unsigned NumCmp = Cfg.TrigComparators;
  localparam int unsigned NumStates = Cfg.TrigStates;

  // word index of each register group in the window
  localparam int unsigned WordCtrl = 0;
  localparam int unsigned WordStatus = 1;
  localparam int unsigned WordFires = 2;
  localparam int unsigned WordLost = 3;
  localparam int unsigned WordViolSel = 4;
  localparam int unsigned WordCross = 12;
  localparam int unsigned WordCounterCfg = 16;
  localparam int unsigned WordThreshold = 20;
  localparam int unsigned WordCounter = 24;
  localparam int unsigned WordCmp = 64;
  localparam int unsigned WordsPerCmp = 8;
  localparam int unsigned WordState = 512;
  localparam int unsigned WordsPerState = 16;

  typedef logic [UnitAddrWidth-1:0] word_t;

  // configuration
  logic                               arm_q;
  logic                               ignored_q;
  pd_trig_cmp_t       [   NumCmp-1:0] cmp_q;
  pd_trig_state_cfg_t [NumStates-1:0] state_q;
  pd_trig_common_t                    common_q;

  word_t                              addr;
  logic               [         31:0] wdata;
  logic                               config_write;
  ureg_rsp_t                          rsp_d;

  assign addr = req_i.addr;
  assign wdata = req_i.wdata;
  assign config_write = req_i.write && rsp_o.hit && (int'(addr) >= WordViolSel) &&
      !(int'(addr) >= WordCounter && int'(addr) < WordCounter + NumCounters);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q     <= 1'b0;
      ignored_q <= 1'b0;
      cmp_q     <= '0;
      state_q   <= '0;
      common_q  <= '0;
    end else begin
      if (req_i.write && int'(addr) == WordCtrl) begin
        arm_q <= wdata[0];
      end

      if (req_i.write && int'(addr) == WordCtrl && wdata[0] && !arm_q) begin
        ignored_q <= 1'b0;
      end else if (config_write && arm_q) begin
        ignored_q <= 1'b1;
      end

      if (config_write && !arm_q) begin
        // shared settings
        for (int index = 0; index < NumViolSel; index++) begin
          if (int'(addr) == WordViolSel + 2 * index) begin
            common_q.viol_sel[index][31:0] <= wdata;
          end
          if (int'(addr) == WordViolSel + 2 * index + 1) begin
            common_q.viol_sel[index][63:32] <= {21'd0, wdata[NumRules-33:0]};
          end
        end
        for (int index = 0; index < NumCross; index++) begin
          if (int'(addr) == WordCross + index) begin
            common_q.cross_terms[index].cmp_a <= wdata[4:0];
            common_q.cross_terms[index].cmp_b <= wdata[12:8];
          end
        end
        for (int index = 0; index < NumCounters; index++) begin
          if (int'(addr) == WordCounterCfg + index) begin
            common_q.counter[index].cmp    <= wdata[4:0];
            common_q.counter[index].clocks <= wdata[8];
          end
          if (int'(addr) == WordThreshold + index) begin
            common_q.counter[index].threshold <= wdata;
          end
        end

        // comparators
        for (int index = 0; index < NumCmp; index++) begin
          if (addr[UnitAddrWidth-1:3] == 7'(WordCmp / WordsPerCmp + index)) begin
            case (addr[2:0])
              3'd0: cmp_q[index].mask[31:0] <= wdata;
              3'd1: cmp_q[index].mask[63:32] <= wdata;
              3'd2: cmp_q[index].mask[95:64] <= wdata;
              3'd3: cmp_q[index].match[31:0] <= wdata;
              3'd4: cmp_q[index].match[63:32] <= wdata;
              3'd5: cmp_q[index].match[95:64] <= wdata;
              3'd6: begin
                cmp_q[index].subch <= wdata[2:0];
                cmp_q[index].any   <= wdata[3];
              end
              default: ;
            endcase
          end
        end

        // states
        for (int index = 0; index < NumStates; index++) begin
          if (addr[UnitAddrWidth-1:4] == 6'(WordState / WordsPerState + index)) begin
            for (int branch = 0; branch < NumBranches; branch++) begin
              if (addr[3:2] == 2'(branch)) begin
                case (addr[1:0])
                  2'd0: state_q[index].branch[branch].select <= wdata;
                  2'd1: state_q[index].branch[branch].cond <= cond_from_word(wdata);
                  2'd2: state_q[index].branch[branch].count <= wdata[OccWidth-1:0];
                  default: state_q[index].branch[branch].action <= action_from_word(wdata);
                endcase
              end
            end
            if (addr[3:0] == 4'd8) begin
              state_q[index].timeout <= wdata[TimeoutWidth-1:0];
            end
            if (addr[3:0] == 4'd9) begin
              state_q[index].timeout_action <= action_from_word(wdata);
            end
          end
        end
      end
    end
  end

  // clearing counters
  logic [31:0] fires;
  logic [31:0] lost;

  pd_sat_counter #(
      .CountWidth(32),
      .IncWidth  (8)
  ) u_fires (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(req_i.write && int'(addr) == WordFires),
      .inc_i  (fires_inc_i),
      .count_o(fires)
  );

  pd_sat_counter #(
      .CountWidth(32),
      .IncWidth  (8)
  ) u_lost (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(req_i.write && int'(addr) == WordLost),
      .inc_i  (lost_inc_i),
      .count_o(lost)
  );

  // read decode
  logic [MaxComparators-1:0] built_cmp;

  always_comb begin
    built_cmp = '0;
    for (int index = 0; index < NumCmp; index++) begin
      built_cmp[index] = 1'b1;
    end
  end

  always_comb begin
    rsp_d       = '0;
    rsp_d.hit   = 1'b0;
    rsp_d.rdata = '0;
    if (int'(addr) == WordCtrl) begin
      rsp_d.hit   = 1'b1;
      rsp_d.rdata = {31'd0, arm_q};
    end
    if (int'(addr) == WordStatus) begin
      rsp_d.hit   = 1'b1;
      rsp_d.rdata = {26'd0, ignored_q, arm_q, state_i};
    end
    if (int'(addr) == WordFires) begin
      rsp_d.hit   = 1'b1;
      rsp_d.rdata = fires;
    end
    if (int'(addr) == WordLost) begin
      rsp_d.hit   = 1'b1;
      rsp_d.rdata = lost;
    end
    for (int index = 0; index < NumViolSel; index++) begin
      if (int'(addr) == WordViolSel + 2 * index) begin
        rsp_d.hit   = 1'b1;
        rsp_d.rdata = common_q.viol_sel[index][31:0];
      end
      if (int'(addr) == WordViolSel + 2 * index + 1) begin
        rsp_d.hit   = 1'b1;
        rsp_d.rdata = common_q.viol_sel[index][63:32];
      end
    end
    for (int index = 0; index < NumCross; index++) begin
      if (int'(addr) == WordCross + index) begin
        rsp_d.hit = 1'b1;
        rsp_d.rdata = {
          19'd0, common_q.cross_terms[index].cmp_b, 3'd0, common_q.cross_terms[index].cmp_a
        };
      end
    end
    for (int index = 0; index < NumCounters; index++) begin
      if (int'(addr) == WordCounterCfg + index) begin
        rsp_d.hit   = 1'b1;
        rsp_d.rdata = {23'd0, common_q.counter[index].clocks, 3'd0, common_q.counter[index].cmp};
      end
      if (int'(addr) == WordThreshold + index) begin
        rsp_d.hit   = 1'b1;
        rsp_d.rdata = common_q.counter[index].threshold;
      end
      if (int'(addr) == WordCounter + index) begin
        rsp_d.hit   = 1'b1;
        rsp_d.rdata = counter_i[index];
      end
    end
    for (int index = 0; index < NumCmp; index++) begin
      if (addr[UnitAddrWidth-1:3] == 7'(WordCmp / WordsPerCmp + index)) begin
        rsp_d.hit = 1'b1;
        case (addr[2:0])
          3'd0: rsp_d.rdata = cmp_q[index].mask[31:0];
          3'd1: rsp_d.rdata = cmp_q[index].mask[63:32];
          3'd2: rsp_d.rdata = cmp_q[index].mask[95:64];
          3'd3: rsp_d.rdata = cmp_q[index].match[31:0];
          3'd4: rsp_d.rdata = cmp_q[index].match[63:32];
          3'd5: rsp_d.rdata = cmp_q[index].match[95:64];
          3'd6: rsp_d.rdata = {28'd0, cmp_q[index].any, cmp_q[index].subch};
          default: rsp_d.rdata = '0;
        endcase
      end
    end
    for (int index = 0; index < NumStates; index++) begin
      if (addr[UnitAddrWidth-1:4] == 6'(WordState / WordsPerState + index)) begin
        rsp_d.hit = 1'b1;
        case (addr[3:0])
          4'd0: rsp_d.rdata = state_q[index].branch[0].select & built_cmp;
          4'd1: rsp_d.rdata = cond_to_word(state_q[index].branch[0].cond);
          4'd2: rsp_d.rdata = 32'(state_q[index].branch[0].count);
          4'd3: rsp_d.rdata = action_to_word(state_q[index].branch[0].action);
          4'd4: rsp_d.rdata = state_q[index].branch[1].select & built_cmp;
          4'd5: rsp_d.rdata = cond_to_word(state_q[index].branch[1].cond);
          4'd6: rsp_d.rdata = 32'(state_q[index].branch[1].count);
          4'd7: rsp_d.rdata = action_to_word(state_q[index].branch[1].action);
          4'd8: rsp_d.rdata = 32'(state_q[index].timeout);
          4'd9: rsp_d.rdata = action_to_word(state_q[index].timeout_action);
          default: rsp_d.rdata = '0;
        endcase
      end
    end
  end

  // The response register follows the address, which holds through an
  // access, so its hit also qualifies the write of the completing clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
    end else begin
      rsp_o <= rsp_d;
    end
  end

  // reads are answered from the address alone
  logic unused_read;
  assign unused_read = req_i.read;

  assign arm_o    = arm_q;
  assign cmp_o    = cmp_q;
  assign state_o  = state_q;
  assign common_o = common_q;

`ifndef SYNTHESIS
  ap_write_address_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.write |-> $stable(req_i.addr));

  ap_config_held_while_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_q && $past(
      arm_q
  ) |-> $stable(
      cmp_q
  ) && $stable(
      state_q
  ) && $stable(
      common_q
  ));
`endif

endmodule
