module tb_apb_checker #(
  parameter int unsigned MaxWait = 32
) (
  input logic                clk_i,
  input logic                rst_ni,
  input pd_pkg::pd_apb_req_t req_i,
  input pd_pkg::pd_apb_rsp_t rsp_i
);

  int unsigned wait_cycles;
  int unsigned transfers;
  int unsigned errors;

  // access phase length
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles <= 0;
    end else if (req_i.psel && req_i.penable && !rsp_i.pready) begin
      wait_cycles <= wait_cycles + 1;
    end else begin
      wait_cycles <= 0;
    end
  end

  // counts
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfers <= 0;
      errors    <= 0;
    end else if (req_i.psel && req_i.penable && rsp_i.pready) begin
      transfers <= transfers + 1;
      errors    <= errors + (rsp_i.pslverr ? 1 : 0);
    end
  end

  // in reset
  always @(posedge clk_i) begin
    if (!rst_ni && rsp_i.pready !== 1'b0) begin
      $error("apb: PREADY is %b in reset", rsp_i.pready);
    end
  end

  // verilog_format: off
  // requester
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({req_i.psel, req_i.penable}))
  else $error("apb: PSEL or PENABLE unknown");

  a_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.psel |-> !$isunknown({req_i.paddr, req_i.pwrite}) &&
                   (!req_i.pwrite || !$isunknown(req_i.pwdata)))
  else $error("apb: request unknown while PSEL is high");

  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.psel && !req_i.penable |=> req_i.psel && req_i.penable)
  else $error("apb: setup phase not followed by an access phase");

  a_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.penable |-> req_i.psel)
  else $error("apb: PENABLE without PSEL");

  a_stable_into_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.psel && !req_i.penable |=>
      $stable(req_i.paddr) && $stable(req_i.pwrite) && $stable(req_i.pwdata) &&
      $stable(req_i.pstrb) && $stable(req_i.pprot))
  else $error("apb: request changed from setup to access");

  a_stable_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.psel && req_i.penable && !rsp_i.pready |=>
      req_i.psel && req_i.penable &&
      $stable(req_i.paddr) && $stable(req_i.pwrite) && $stable(req_i.pwdata) &&
      $stable(req_i.pstrb) && $stable(req_i.pprot))
  else $error("apb: request changed while PREADY was low");

  a_enable_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.psel && req_i.penable && rsp_i.pready |=> !req_i.penable)
  else $error("apb: PENABLE held after the transfer completed");

  // completer
  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({rsp_i.pready, rsp_i.pslverr}))
  else $error("apb: PREADY or PSLVERR unknown");

  a_read_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.psel && req_i.penable && rsp_i.pready && !req_i.pwrite |-> !$isunknown(rsp_i.prdata))
  else $error("apb: read data unknown");

  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_i.pready |-> req_i.psel && req_i.penable)
  else $error("apb: PREADY outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_i.pslverr |-> rsp_i.pready)
  else $error("apb: PSLVERR without PREADY");

  a_bounded_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wait_cycles <= MaxWait)
  else $error("apb: access phase longer than %0d clocks", MaxWait);
  // verilog_format: on

endmodule
