module pd_qualifier #(
    parameter pd_pkg::pd_cfg_t Cfg        = pd_pkg::PdDefaultCfg,
    parameter int unsigned     Subch      = 0,
    parameter type             ureg_req_t = pd_pkg::pd_ureg_req_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     capture_i,
    input  pd_pkg::pd_lanes_t        lanes_i,
    output pd_pkg::pd_lanes_t        lanes_o,
    input  ureg_req_t                ureg_req_i,
    output logic              [31:0] rdata_o
);

  import pd_pkg::*;

  localparam int unsigned NumFilters = 4;
  localparam int unsigned RawBits = RawRecBytes * 8;
  localparam int unsigned RawWords = RawBits / 32;
  localparam int unsigned KeptWidth = $clog2(NumLanes + 1);

  // word index of the window: 00sssffkkk filters, 0100000sss filtered count
  localparam logic [2:0] WordCtrl = 3'd0;
  localparam logic [2:0] WordMask = 3'd1;
  localparam logic [2:0] WordMatch = 3'd4;
  localparam logic [6:0] FilteredBlock = 7'h20;

  typedef struct packed {
    logic               enable;
    logic exclude;
    logic [RawBits-1:0] mask;
    logic [RawBits-1:0] match;
  } filter_t;

  filter_t [NumFilters-1:0] filter_q;

  // register access
  logic                     filter_sel;
  logic    [           1:0] filter_index;
  logic    [           2:0] filter_word;
  logic                     count_sel;

  assign filter_sel = ureg_req_i.addr[9:8] == 2'b00 && ureg_req_i.addr[7:5] == 3'(Subch);
  assign filter_index = ureg_req_i.addr[4:3];
  assign filter_word = ureg_req_i.addr[2:0];
  assign count_sel = ureg_req_i.addr[9:3] == FilteredBlock && ureg_req_i.addr[2:0] == 3'(Subch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_q <= '0;
    end else if (ureg_req_i.write && filter_sel) begin
      for (int index = 0; index < NumFilters; index++) begin
        if (filter_index == 2'(index)) begin
          for (int word = 0; word < RawWords; word++) begin
            if (filter_word == WordMask + 3'(word)) begin
              filter_q[index].mask[32*word+:32] <= ureg_req_i.wdata;
            end
            if (filter_word == WordMatch + 3'(word)) begin
              filter_q[index].match[32*word+:32] <= ureg_req_i.wdata;
            end
          end
          if (filter_word == WordCtrl) begin
            filter_q[index].enable  <= ureg_req_i.wdata[0];
            filter_q[index].exclude <= ureg_req_i.wdata[1];
          end
        end
      end
    end
  end

  // raw records of the lanes, with the real code of every command
  pd_rec_t [NumLanes:0] raw;

  pd_raw_format #(
      .Subch(Subch)
  ) u_raw (
      .escape_i(1'b0),
      .gap_i  ('0),
      .lanes_i(lanes_i),
      .recs_o (raw)
  );

  // filter decisions
  logic [NumLanes-1:0] keep;
  logic [NumLanes-1:0] dropped;
  logic                any_include;

  always_comb begin
    any_include = 1'b0;
    for (int index = 0; index < NumFilters; index++) begin
      any_include |= filter_q[index].enable && !filter_q[index].exclude;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic included;
      logic excluded;
      included = !any_include;
      excluded = 1'b0;
      for (int index = 0; index < NumFilters; index++) begin
        logic hit;
        hit = filter_q[index].enable &&
            ((raw[lane].data[RawBits-1:0] ^ filter_q[index].match) & filter_q[index].mask) == '0;
        if (filter_q[index].exclude) begin
          excluded |= hit;
        end else begin
          included |= hit;
        end
      end
      keep[lane]    = lanes_i[lane].valid && included && !excluded;
      dropped[lane] = lanes_i[lane].valid && !keep[lane];
    end
  end

  // close the holes, oldest lane first
  always_comb begin
    logic [KeptWidth-1:0] position;
    lanes_o  = '0;
    position = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (keep[lane]) begin
        for (int slot = 0; slot <= lane; slot++) begin
          if (position == KeptWidth'(slot)) begin
            lanes_o[slot] = lanes_i[lane];
          end
        end
        position = position + 1'b1;
      end
    end
  end

  // filtered count
  logic [KeptWidth-1:0] dropped_count;
  logic [          7:0] filtered_inc_q;
  logic [         31:0] filtered_count;

  always_comb begin
    dropped_count = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      dropped_count += KeptWidth'(dropped[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filtered_inc_q <= '0;
    end else begin
      filtered_inc_q <= capture_i ? 8'(dropped_count) : '0;
    end
  end

  pd_sat_counter #(
      .CountWidth(32),
      .IncWidth  (8)
  ) u_filtered (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(ureg_req_i.write && count_sel),
      .inc_i  (filtered_inc_q),
      .count_o(filtered_count)
  );

  // read data of this subchannel's registers, registered
  logic [31:0] rdata_d;

  always_comb begin
    rdata_d = '0;
    if (filter_sel) begin
      for (int index = 0; index < NumFilters; index++) begin
        if (filter_index == 2'(index)) begin
          for (int word = 0; word < RawWords; word++) begin
            if (filter_word == WordMask + 3'(word)) begin
              rdata_d = filter_q[index].mask[32*word+:32];
            end
            if (filter_word == WordMatch + 3'(word)) begin
              rdata_d = filter_q[index].match[32*word+:32];
            end
          end
          if (filter_word == WordCtrl) begin
            rdata_d = {30'd0, filter_q[index].exclude, filter_q[index].enable};
          end
        end
      end
    end else if (count_sel) begin
      rdata_d = filtered_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_o <= '0;
    end else begin
      rdata_o <= rdata_d;
    end
  end

  logic unused;
  assign unused = ^{raw[NumLanes], ureg_req_i.read, Cfg.NumSubch};

`ifndef SYNTHESIS
  for (genvar lane = 1; lane < NumLanes; lane++) begin : g_checks
    ap_out_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_o[lane].valid |-> lanes_o[lane-1].valid);

    ap_out_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_o[lane].valid |-> lanes_o[lane].itime > lanes_o[lane-1].itime);
  end

  ap_no_filter_passes_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(|{filter_q[0].enable, filter_q[1].enable, filter_q[2].enable, filter_q[3].enable})
      |-> dropped == '0);
`endif

endmodule
