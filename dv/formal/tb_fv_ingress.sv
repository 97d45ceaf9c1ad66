module tb_fv_ingress;

  localparam int unsigned Cycles = 4000;
  parameter int unsigned Watches = 32;

  logic                                 clk;
  logic                                 rst_n;
  pd_pkg::pd_slot_t [        1:0][ 7:0] tap;
  pd_pkg::pd_ts_t                       stamp_ts;
  logic             [Watches-1:0]       watch_subch;
  logic             [Watches-1:0][15:0] watch_clock;
  logic             [Watches-1:0][ 2:0] watch_phase;
  int                                   density     [2];
  int                                   drops;
  logic             [Watches-1:0]       done;
  logic             [Watches-1:0]       ever_done;

  for (genvar watch = 0; watch < Watches; watch++) begin : g_watch
    fv_ingress #(
      .WatchBits(16)
    ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tap_i        (tap),
      .stamp_ts_i   (stamp_ts),
      .watch_subch_i(watch_subch[watch]),
      .watch_clock_i(watch_clock[watch]),
      .watch_phase_i(watch_phase[watch])
    );

    assign done[watch] = u_harness.left_q || u_harness.dropped_q;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    if (rst_n && (g_watch[0].u_harness.drop[0].valid || g_watch[0].u_harness.drop[1].valid)) begin
      drops++;
    end
  end

  // Watched commands that left or were dropped. The reset in mid-run clears
  // the harnesses, so what they followed is kept here.
  always @(posedge clk) begin
    ever_done <= ever_done | done;
  end

  function automatic int followed();
    return $countones(ever_done | done);
  endfunction

  initial begin
    rst_n     = 1'b0;
    tap       = '0;
    stamp_ts  = '0;
    drops     = 0;
    ever_done = '0;
    for (int watch = 0; watch < Watches; watch++) begin
      watch_subch[watch] = 1'($urandom);
      watch_clock[watch] = 16'($urandom_range(Cycles / 2 - 100));
      watch_phase[watch] = 3'($urandom);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // one reset in mid-run, with the skid buffers full or nearly
      rst_n = (cycle != Cycles / 2);
      // quiet, busy and overloaded stretches on each subchannel
      if (cycle % 100 == 0) begin
        for (int subch = 0; subch < 2; subch++) begin
          density[subch] = $urandom_range(2) == 0 ? 95 : $urandom_range(5, 70);
        end
      end
      for (int subch = 0; subch < 2; subch++) begin
        for (int phase = 0; phase < 8; phase++) begin
          tap[subch][phase]       = pd_pkg::pd_slot_t'({$urandom, $urandom});
          tap[subch][phase].valid = $urandom_range(99) < density[subch];
          tap[subch][phase].cmd   = pd_pkg::pd_cmd_e'($urandom_range(1, 16));
        end
      end
      stamp_ts = pd_pkg::pd_ts_t'({$urandom, $urandom});
      @(negedge clk);
    end
    tap = '0;
    repeat (20) @(negedge clk);
    if (drops == 0 || followed() < Watches / 4) begin
      $error("stimulus too weak: %0d clocks with drops, %0d watched commands followed", drops,
             followed());
    end
    $display(
      "tb_fv_ingress: %0d clocks, %0d clocks with drops, %0d of %0d watched commands followed",
      Cycles, drops, followed(), Watches);
    $finish;
  end

endmodule
