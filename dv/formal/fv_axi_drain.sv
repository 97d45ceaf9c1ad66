module fv_axi_drain (
  input logic                        clk_i,
  input logic                        rst_ni,
  input pd_pkg::pd_ureg_req_t        ureg_req_i,
  input logic                        axi_mode_i,
  input logic                        start_i,
  input logic                        capturing_i,
  input logic                 [19:0] write_line_i,
  input logic                        open_dirty_i,
  input logic                        clamped_i,
  input logic                        stage_ready_i,
  input logic                        stage_return_i,
  input logic                        aw_ready_i,
  input logic                        w_ready_i,
  input logic                        b_valid_i,
  input logic                 [ 1:0] b_resp_i,
  input logic                 [ 5:0] watch_i
);

  import pd_pkg::*;

  function automatic pd_cfg_t drain_cfg();
    pd_cfg_t cfg;
    cfg             = PdMinCfg;
    cfg.HasAxiDrain = 1'b1;
    return cfg;
  endfunction

  localparam pd_cfg_t Cfg = drain_cfg();
  localparam int unsigned BeatBytes = Cfg.AxiDataWidth / 8;
  localparam int unsigned MaxBursts = 32;

  typedef logic [15:0] count_t;

  pd_ureg_rsp_t   ureg_rsp;
  pd_axi_req128_t axi_req;
  pd_axi_rsp128_t axi_rsp;

  // The buffer answers line reads in order, two clocks or more after it
  // takes them, so a line comes back only while a read is in flight.
  logic       stage_valid;
  logic [3:0] flight_q;
  logic       stage_back;

  assign stage_back = stage_return_i && flight_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + 4'(stage_valid && stage_ready_i) - 4'(stage_back);
    end
  end

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready  = w_ready_i;
    axi_rsp.b_valid  = b_valid_i;
    axi_rsp.b.resp   = b_resp_i;
  end

  pd_axi_drain #(
    .Cfg      (Cfg),
    .axi_req_t(pd_axi_req128_t),
    .axi_rsp_t(pd_axi_rsp128_t)
  ) u_drain (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ureg_req_i       (ureg_req_i),
    .ureg_rsp_o       (ureg_rsp),
    .axi_mode_i       (axi_mode_i),
    .start_i          (start_i),
    .capturing_i      (capturing_i),
    .write_line_i     (write_line_i),
    .open_dirty_i     (open_dirty_i),
    .clamped_i        (clamped_i),
    .fifo_mode_o      (),
    .ring_blocks_o    (),
    .stage_valid_o    (stage_valid),
    .stage_line_o     (),
    .stage_ready_i    (stage_ready_i),
    .stage_data_valid_i(stage_back),
    .stage_data_i     ('0),
    .hold_o           (),
    .drain_hold_o     (),
    .flush_o          (),
    .axi_req_o        (axi_req),
    .axi_rsp_i        (axi_rsp),
    .error_event_o    (),
    .threshold_event_o()
  );

  // handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = axi_req.aw_valid && aw_ready_i;
  assign w_fire  = axi_req.w_valid && w_ready_i;
  assign b_fire  = b_valid_i && axi_req.b_ready;

  // bursts counted at the bus, from AWVALID to the B handshake
  count_t aw_count_q;
  count_t w_last_count_q;
  count_t b_count_q;
  count_t on_bus;

  assign on_bus = aw_count_q - b_count_q + count_t'(axi_req.aw_valid);

  // One burst, chosen by watch_i among the first 64, has its length and its
  // W beats followed, whichever comes first.
  logic       watch_len_known_q;
  logic [7:0] watch_len_q;
  logic [7:0] watch_beats_q;
  logic       watch_last_seen_q;
  logic       watch_aw;
  logic       watch_w;

  assign watch_aw = aw_fire && aw_count_q == count_t'(watch_i);
  assign watch_w  = w_fire && w_last_count_q == count_t'(watch_i);

  // the pointer that software sees
  logic [23:0] write_off_q;
  logic        write_lap_q;
  logic        moved;
  logic        okay_q;
  logic        start_q;

  assign moved = {u_drain.write_off_q, u_drain.write_lap_q} != {write_off_q, write_lap_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q        <= '0;
      w_last_count_q    <= '0;
      b_count_q         <= '0;
      watch_len_known_q <= 1'b0;
      watch_len_q       <= '0;
      watch_beats_q     <= '0;
      watch_last_seen_q <= 1'b0;
      write_off_q       <= '0;
      write_lap_q       <= 1'b0;
      okay_q            <= 1'b0;
      start_q           <= 1'b0;
    end else begin
      aw_count_q     <= aw_count_q + count_t'(aw_fire);
      w_last_count_q <= w_last_count_q + count_t'(w_fire && axi_req.w.last);
      b_count_q      <= b_count_q + count_t'(b_fire);
      if (watch_aw) begin
        watch_len_known_q <= 1'b1;
        watch_len_q       <= axi_req.aw.len;
      end
      if (watch_w) begin
        watch_beats_q <= watch_beats_q + 1'b1;
        if (axi_req.w.last) begin
          watch_last_seen_q <= 1'b1;
        end
      end
      write_off_q <= u_drain.write_off_q;
      write_lap_q <= u_drain.write_lap_q;
      okay_q      <= b_fire && !b_resp_i[1];
      start_q     <= start_i;
    end
  end

  // a burst's end address within its 4 KiB page
  logic [31:0] aw_end;

  assign aw_end = 32'(axi_req.aw.addr[11:0]) + (32'(axi_req.aw.len) + 1) * BeatBytes;


  // Lemmas for the induction: the drain's own count is the bursts on the bus
  // plus those queued for AWVALID, and every queued burst stays in its page.
  logic [1:0] aw_queue_ok;
  logic       outstanding_ok;

  always_comb begin
    for (int place = 0; place < 2; place++) begin
      logic [31:0] queued_end;
      queued_end = 32'(u_drain.u_aw_fifo.entries_q[u_drain.u_aw_fifo.read_ptr_q ^ 1'(place)].addr[11:0])
        + (32'(u_drain.u_aw_fifo.entries_q[u_drain.u_aw_fifo.read_ptr_q ^ 1'(place)].len) + 1)
        * BeatBytes;
      aw_queue_ok[place] = place >= int'(u_drain.u_aw_fifo.count_q) || (queued_end <= 4096
        && u_drain.u_aw_fifo.entries_q[u_drain.u_aw_fifo.read_ptr_q ^ 1'(place)].len < 8'd16);
    end
  end

  assign outstanding_ok = count_t'(u_drain.outstanding_q)
    == aw_count_q - b_count_q + count_t'(u_drain.u_aw_fifo.count_q)
    && 32'(u_drain.outstanding_q) <= MaxBursts
    && u_drain.u_aw_fifo.count_q <= 2'd2
    && 32'(u_drain.u_aw_fifo.count_q) <= 32'(u_drain.outstanding_q)
    && u_drain.u_aw_fifo.write_ptr_q == (u_drain.u_aw_fifo.read_ptr_q ^ u_drain.u_aw_fifo.count_q[0]);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // The bus answers only a burst whose address and last beat it has taken,
  // while BREADY is high, and a capture starts only when the drain is idle.
  // The watched burst number is fixed.
  logic [5:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (!b_valid_i || (axi_req.b_ready && aw_count_q != b_count_q
        && w_last_count_q != b_count_q));
      assume (!start_i || !u_drain.busy);
      assume (!started_q || watch_i == watch_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!axi_req.aw_valid || aw_end <= 4096);
      assert (!axi_req.aw_valid || axi_req.aw.len < 8'd16);
      assert (32'(on_bus) <= MaxBursts);
      assert (!moved || okay_q || start_q);
      assert (&aw_queue_ok && outstanding_ok);
`ifdef FV_COVER
      // W bursts of four and eight beats end within the bound of the beat
      // check, and so do beats sent ahead of their address
      cover (watch_w && axi_req.w.last && watch_len_known_q && watch_len_q == 8'd3);
      cover (watch_w && axi_req.w.last && watch_len_known_q && watch_len_q == 8'd7);
      cover (watch_w && axi_req.w.last && !watch_len_known_q);
`endif
`ifndef FV_NO_BEATS
      assert (!(watch_w && axi_req.w.last && watch_len_known_q) || watch_beats_q == watch_len_q);
      assert (!(watch_w && !axi_req.w.last && watch_len_known_q) || watch_beats_q < watch_len_q);
      assert (!(watch_aw && watch_last_seen_q) || watch_beats_q == axi_req.aw.len + 8'd1);
      assert (!(watch_aw && !watch_last_seen_q) || watch_beats_q <= axi_req.aw.len);
`endif
    end
  end
`else
  asm_b_answers_burst :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i |-> axi_req.b_ready && aw_count_q != b_count_q && w_last_count_q != b_count_q);

  asm_start_idle :
  assume property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !u_drain.busy);

  ap_aw_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req.aw_valid |-> aw_end <= 4096);

  ap_aw_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req.aw_valid |-> axi_req.aw.len < 8'd16);

  ap_on_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(on_bus) <= MaxBursts);

  ap_w_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_w && axi_req.w.last && watch_len_known_q |-> watch_beats_q == watch_len_q);

  ap_w_inner_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_w && !axi_req.w.last && watch_len_known_q |-> watch_beats_q < watch_len_q);

  ap_w_ahead_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_aw && watch_last_seen_q |-> watch_beats_q == axi_req.aw.len + 8'd1);

  ap_w_ahead_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_aw && !watch_last_seen_q |-> watch_beats_q <= axi_req.aw.len);

  ap_pointer_on_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
    {u_drain.write_off_q, u_drain.write_lap_q}
  ) |-> $past(
    b_fire && !b_resp_i[1] || start_i
  ));
`endif

endmodule
