module pd_axi_drain_regs (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  pd_pkg::pd_ureg_req_t         ureg_req_i,
  output pd_pkg::pd_ureg_rsp_t         ureg_rsp_o,
  input  logic                         start_i,
  output logic                         fifo_mode_o,
  output logic                 [47:12] ring_base_o,
  output logic                 [ 17:0] ring_blocks_o,
  output logic                 [ 23:0] read_line_o,
  output logic                         read_lap_o,
  output logic                 [ 23:0] timeout_o,
  output logic                 [ 23:0] threshold_o,
  input  logic                 [ 23:0] write_line_i,
  input  logic                         write_lap_i,
  input  logic                 [  8:0] status_i,
  input  logic                 [  5:0] outstanding_i,
  input  logic                 [ 23:0] error_line_i,
  input  logic                         error_lap_i,
  input  logic                 [ 31:0] lines_sent_i,
  input  logic                         hold_i
);

  localparam int unsigned DataWidth = pd_pkg::ApbDataWidth;
  localparam int unsigned UnitAddrWidth = pd_pkg::UnitAddrWidth;

  typedef enum logic [UnitAddrWidth-1:0] {
    AddrCtrl        = 10'd0,
    AddrBaseLo      = 10'd1,
    AddrBaseHi      = 10'd2,
    AddrSize        = 10'd3,
    AddrWritePtr    = 10'd4,
    AddrReadPtr     = 10'd5,
    AddrTimeout     = 10'd6,
    AddrThreshold   = 10'd7,
    AddrStatus      = 10'd8,
    AddrOutstanding = 10'd9,
    AddrErrorPtr    = 10'd10,
    AddrLinesSent   = 10'd11,
    AddrHoldClocks  = 10'd12
  } addr_e;

  logic         fifo_mode_q;
  logic [31:12] base_lo_q;
  logic [ 15:0] base_hi_q;
  logic [ 17:0] ring_blocks_q;
  logic [ 23:0] read_line_q;
  logic         read_lap_q;
  logic [ 23:0] timeout_q;
  logic [ 23:0] threshold_q;
  logic [ 31:0] hold_clocks;
  logic         write;

  assign write = ureg_req_i.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_mode_q   <= 1'b0;
      base_lo_q     <= '0;
      base_hi_q     <= '0;
      ring_blocks_q <= '0;
      read_line_q   <= '0;
      read_lap_q    <= 1'b0;
      timeout_q     <= '0;
      threshold_q   <= '0;
    end else begin
      if (write) begin
        case (ureg_req_i.addr)
          AddrCtrl:      fifo_mode_q <= ureg_req_i.wdata[0];
          AddrBaseLo:    base_lo_q <= ureg_req_i.wdata[31:12];
          AddrBaseHi:    base_hi_q <= ureg_req_i.wdata[15:0];
          AddrSize:      ring_blocks_q <= ureg_req_i.wdata[29:12];
          AddrTimeout:   timeout_q <= ureg_req_i.wdata[23:0];
          AddrThreshold: threshold_q <= ureg_req_i.wdata[29:6];
          default:       ;
        endcase
      end
      if (start_i) begin
        read_line_q <= '0;
        read_lap_q  <= 1'b0;
      end else if (write && ureg_req_i.addr == AddrReadPtr) begin
        read_line_q <= ureg_req_i.wdata[29:6];
        read_lap_q  <= ureg_req_i.wdata[31];
      end
    end
  end

  // packer hold clocks
  pd_sat_counter #(
    .CountWidth(32),
    .IncWidth  (1)
  ) u_hold_clocks (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(write && ureg_req_i.addr == AddrHoldClocks),
    .inc_i  (hold_i),
    .count_o(hold_clocks)
  );

  // readback, registered
  pd_pkg::pd_ureg_rsp_t rsp_d;

  always_comb begin
    rsp_d = '{hit: 1'b1, rdata: '0};
    case (ureg_req_i.addr)
      AddrCtrl:        rsp_d.rdata = DataWidth'(fifo_mode_q);
      AddrBaseLo:      rsp_d.rdata = {base_lo_q, 12'd0};
      AddrBaseHi:      rsp_d.rdata = DataWidth'(base_hi_q);
      AddrSize:        rsp_d.rdata = {2'd0, ring_blocks_q, 12'd0};
      AddrWritePtr:    rsp_d.rdata = {write_lap_i, 1'b0, write_line_i, 6'd0};
      AddrReadPtr:     rsp_d.rdata = {read_lap_q, 1'b0, read_line_q, 6'd0};
      AddrTimeout:     rsp_d.rdata = DataWidth'(timeout_q);
      AddrThreshold:   rsp_d.rdata = {2'd0, threshold_q, 6'd0};
      AddrStatus:      rsp_d.rdata = DataWidth'(status_i);
      AddrOutstanding: rsp_d.rdata = DataWidth'(outstanding_i);
      AddrErrorPtr:    rsp_d.rdata = {error_lap_i, 1'b0, error_line_i, 6'd0};
      AddrLinesSent:   rsp_d.rdata = lines_sent_i;
      AddrHoldClocks:  rsp_d.rdata = hold_clocks;
      default:         rsp_d.hit = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ureg_rsp_o <= '0;
    end else begin
      ureg_rsp_o <= rsp_d;
    end
  end

  assign fifo_mode_o   = fifo_mode_q;
  assign ring_base_o   = {base_hi_q, base_lo_q};
  assign ring_blocks_o = ring_blocks_q;
  assign read_line_o   = read_line_q;
  assign read_lap_o    = read_lap_q;
  assign timeout_o     = timeout_q;
  assign threshold_o   = threshold_q;

  // reads are answered from the address alone
  logic unused_read;
  assign unused_read = ureg_req_i.read;

`ifndef SYNTHESIS
  ap_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ureg_req_i.read && ureg_req_i.write))
  else $error("pd_axi_drain_regs: read and write in one clock");
`endif

endmodule
